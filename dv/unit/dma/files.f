-Irtl
rtl/mk_pkg.sv
rtl/mk_fifo.sv
rtl/mk_ram_2p.sv
rtl/mk_fifo_ram.sv
rtl/mk_dma_issue.sv
rtl/mk_dma_rd.sv
rtl/mk_dma_unpack.sv
rtl/mk_dma_pack.sv
rtl/mk_dma_wr.sv
rtl/mk_dma_order.sv
rtl/mk_dma.sv
dv/unit/dma/tb_mk_dma.sv
