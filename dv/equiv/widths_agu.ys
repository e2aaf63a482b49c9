# The RTL at the gold commit against the working tree, with registers and
# ports matched by name
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_agu_pkg.sv gold/rtl/mk_agu_twreq.sv gold/rtl/mk_agu_load.sv gold/rtl/mk_agu.sv --top mk_agu
prep -flatten -top mk_agu
memory_map
opt_clean
rename mk_agu gold
design -stash gold
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_agu_pkg.sv gate/rtl/mk_agu_twreq.sv gate/rtl/mk_agu_load.sv gate/rtl/mk_agu.sv --top mk_agu
prep -flatten -top mk_agu
memory_map
opt_clean
rename mk_agu gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct
equiv_status -assert
