# mk_dma_pack with its point FIFO on mk_fifo_ram against the same unit on mk_dma_fifo
[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_fifo.sv gold/rtl/mk_ram_2p.sv gold/rtl/mk_dma_fifo.sv gold/rtl/mk_dma_pack.sv --top mk_dma_pack

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_fifo.sv gate/rtl/mk_ram_2p.sv gate/rtl/mk_fifo_ram.sv gate/rtl/mk_dma_pack.sv --top mk_dma_pack

[script]
hierarchy -top mk_dma_pack
prep -top mk_dma_pack
flatten
memory_map
opt_clean

# The read flag and the count register have new names
[match *]
# The FIFO's ports and those of its RAMs and head are aliases of nets that are
# matched under their own names
gold-nomatch /u_points\.[a-z_]+_[io]/
gold-nomatch /u_points\.u_[a-z_.]*ram\.[a-z]+_i/
gold-nomatch /u_points\.u_head\.[a-z]+_[io]/
gold-match u_points.read_q u_points.read_pending_q
gold-match u_points.count_q u_points.g_count.count_q

[strategy sat]
use sat
depth 5
