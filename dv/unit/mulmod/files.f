-Irtl
rtl/mk_pkg.sv
rtl/mk_bu_csa.sv
rtl/mk_bu_wallace.sv
rtl/mk_bu_adder.sv
rtl/mk_bu_reduce.sv
rtl/mk_mulmod.sv
dv/unit/mulmod/tb_mk_mulmod.sv
