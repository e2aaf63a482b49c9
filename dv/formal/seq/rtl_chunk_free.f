// Sequencer sources with the chunk engine replaced by chunk_free.sv, for the offer proofs only
-Irtl
rtl/mk_pkg.sv
rtl/mk_seq_pkg.sv
rtl/mk_seq_check.sv
rtl/mk_seq_pass.sv
rtl/mk_seq_xform.sv
rtl/mk_seq_load.sv
rtl/mk_seq_store.sv
fv_seq_chunk_rules.sv
chunk_free.sv
rtl/mk_seq_table.sv
rtl/mk_seq.sv
