# Row 22: descriptor read address of mk_dma_rd
# The gather buffer's RAM wrappers are left as black boxes on both sides, so
# that their ports are compared instead of three slots of register bits.
[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_fifo.sv gold/rtl/mk_ram_2p.sv gold/rtl/mk_dma_rd.sv --top mk_dma_rd

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_fifo.sv gate/rtl/mk_ram_2p.sv gate/rtl/mk_dma_rd.sv --top mk_dma_rd

[script]
hierarchy -top mk_dma_rd
blackbox mk_ram_2p*
prep -top mk_dma_rd

[strategy sat]
use sat
depth 5
