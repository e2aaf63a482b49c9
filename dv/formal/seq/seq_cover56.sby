# Reachability within 56 cycles in the directed environment: a good completion, two good
# completions one after the other, and a good completion after an aborted job
[options]
mode cover
depth 56
timeout 3000
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D MK_NO_ASSERT -G Directed=1 -f rtl.f fv_mk_seq.sv --top fv_mk_seq
prep -top fv_mk_seq
flatten
setundef -init -zero
opt -full
opt_clean

[files]
rtl ../../../rtl
rtl.f
fv_mk_seq.sv
