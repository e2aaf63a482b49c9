// Default build: two datapaths, carry resolution, N up to 65,536
-f rtl/mk_engine.f
