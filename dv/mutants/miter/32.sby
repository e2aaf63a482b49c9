# Row 32: reset value of the store's DMA-done flag, mk_seq_store from reset
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_seq_store.sv --top mk_seq_store
rename mk_seq_store gold_unit
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_seq_store.sv --top mk_seq_store
rename mk_seq_store gate_unit
proc
miter -equiv -flatten -make_assert gold_unit gate_unit unit_miter
read_verilog -formal miter_top.v
prep -top miter_top
flatten
setundef -undriven -anyseq
opt_clean

[files]
gold
gate
miter_top.v
