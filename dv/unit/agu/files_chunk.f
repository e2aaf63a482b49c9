-Irtl
rtl/mk_pkg.sv
rtl/mk_agu_pkg.sv
rtl/mk_agu_twreq.sv
rtl/mk_agu_load.sv
rtl/mk_agu.sv
dv/unit/agu/tb_mk_agu_chunk.sv
