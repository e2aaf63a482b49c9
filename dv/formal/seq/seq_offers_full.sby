# Unbounded proof that the mk_seq pass offers hold until taken and are legal, two datapaths,
# with the chunk engine replaced by chunk_free.sv under the rule that seq_chunk_quiet_full proves
[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D FORMAL -D MK_NO_ASSERT -G JobChecks=0 -G TimingChecks=0 -f rtl_chunk_free.f fv_mk_seq.sv --top fv_mk_seq
# The stand-in's outputs are undriven nets, which become free inputs here,
# before any optimization can fold them into constants
hierarchy -top fv_mk_seq
proc
setundef -undriven -anyseq
prep -top fv_mk_seq
flatten
opt -full
opt_clean

[files]
rtl ../../../rtl
rtl_chunk_free.f
fv_seq_chunk_rules.sv
chunk_free.sv
fv_mk_seq.sv
