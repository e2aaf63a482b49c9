// Sources of the engine, packages first, paths from the repository root
+incdir+rtl
rtl/mk_pkg.sv
rtl/mk_agu_pkg.sv
rtl/mk_ram_sp.sv
rtl/mk_ram_2p.sv
rtl/mk_fifo.sv
rtl/mk_fifo_ram.sv
rtl/mk_secded_enc.sv
rtl/mk_secded_dec.sv
rtl/mk_spm.sv
rtl/mk_mulmod.sv
rtl/mk_bu_csa.sv
rtl/mk_bu_wallace.sv
rtl/mk_bu_adder.sv
rtl/mk_bu_tree.sv
rtl/mk_bu_reduce.sv
rtl/mk_bu.sv
rtl/mk_twg_rom.sv
rtl/mk_twg_amount.sv
rtl/mk_twg_shift.sv
rtl/mk_twg_base.sv
rtl/mk_twg_queue.sv
rtl/mk_twg_load.sv
rtl/mk_twg.sv
rtl/mk_swr.sv
rtl/mk_agu_twreq.sv
rtl/mk_agu_load.sv
rtl/mk_agu.sv
rtl/mk_dp_route.sv
rtl/mk_dp1_route.sv
rtl/mk_store_select.sv
rtl/mk_dma_issue.sv
rtl/mk_dma_rd.sv
rtl/mk_dma_unpack.sv
rtl/mk_dma_pack.sv
rtl/mk_dma_wr.sv
rtl/mk_dma_order.sv
rtl/mk_dma.sv
rtl/mk_crr_sum4.sv
rtl/mk_crr.sv
rtl/mk_jobq_queue.sv
rtl/mk_jobq.sv
rtl/mk_seq_pkg.sv
rtl/mk_seq_check.sv
rtl/mk_seq_xform.sv
rtl/mk_seq_pass.sv
rtl/mk_seq_load.sv
rtl/mk_seq_store.sv
rtl/mk_seq_chunk.sv
rtl/mk_seq_table.sv
rtl/mk_seq.sv
rtl/mk_fstep_plan.sv
rtl/mk_fstep.sv
rtl/mk_engine.sv
