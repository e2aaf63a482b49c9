# Row 18: carry-save row without end-around carry, in every module that uses it
[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_bu_csa.sv gold/rtl/mk_bu_wallace.sv gold/rtl/mk_bu_adder.sv gold/rtl/mk_bu_tree.sv gold/rtl/mk_bu_reduce.sv mk_bu_drop_carry.sv --top mk_bu_drop_carry

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_bu_csa.sv gate/rtl/mk_bu_wallace.sv gate/rtl/mk_bu_adder.sv gate/rtl/mk_bu_tree.sv gate/rtl/mk_bu_reduce.sv mk_bu_drop_carry.sv --top mk_bu_drop_carry

# Registers with a constant input are replaced by the constant, so that the
# zero top bits of the tree reach the second row of carry-save adders
[script]
prep -top mk_bu_drop_carry
opt -full

# Only ports and registers are matched. A match inside the carry-save rows would
# cut the cone there and lose the zero top bits that make the rows equal.
[match *]
nodefault
gold-match /[a-z_]+_[io]/
gold-match /.*_q/

[strategy sat]
use sat
depth 5
