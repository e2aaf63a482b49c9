# The FIFO alone at the switcher's bank FIFO depth, old mk_swr_fifo against mk_fifo_ram with
# the switcher's parameters, at a data width of four bits and a tag of three
[gold]
read_slang -D SYNTHESIS -I gold/rtl -G DataWidth=4 -G TagWidth=3 -G Depth=32 gold/rtl/mk_pkg.sv gold/rtl/mk_fifo.sv gold/rtl/mk_ram_2p.sv gold/rtl/mk_swr_fifo.sv --top mk_swr_fifo
# Old port names, and the head's valid flag, which the new FIFO gives inverted as empty_o
cd mk_swr_fifo
rename push_tag_i tag_i
rename push_data_i data_i
rename head_tag_o tag_o
rename head_data_o data_o
rename level_o count_o
rename empty_o idle_o
cd ..
delete -port mk_swr_fifo/head_valid_o

[gate]
read_slang -D SYNTHESIS -I gate/rtl -G Width=4 -G TagWidth=3 -G Depth=32 -G FlopHead=0 gate/rtl/mk_pkg.sv gate/rtl/mk_fifo.sv gate/rtl/mk_ram_2p.sv gate/rtl/mk_fifo_ram.sv --top mk_fifo_ram
delete -port mk_fifo_ram/empty_o mk_fifo_ram/full_o

[script]
prep
flatten
memory_map
opt_clean
rename -top fifo

# The RAMs under their new names
[match *]
# Ports of the RAMs and the head are aliases of the FIFO's own nets, which are matched
# instead, so both sides cut at the same name
gold-nomatch /u_[a-z_.]*ram\.[a-z]+_i/
gold-nomatch /u_head\.[a-z]+_[io]/
gold-match /u_data_ram\.(.*)/ u_ram.\1
gold-match /u_tag_ram\.(.*)/ g_tag.u_tag_ram.\1

[strategy sat]
use sat
depth 5
