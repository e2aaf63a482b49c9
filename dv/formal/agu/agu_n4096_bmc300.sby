# Bounded proof at N = 4096, depth 300 cycles (one pass of 256 reads and its drain)
# BacklogBound here allows 34 waiting words, the capacity of one switcher bank FIFO; with the
# default of 4 the solver finds a stall pattern that exceeds it (see README).
[options]
mode bmc
timeout 1500
depth 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D MK_NO_ASSERT -I rtl -G LogN=12 -G MinLogN=8 -G Probe=1 -G Backlog=34 rtl/mk_pkg.sv rtl/mk_agu_pkg.sv rtl/mk_agu_twreq.sv rtl/mk_agu_load.sv rtl/mk_agu.sv fv_mk_agu.sv --top fv_mk_agu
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
