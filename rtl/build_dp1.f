// One datapath; the second scratchpad stays
-GNumDatapaths=1
-f rtl/mk_engine.f
