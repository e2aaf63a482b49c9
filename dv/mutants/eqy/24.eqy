# Row 24: switcher write data of the absent second datapath in mk_engine
# The line is elaborated only in the one-datapath build, so that is the build
# compared. Every module below mk_engine is the same on both sides and is left
# as a black box, so that only the engine's own logic is compared. The reader
# does not take the decoder's $onehot, so its ports alone are read instead.
[gold]
read_slang -D SYNTHESIS -G NumDatapaths=1 -I gold/rtl gold/rtl/mk_pkg.sv gold/rtl/mk_agu_pkg.sv gold/rtl/mk_ram_sp.sv gold/rtl/mk_ram_2p.sv gold/rtl/mk_fifo.sv gold/rtl/mk_secded_enc.sv mk_secded_dec_box.sv gold/rtl/mk_spm.sv gold/rtl/mk_mulmod.sv gold/rtl/mk_bu_csa.sv gold/rtl/mk_bu_wallace.sv gold/rtl/mk_bu_adder.sv gold/rtl/mk_bu_tree.sv gold/rtl/mk_bu_reduce.sv gold/rtl/mk_bu.sv gold/rtl/mk_twg_rom.sv gold/rtl/mk_twg_amount.sv gold/rtl/mk_twg_shift.sv gold/rtl/mk_twg_base.sv gold/rtl/mk_twg_queue.sv gold/rtl/mk_twg_fifo.sv gold/rtl/mk_twg_load.sv gold/rtl/mk_twg.sv gold/rtl/mk_swr_fifo.sv gold/rtl/mk_swr.sv gold/rtl/mk_agu_twreq.sv gold/rtl/mk_agu_load.sv gold/rtl/mk_agu.sv gold/rtl/mk_dp_route.sv gold/rtl/mk_dma_fifo.sv gold/rtl/mk_dma_issue.sv gold/rtl/mk_dma_rd.sv gold/rtl/mk_dma_unpack.sv gold/rtl/mk_dma_pack.sv gold/rtl/mk_dma_wr.sv gold/rtl/mk_dma.sv gold/rtl/mk_crr_sum4.sv gold/rtl/mk_crr.sv gold/rtl/mk_jobq_queue.sv gold/rtl/mk_jobq.sv gold/rtl/mk_seq_check.sv gold/rtl/mk_seq_xform.sv gold/rtl/mk_seq.sv gold/rtl/mk_engine.sv --top mk_engine

[gate]
read_slang -D SYNTHESIS -G NumDatapaths=1 -I gate/rtl gate/rtl/mk_pkg.sv gate/rtl/mk_agu_pkg.sv gate/rtl/mk_ram_sp.sv gate/rtl/mk_ram_2p.sv gate/rtl/mk_fifo.sv gate/rtl/mk_secded_enc.sv mk_secded_dec_box.sv gate/rtl/mk_spm.sv gate/rtl/mk_mulmod.sv gate/rtl/mk_bu_csa.sv gate/rtl/mk_bu_wallace.sv gate/rtl/mk_bu_adder.sv gate/rtl/mk_bu_tree.sv gate/rtl/mk_bu_reduce.sv gate/rtl/mk_bu.sv gate/rtl/mk_twg_rom.sv gate/rtl/mk_twg_amount.sv gate/rtl/mk_twg_shift.sv gate/rtl/mk_twg_base.sv gate/rtl/mk_twg_queue.sv gate/rtl/mk_twg_fifo.sv gate/rtl/mk_twg_load.sv gate/rtl/mk_twg.sv gate/rtl/mk_swr_fifo.sv gate/rtl/mk_swr.sv gate/rtl/mk_agu_twreq.sv gate/rtl/mk_agu_load.sv gate/rtl/mk_agu.sv gate/rtl/mk_dp_route.sv gate/rtl/mk_dma_fifo.sv gate/rtl/mk_dma_issue.sv gate/rtl/mk_dma_rd.sv gate/rtl/mk_dma_unpack.sv gate/rtl/mk_dma_pack.sv gate/rtl/mk_dma_wr.sv gate/rtl/mk_dma.sv gate/rtl/mk_crr_sum4.sv gate/rtl/mk_crr.sv gate/rtl/mk_jobq_queue.sv gate/rtl/mk_jobq.sv gate/rtl/mk_seq_check.sv gate/rtl/mk_seq_xform.sv gate/rtl/mk_seq.sv gate/rtl/mk_engine.sv --top mk_engine

[script]
hierarchy -top mk_engine
blackbox mk_* mk_engine %d
prep -top mk_engine

[strategy sat]
use sat
depth 5
