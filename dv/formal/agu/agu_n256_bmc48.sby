# Bounded proof at N = 256, depth 48 cycles (one pass of 16 reads and its drain)
[options]
mode bmc
timeout 1500
depth 48

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D MK_NO_ASSERT -I rtl -G LogN=8 -G MinLogN=8 -G Probe=1 rtl/mk_pkg.sv rtl/mk_agu_pkg.sv rtl/mk_agu_twreq.sv rtl/mk_agu_load.sv rtl/mk_agu.sv fv_mk_agu.sv --top fv_mk_agu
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
