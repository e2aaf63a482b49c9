# Row 21: reset value of the carry between groups in mk_crr
[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_fifo.sv gold/rtl/mk_ram_2p.sv gold/rtl/mk_fifo_ram.sv gold/rtl/mk_crr_sum4.sv gold/rtl/mk_crr.sv --top mk_crr

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_fifo.sv gate/rtl/mk_ram_2p.sv gate/rtl/mk_fifo_ram.sv gate/rtl/mk_crr_sum4.sv gate/rtl/mk_crr.sv --top mk_crr

[script]
hierarchy -top mk_crr
blackbox mk_ram_2p*
prep -top mk_crr
memory_map
opt_clean

[strategy sat]
use sat
depth 5
