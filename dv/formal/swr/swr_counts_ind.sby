# Induction proof of the mk_swr word count invariants and the bank rule, every
# mode, k = 4, without the probe. The bank FIFO depth is taken as the contract
# of the read order (no push into a full RAM).
[options]
mode prove
depth 4
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D MK_NO_ASSERT -D MK_FIFO_RAM_DEPTH_CONTRACT -D FV_SWR_COUNTS_ONLY -I rtl rtl/mk_pkg.sv rtl/mk_fifo.sv rtl/mk_ram_2p.sv rtl/mk_fifo_ram.sv rtl/mk_swr.sv fv_mk_swr.sv --top fv_mk_swr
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
rtl/mk_fifo_ram.sv ../../../rtl/mk_fifo_ram.sv
rtl/mk_swr.sv ../../../rtl/mk_swr.sv
fv_mk_swr.sv
