-f dv/formal/fstep/rtl.f
dv/formal/fstep/fv_fstep_pkg.sv
dv/formal/fstep/fv_fstep_seq.sv
dv/formal/fstep/fv_mk_fstep.sv
dv/formal/fstep/tb_fv_fstep.sv
