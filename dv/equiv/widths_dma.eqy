# mk_dma with its read, issue, unpack, write and pack units, before and after the named widths and package types
# The RAM wrappers are left as black boxes on both sides, so that their ports
# are compared instead of the bits they hold.
[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_fifo.sv gold/rtl/mk_ram_2p.sv gold/rtl/mk_dma_fifo.sv gold/rtl/mk_dma_issue.sv gold/rtl/mk_dma_rd.sv gold/rtl/mk_dma_unpack.sv gold/rtl/mk_dma_pack.sv gold/rtl/mk_dma_wr.sv gold/rtl/mk_dma.sv --top mk_dma

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_fifo.sv gate/rtl/mk_ram_2p.sv gate/rtl/mk_dma_fifo.sv gate/rtl/mk_dma_issue.sv gate/rtl/mk_dma_rd.sv gate/rtl/mk_dma_unpack.sv gate/rtl/mk_dma_pack.sv gate/rtl/mk_dma_wr.sv gate/rtl/mk_dma.sv --top mk_dma

[script]
hierarchy -top mk_dma
blackbox mk_ram_2p*
prep -top mk_dma
memory_map
opt_clean

[strategy sat]
use sat
depth 5
