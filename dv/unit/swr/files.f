-Irtl
rtl/mk_pkg.sv
rtl/mk_fifo.sv
rtl/mk_ram_2p.sv
rtl/mk_fifo_ram.sv
rtl/mk_swr.sv
dv/unit/swr/tb_mk_swr.sv
