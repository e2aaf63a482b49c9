# The RTL at the gold commit against the working tree, with registers and
# ports matched by name
# The modules left as black boxes are proved on their own. Their pins become
# ports of the unit, so both sides share their outputs and their inputs are
# compared.
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_fifo.sv gold/rtl/mk_ram_2p.sv gold/rtl/mk_dma_fifo.sv gold/rtl/mk_dma_pack.sv gold/rtl/mk_dma_wr.sv --top mk_dma_wr --blackboxed-module mk_ram_2p --blackboxed-module mk_dma_pack
prep -flatten -top mk_dma_wr
expose -evert mk_dma_wr
memory_map
opt_clean
rename mk_dma_wr gold
design -stash gold
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_fifo.sv gate/rtl/mk_ram_2p.sv gate/rtl/mk_dma_fifo.sv gate/rtl/mk_dma_pack.sv gate/rtl/mk_dma_wr.sv --top mk_dma_wr --blackboxed-module mk_ram_2p --blackboxed-module mk_dma_pack
prep -flatten -top mk_dma_wr
expose -evert mk_dma_wr
memory_map
opt_clean
rename mk_dma_wr gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
async2sync
equiv_simple -seq 2
equiv_induct
equiv_status -assert
