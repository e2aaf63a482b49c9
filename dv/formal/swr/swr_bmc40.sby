# Bounded proof of the mk_swr checks, 40 cycles from reset, every mode: a
# whole pass of 16 words at N = 256 and its write-back fit in 40 cycles. The
# FIFO depth is taken as the contract of the read order, as in the induction proofs.
[options]
mode bmc
depth 40
timeout 1800

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D MK_NO_ASSERT -D MK_SWR_DEPTH_CONTRACT -I rtl rtl/mk_pkg.sv rtl/mk_fifo.sv rtl/mk_ram_2p.sv rtl/mk_swr_fifo.sv rtl/mk_swr.sv fv_mk_swr.sv --top fv_mk_swr
prep -top fv_mk_swr
flatten
memory_map
opt -full
splitcells
opt_clean

[files]
rtl/mk_pkg.sv ../../../rtl/mk_pkg.sv
rtl/mk_assert.svh ../../../rtl/mk_assert.svh
rtl/mk_fifo.sv ../../../rtl/mk_fifo.sv
rtl/mk_ram_2p.sv ../../../rtl/mk_ram_2p.sv
rtl/mk_swr_fifo.sv ../../../rtl/mk_swr_fifo.sv
rtl/mk_swr.sv ../../../rtl/mk_swr.sv
fv_mk_swr.sv
