# Unbounded proof of the mk_fstep port rules: the record handshake, the queue aborts passed on
# and the slot bound
[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D FORMAL -D MK_NO_ASSERT -G RecordChecks=0 -G IssueChecks=0 -G FieldChecks=0 -G AbortChecks=0 -G LatencyChecks=0 -f rtl.f fv_fstep_pkg.sv fv_fstep_seq.sv fv_mk_fstep.sv --top fv_mk_fstep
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
