-Irtl
rtl/mk_pkg.sv
rtl/mk_agu_pkg.sv
rtl/mk_agu_twreq.sv
rtl/mk_agu_load.sv
rtl/mk_agu.sv
rtl/mk_fifo.sv
rtl/mk_ram_2p.sv
rtl/mk_fifo_ram.sv
rtl/mk_swr.sv
dv/formal/backlog/fv_backlog.sv
dv/formal/backlog/tb_fv_backlog.sv
