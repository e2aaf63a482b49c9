-Irtl
rtl/mk_pkg.sv
rtl/mk_agu_pkg.sv
rtl/mk_agu_twreq.sv
rtl/mk_agu_load.sv
rtl/mk_agu.sv
dv/formal/agu/fv_mk_agu.sv
dv/formal/agu/fv_mk_agu_chunk.sv
dv/formal/agu/tb_fv_agu.sv
