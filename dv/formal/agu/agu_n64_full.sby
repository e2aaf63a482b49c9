# Unbounded proof of the mk_agu checks at N = 64 (radix 16, then radix 4)
[options]
mode prove
timeout 3600

[engines]
abc pdr

[script]
read_slang -D FORMAL -D MK_NO_ASSERT -I rtl -G LogN=6 -G MinLogN=6 -G Probe=0 rtl/mk_pkg.sv rtl/mk_agu_pkg.sv rtl/mk_agu_twreq.sv rtl/mk_agu_load.sv rtl/mk_agu.sv fv_mk_agu.sv --top fv_mk_agu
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
