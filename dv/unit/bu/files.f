-Irtl
dv/unit/bu/mk_bu_lint.vlt
rtl/mk_pkg.sv
rtl/mk_bu_csa.sv
rtl/mk_bu_wallace.sv
rtl/mk_bu_adder.sv
rtl/mk_bu_tree.sv
rtl/mk_bu_reduce.sv
rtl/mk_bu.sv
dv/unit/bu/bu_model_pkg.sv
dv/unit/bu/tb_mk_bu.sv
