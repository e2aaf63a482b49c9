# Unbounded proof that the chunk engine stays idle and quiet until its first start, free inputs
[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D FORMAL -D MK_NO_ASSERT -f rtl.f fv_seq_chunk_rules.sv fv_mk_seq_chunk.sv --top fv_mk_seq_chunk
prep -top fv_mk_seq_chunk
flatten
opt -full
opt_clean

[files]
rtl ../../../rtl
rtl.f
fv_seq_chunk_rules.sv
fv_mk_seq_chunk.sv
