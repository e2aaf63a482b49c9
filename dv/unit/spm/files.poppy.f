-I../../../rtl
../../../rtl/mk_pkg.sv
../../../rtl/mk_ram_sp.sv
../../../rtl/mk_secded_enc.sv
../../../rtl/mk_secded_dec.sv
../../../rtl/mk_spm.sv
tb_mk_spm.sv
