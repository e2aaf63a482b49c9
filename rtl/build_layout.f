// Layout build: N up to 4,096
-GMaxLogN=12
-f rtl/mk_engine.f
