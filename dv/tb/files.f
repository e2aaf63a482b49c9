+define+MK_BACKDOOR
dv/tb/mk_tb_axi_mem.sv
dv/tb/mk_tb_axil_master.sv
dv/tb/mk_tb_axi_monitor.sv
dv/tb/mk_tb_stop_check.sv
dv/tb/mk_tb_watchdog.sv
dv/tb/mk_tb_cover.sv
dv/tb/tb_top.sv
