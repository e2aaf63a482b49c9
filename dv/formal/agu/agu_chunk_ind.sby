# Induction proof of the chunk pass checks of mk_agu at log_n = 12, any pass and split, k = 2
[options]
mode prove
depth 2
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D MK_NO_ASSERT -I rtl rtl/mk_pkg.sv rtl/mk_agu_pkg.sv rtl/mk_agu_twreq.sv rtl/mk_agu_load.sv rtl/mk_agu.sv fv_mk_agu_chunk.sv --top fv_mk_agu_chunk
prep -top fv_mk_agu_chunk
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
fv_mk_agu_chunk.sv
