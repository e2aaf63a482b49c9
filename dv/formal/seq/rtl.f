// Sequencer sources, paths from the repository root
-Irtl
rtl/mk_pkg.sv
rtl/mk_seq_pkg.sv
rtl/mk_seq_check.sv
rtl/mk_seq_pass.sv
rtl/mk_seq_xform.sv
rtl/mk_seq_load.sv
rtl/mk_seq_store.sv
rtl/mk_seq_chunk.sv
rtl/mk_seq_table.sv
rtl/mk_seq.sv
