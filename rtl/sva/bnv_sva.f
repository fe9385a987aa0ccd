rtl/sva/bnv_sva_reset.sv
rtl/sva/bnv_arb_fn_fv_sva.sv
rtl/sva/bnv_arb_sq_fv_sva.sv
rtl/sva/bnv_arb_sva.sv
rtl/sva/bnv_atc_sva.sv
rtl/sva/bnv_atc_epoch_sva.sv
rtl/sva/bnv_cpl_fv_sva.sv
rtl/sva/bnv_cpl_sva.sv
rtl/sva/bnv_cpl_msix_sva.sv
rtl/sva/bnv_dma_fv_sva.sv
rtl/sva/bnv_dma_sva.sv
rtl/sva/bnv_dma_park_sva.sv
rtl/sva/bnv_dma_h2c_sva.sv
rtl/sva/bnv_dma_c2h_sva.sv
rtl/sva/bnv_fetch_sva.sv
rtl/sva/bnv_fw_regs_sva.sv
rtl/sva/bnv_life_sva.sv
rtl/sva/bnv_pcie_rx_sva.sv
rtl/sva/bnv_pcie_tx_sva.sv
rtl/sva/bnv_prp_sva.sv
rtl/sva/bnv_qctx_sva.sv
rtl/sva/bnv_regs_db_fv_sva.sv
rtl/sva/bnv_regs_db_sva.sv
rtl/sva/bnv_regs_sva.sv
rtl/sva/bnv_top_ring_fv_sva.sv
rtl/sva/bnv_track_sva.sv
rtl/sva/bnv_track_dispatch_sva.sv
rtl/sva/bnv_fifo_ram_sva.sv
rtl/sva/bnv_top_reset_sva.sv
