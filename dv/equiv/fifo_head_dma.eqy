# The FIFO alone at the DMA's point FIFO depth, old mk_dma_fifo against mk_fifo_ram with the
# packer's parameters, at a data width of four bits
[gold]
read_slang -D SYNTHESIS -I gold/rtl -G Width=4 -G Depth=7 -G HeadDepth=2 gold/rtl/mk_pkg.sv gold/rtl/mk_fifo.sv gold/rtl/mk_ram_2p.sv gold/rtl/mk_dma_fifo.sv --top mk_dma_fifo

[gate]
read_slang -D SYNTHESIS -I gate/rtl -G Width=4 -G Depth=7 -G HeadDepth=2 -G RegisteredRoom=1 gate/rtl/mk_pkg.sv gate/rtl/mk_fifo.sv gate/rtl/mk_ram_2p.sv gate/rtl/mk_fifo_ram.sv --top mk_fifo_ram
# The old FIFO had no tag and no idle flag
delete -port mk_fifo_ram/idle_o mk_fifo_ram/tag_o mk_fifo_ram/tag_i

[script]
prep
flatten
memory_map
opt_clean
rename -top fifo

[match *]
# Ports of the RAMs and the head are aliases of the FIFO's own nets, which are matched
# instead, so both sides cut at the same name
gold-nomatch /u_[a-z_.]*ram\.[a-z]+_i/
gold-nomatch /u_head\.[a-z]+_[io]/
gold-match read_q read_pending_q
gold-match count_q g_count.count_q

[strategy sat]
use sat
depth 5
