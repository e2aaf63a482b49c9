# Induction proof of the mk_agu checks at N = 4096 (three radix-16 stages), k = 2
[options]
mode prove
depth 2
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D MK_NO_ASSERT -I rtl -G LogN=12 -G MinLogN=8 -G Probe=1 -G Backlog=0 rtl/mk_pkg.sv rtl/mk_agu_pkg.sv rtl/mk_agu_twreq.sv rtl/mk_agu_load.sv rtl/mk_agu.sv fv_mk_agu.sv --top fv_mk_agu
prep -top fv_mk_agu
flatten
opt -full
opt_clean

[files]
rtl/mk_pkg.sv ../../../rtl/mk_pkg.sv
rtl/mk_assert.svh ../../../rtl/mk_assert.svh
rtl/mk_agu_pkg.sv ../../../rtl/mk_agu_pkg.sv
rtl/mk_agu_twreq.sv ../../../rtl/mk_agu_twreq.sv
rtl/mk_agu_load.sv ../../../rtl/mk_agu_load.sv
rtl/mk_agu.sv ../../../rtl/mk_agu.sv
fv_mk_agu.sv
