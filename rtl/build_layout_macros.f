// Layout build with the RAM wrappers on the PDK's macros, for the layout flow
+define+MK_RAM_MACROS
-GMaxLogN=12
-f rtl/mk_engine.f
rtl/mk_ram_sp_macro.sv
rtl/mk_ram_2p_macro.sv
