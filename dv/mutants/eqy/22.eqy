# Row 22: descriptor read address of mk_dma_rd
# The blackbox line was meant to keep the gather buffer's RAM wrappers as
# boxes, but their elaborated names do not match it (the run warns so), so
# the RAM contents are compared as registers, which is slower but complete.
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
