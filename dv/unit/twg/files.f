-Irtl
rtl/mk_pkg.sv
rtl/mk_fifo.sv
rtl/mk_ram_2p.sv
rtl/mk_bu_csa.sv
rtl/mk_bu_wallace.sv
rtl/mk_bu_adder.sv
rtl/mk_bu_reduce.sv
rtl/mk_mulmod.sv
rtl/mk_twg_rom.sv
rtl/mk_twg_base.sv
rtl/mk_twg_shift.sv
rtl/mk_twg_amount.sv
rtl/mk_fifo_ram.sv
rtl/mk_twg_queue.sv
rtl/mk_twg_load.sv
rtl/mk_twg.sv
dv/unit/twg/tb_mk_twg.sv
