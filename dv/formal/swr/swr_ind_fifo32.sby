# Induction proof of the mk_swr checks, every mode, k = 2. The bank FIFO depth
# is taken as the contract of the read order (no push into a full RAM).
[options]
mode prove
depth 2
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D MK_NO_ASSERT -D MK_FIFO_RAM_DEPTH_CONTRACT -I rtl rtl/mk_pkg.sv rtl/mk_fifo.sv rtl/mk_ram_2p.sv rtl/mk_fifo_ram.sv rtl/mk_swr.sv fv_mk_swr.sv --top fv_mk_swr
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
