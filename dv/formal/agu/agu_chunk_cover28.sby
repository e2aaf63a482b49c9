# Reachability of the first tags, store reads and writes of every chunk pass and split, 28 cycles
[options]
mode cover
depth 28
timeout 1200

[engines]
smtbmc yices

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
