// Step expander at the layout build's MaxLogN, for its unit layout
-GMaxLogN=12
-f rtl/mk_fstep.f
