# The FIFO alone at the output queue depth of carry resolution, old mk_twg_fifo against mk_fifo_ram with the
# queue's parameters, at a data width of four bits
[gold]
read_slang -D SYNTHESIS -I gold/rtl -G Width=4 -G Depth=16 gold/rtl/mk_pkg.sv gold/rtl/mk_fifo.sv gold/rtl/mk_ram_2p.sv gold/rtl/mk_twg_fifo.sv --top mk_twg_fifo

[gate]
read_slang -D SYNTHESIS -I gate/rtl -G Width=4 -G Depth=16 -G ClaimedRoom=0 -G FlushGated=1 gate/rtl/mk_pkg.sv gate/rtl/mk_fifo.sv gate/rtl/mk_ram_2p.sv gate/rtl/mk_fifo_ram.sv --top mk_fifo_ram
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
gold-match write_addr_q wr_ptr_q
gold-match read_addr_q rd_ptr_q
# The old decisions carried the RAM enables' names, which now belong to the gated enables
final-gold-match ram_read ram_re
final-gold-match ram_write ram_we

[strategy sat]
use sat
depth 5
