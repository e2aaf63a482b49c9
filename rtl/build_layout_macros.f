// Layout build with the RAM wrappers on the PDK's macros, for the layout flow
-GMaxLogN=12
-f rtl/mk_engine_macros.f
