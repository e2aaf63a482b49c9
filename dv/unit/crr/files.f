-Irtl
rtl/mk_pkg.sv
rtl/mk_fifo.sv
rtl/mk_ram_2p.sv
rtl/mk_fifo_ram.sv
rtl/mk_crr_sum4.sv
rtl/mk_crr.sv
dv/unit/crr/tb_mk_crr.sv
