# Reachability within 12 cycles: a step, a record of a job failed by its checks, records in
# consecutive cycles and an abort of the sequencer's own
[options]
mode cover
depth 12
timeout 600
vcd_sim on

[engines]
smtbmc yices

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
