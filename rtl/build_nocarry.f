// Polynomial-only engine without carry resolution
-GCarrySupport=0
-f rtl/mk_engine.f
