// Gate-level runs: the stand-in engine, the RAM wrappers' models and the package;
// the make target adds the netlist and the kit's cell models
+incdir+rtl
rtl/mk_pkg.sv
rtl/mk_ram_sp.sv
rtl/mk_ram_2p.sv
dv/gate/mk_gate_probe.sv
dv/gate/mk_engine.sv
