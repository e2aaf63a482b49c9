# Unbounded proof that the mk_seq pass offers hold until taken and are legal, one datapath
[options]
mode prove
timeout 1200

[engines]
abc pdr

[script]
read_slang -D FORMAL -D MK_NO_ASSERT -G JobChecks=0 -G TimingChecks=0 -G NumDatapaths=1 -f rtl.f fv_mk_seq.sv --top fv_mk_seq
prep -top fv_mk_seq
flatten
opt -full
opt_clean

[files]
rtl ../../../rtl
rtl.f
fv_mk_seq.sv
