# Backlog bound at N = 4,096 with free twiddle stalls: k-induction of depth 12 (unbounded)
[options]
mode prove
depth 12
timeout 3000

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D MK_NO_ASSERT -D MK_SWR_ROOM_KEPT -I rtl -G LogN=12 -G MinLogN=8 rtl/mk_pkg.sv rtl/mk_agu_pkg.sv rtl/mk_agu_twreq.sv rtl/mk_agu_load.sv rtl/mk_agu.sv rtl/mk_fifo.sv rtl/mk_ram_2p.sv rtl/mk_fifo_ram.sv rtl/mk_swr.sv fv_backlog.sv --top fv_backlog
prep -top fv_backlog
flatten
memory_map
opt -full
opt_clean

[files]
rtl/mk_pkg.sv ../../../rtl/mk_pkg.sv
rtl/mk_assert.svh ../../../rtl/mk_assert.svh
rtl/mk_agu_pkg.sv ../../../rtl/mk_agu_pkg.sv
rtl/mk_agu_twreq.sv ../../../rtl/mk_agu_twreq.sv
rtl/mk_agu_load.sv ../../../rtl/mk_agu_load.sv
rtl/mk_agu.sv ../../../rtl/mk_agu.sv
rtl/mk_fifo.sv ../../../rtl/mk_fifo.sv
rtl/mk_ram_2p.sv ../../../rtl/mk_ram_2p.sv
rtl/mk_fifo_ram.sv ../../../rtl/mk_fifo_ram.sv
rtl/mk_swr.sv ../../../rtl/mk_swr.sv
fv_backlog.sv
