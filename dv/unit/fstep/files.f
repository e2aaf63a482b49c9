-Irtl
rtl/mk_pkg.sv
rtl/mk_fifo.sv
rtl/mk_seq_check.sv
rtl/mk_fstep_plan.sv
rtl/mk_fstep.sv
dv/unit/fstep/tb_mk_fstep.sv
