-Irtl
rtl/mk_pkg.sv
rtl/mk_fifo.sv
rtl/mk_jobq_queue.sv
rtl/mk_jobq.sv
dv/unit/jobq/tb_mk_jobq.sv
