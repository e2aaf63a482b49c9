# Bounded proof of progress in the fair environment, 30 cycles
[options]
mode bmc
depth 30
timeout 3600

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D MK_NO_ASSERT -G Fair=1 -G RecordChecks=0 -G IssueChecks=0 -G FieldChecks=0 -G AbortChecks=0 -G PortChecks=0 -G LatencyChecks=0 -f rtl.f fv_fstep_pkg.sv fv_fstep_seq.sv fv_mk_fstep.sv --top fv_mk_fstep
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
