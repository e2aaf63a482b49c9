// Sources of the engine with the RAM wrappers on the PDK's macros, for the layout flow
+define+MK_RAM_MACROS
-f rtl/mk_engine.f
rtl/mk_ram_sp_macro.sv
rtl/mk_ram_2p_macro.sv
