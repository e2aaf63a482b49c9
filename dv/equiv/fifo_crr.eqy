# mk_crr with its output queue on mk_fifo_ram against the same unit on mk_twg_fifo
[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_fifo.sv gold/rtl/mk_ram_2p.sv gold/rtl/mk_twg_fifo.sv gold/rtl/mk_crr_sum4.sv gold/rtl/mk_crr.sv --top mk_crr

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_fifo.sv gate/rtl/mk_ram_2p.sv gate/rtl/mk_fifo_ram.sv gate/rtl/mk_crr_sum4.sv gate/rtl/mk_crr.sv --top mk_crr

[script]
hierarchy -top mk_crr
prep -top mk_crr
flatten
memory_map
opt_clean

# The pointers were named as addresses in the old queue
[match *]
# The FIFO's ports and those of its RAMs and head are aliases of nets that are
# matched under their own names
gold-nomatch /u_out\.[a-z_]+_[io]/
gold-nomatch /u_out\.u_[a-z_.]*ram\.[a-z]+_i/
gold-nomatch /u_out\.u_head\.[a-z]+_[io]/
gold-match u_out.write_addr_q u_out.wr_ptr_q
gold-match u_out.read_addr_q u_out.rd_ptr_q
# The old decisions carried the RAM enables' names, which now belong to the gated enables
final-gold-match u_out.ram_read u_out.ram_re
final-gold-match u_out.ram_write u_out.ram_we

[strategy sat]
use sat
depth 5
