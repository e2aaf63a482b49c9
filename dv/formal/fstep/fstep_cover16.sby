# Reachability within 16 cycles in the directed environment: a large job that completes OK,
# one with a step error, one aborted after a step, a job passed through after a large one, and
# the last of six steps
[options]
mode cover
depth 16
timeout 3600
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D MK_NO_ASSERT -G Directed=1 -f rtl.f fv_fstep_pkg.sv fv_fstep_seq.sv fv_mk_fstep.sv --top fv_mk_fstep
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
