# Bounded proof of the mk_seq checks, 17 cycles, two datapaths
[options]
mode bmc
depth 17
timeout 1800

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D MK_NO_ASSERT -f rtl.f fv_mk_seq.sv --top fv_mk_seq
prep -top fv_mk_seq
flatten
opt -full
opt_clean

[files]
rtl ../../../rtl
rtl.f
fv_mk_seq.sv
