# Bounded proof of the mk_fstep checks, 10 cycles
[options]
mode bmc
depth 10
timeout 600

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D MK_NO_ASSERT -f rtl.f fv_fstep_pkg.sv fv_fstep_seq.sv fv_mk_fstep.sv --top fv_mk_fstep
prep -top fv_mk_fstep
flatten
opt -full
opt_clean

[files]
rtl ../../../rtl
rtl.f
fv_fstep_pkg.sv
fv_fstep_seq.sv
fv_mk_fstep.sv
