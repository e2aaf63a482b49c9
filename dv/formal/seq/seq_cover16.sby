# Reachability within 16 cycles: an aborted job after its load, completions in consecutive
# cycles and a job failed by a read error
[options]
mode cover
depth 16
timeout 1800

[engines]
smtbmc yices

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
