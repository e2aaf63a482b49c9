# Row 46: reset value of the chunk engine's store-pass flag, mk_seq_chunk from reset
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_seq_chunk.sv --top mk_seq_chunk
rename mk_seq_chunk gold_unit
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_seq_chunk.sv --top mk_seq_chunk
rename mk_seq_chunk gate_unit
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
