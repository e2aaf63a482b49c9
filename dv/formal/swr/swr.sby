# prove: k-induction of depth 4 (unbounded) on word conservation, the bank
# rule and the buffer invariants, with the FIFO depth taken as the read
# order's contract. bmc: 10 cycles from reset, every location written as
# often as it entered.
[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 10

[engines]
prove: smtbmc yices
bmc: abc bmc3

[script]
prove: read_slang -D FORMAL -D MK_NO_ASSERT -D MK_SWR_DEPTH_CONTRACT -I rtl rtl/mk_pkg.sv rtl/mk_fifo.sv rtl/mk_ram_2p.sv rtl/mk_swr_fifo.sv rtl/mk_swr.sv formal_swr.sv --top formal_swr
bmc: read_slang -D FORMAL -D MK_NO_ASSERT -D FORMAL_PROBE -I rtl rtl/mk_pkg.sv rtl/mk_fifo.sv rtl/mk_ram_2p.sv rtl/mk_swr_fifo.sv rtl/mk_swr.sv formal_swr.sv --top formal_swr
prep -top formal_swr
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
formal_swr.sv
