# mk_swr with its bank FIFOs on mk_fifo_ram against the same unit on mk_swr_fifo
[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_fifo.sv gold/rtl/mk_ram_2p.sv gold/rtl/mk_swr_fifo.sv gold/rtl/mk_swr.sv --top mk_swr

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_fifo.sv gate/rtl/mk_ram_2p.sv gate/rtl/mk_fifo_ram.sv gate/rtl/mk_swr.sv --top mk_swr

[script]
hierarchy -top mk_swr
prep -top mk_swr
flatten
memory_map
opt_clean

# The data RAM has the generic name, and the tag RAM sits in a generate block
[match *]
# The FIFO's ports and those of its RAMs and head are aliases of nets that are
# matched under their own names
gold-nomatch /g_bank\[\d\]\.u_fifo\.[a-z_]+_[io]/
gold-nomatch /g_bank\[\d\]\.u_fifo\.u_[a-z_.]*ram\.[a-z]+_i/
gold-nomatch /g_bank\[\d\]\.u_fifo\.u_head\.[a-z]+_[io]/
gold-match /(g_bank\[\d\]\.u_fifo)\.u_data_ram\.(.*)/ \1.u_ram.\2
gold-match /(g_bank\[\d\]\.u_fifo)\.u_tag_ram\.(.*)/ \1.g_tag.u_tag_ram.\2

[strategy sat]
use sat
depth 5
