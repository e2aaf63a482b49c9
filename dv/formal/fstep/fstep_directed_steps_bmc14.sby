# Bounded proof of the mk_fstep item, step field and abort checks in the directed environment,
# 14 cycles, in which large jobs of up to six steps issue all of them
[options]
mode bmc
depth 14
timeout 3600

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D MK_NO_ASSERT -G Directed=1 -G RecordChecks=0 -G PortChecks=0 -G LatencyChecks=0 -f rtl.f fv_fstep_pkg.sv fv_fstep_seq.sv fv_mk_fstep.sv --top fv_mk_fstep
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
