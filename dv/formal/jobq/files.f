-Irtl
rtl/mk_pkg.sv
rtl/mk_fifo.sv
rtl/mk_jobq_queue.sv
rtl/mk_jobq.sv
dv/formal/jobq/fv_mk_jobq.sv
dv/formal/jobq/tb_fv_jobq.sv
