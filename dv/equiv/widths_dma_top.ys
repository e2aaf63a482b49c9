# The RTL at the gold commit against the working tree, with registers and
# ports matched by name
# The modules left as black boxes are proved on their own. Their pins become
# ports of the unit, so both sides share their outputs and their inputs are
# compared.
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_fifo.sv gold/rtl/mk_ram_2p.sv gold/rtl/mk_dma_fifo.sv gold/rtl/mk_dma_issue.sv gold/rtl/mk_dma_rd.sv gold/rtl/mk_dma_unpack.sv gold/rtl/mk_dma_pack.sv gold/rtl/mk_dma_wr.sv gold/rtl/mk_dma.sv --top mk_dma --blackboxed-module mk_dma_rd --blackboxed-module mk_dma_issue --blackboxed-module mk_dma_unpack --blackboxed-module mk_dma_wr
prep -flatten -top mk_dma
expose -evert mk_dma
memory_map
opt_clean
rename mk_dma gold
design -stash gold
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_fifo.sv gate/rtl/mk_ram_2p.sv gate/rtl/mk_dma_fifo.sv gate/rtl/mk_dma_issue.sv gate/rtl/mk_dma_rd.sv gate/rtl/mk_dma_unpack.sv gate/rtl/mk_dma_pack.sv gate/rtl/mk_dma_wr.sv gate/rtl/mk_dma.sv --top mk_dma --blackboxed-module mk_dma_rd --blackboxed-module mk_dma_issue --blackboxed-module mk_dma_unpack --blackboxed-module mk_dma_wr
prep -flatten -top mk_dma
expose -evert mk_dma
memory_map
opt_clean
rename mk_dma gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
async2sync
equiv_simple -seq 2
equiv_induct
equiv_status -assert
