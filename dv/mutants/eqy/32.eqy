# Row 32: reset value of the store's DMA-done flag in mk_seq_store, compared in the whole mk_seq
[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_seq_pkg.sv gold/rtl/mk_seq_check.sv gold/rtl/mk_seq_xform.sv gold/rtl/mk_seq_pass.sv gold/rtl/mk_seq_load.sv gold/rtl/mk_seq_store.sv gold/rtl/mk_seq_chunk.sv gold/rtl/mk_seq_table.sv gold/rtl/mk_seq.sv --top mk_seq

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_seq_pkg.sv gate/rtl/mk_seq_check.sv gate/rtl/mk_seq_xform.sv gate/rtl/mk_seq_pass.sv gate/rtl/mk_seq_load.sv gate/rtl/mk_seq_store.sv gate/rtl/mk_seq_chunk.sv gate/rtl/mk_seq_table.sv gate/rtl/mk_seq.sv --top mk_seq

[script]
prep -top mk_seq
# The digit-width table becomes a ROM; map it to logic so that sat can take it
memory_map
opt_clean

[strategy sat]
use sat
depth 5
