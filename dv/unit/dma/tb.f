rtl/bnv_pkg.sv
rtl/common/bnv_ram_1r1w.sv
rtl/common/bnv_ram_1r1w_mask.sv
rtl/common/bnv_ram_1r1w_lane.sv
rtl/common/bnv_fifo.sv
rtl/common/bnv_fifo_ram.sv
rtl/bnv_prp_fetch.sv
rtl/bnv_prp.sv
rtl/bnv_dma_queue.sv
rtl/bnv_dma_c2h.sv
rtl/bnv_dma_tag_ram.sv
rtl/bnv_dma_h2c.sv
rtl/bnv_dma_park.sv
rtl/bnv_dma.sv
rtl/sva/bnv_sva_reset.sv
rtl/sva/bnv_prp_sva.sv
rtl/sva/bnv_dma_fv_sva.sv
rtl/sva/bnv_dma_sva.sv
rtl/sva/bnv_dma_park_sva.sv
rtl/sva/bnv_dma_h2c_sva.sv
rtl/sva/bnv_dma_c2h_sva.sv
rtl/sva/bnv_fifo_ram_sva.sv
dv/unit/dma/tb_dma.sv
