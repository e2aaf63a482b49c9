// Step expander sources, paths from the repository root
-Irtl
rtl/mk_pkg.sv
rtl/mk_fifo.sv
rtl/mk_seq_check.sv
rtl/mk_fstep_plan.sv
rtl/mk_fstep.sv
