rtl/bnv_pkg.sv
rtl/bnv_arb_pkg.sv
rtl/common/bnv_reset_sync.sv
rtl/common/bnv_ram_1p.sv
rtl/common/bnv_ram_1r1w.sv
rtl/common/bnv_ram_1r1w_mask.sv
rtl/common/bnv_ram_1r1w_lane.sv
rtl/common/bnv_link_list.sv
rtl/common/bnv_fifo.sv
rtl/common/bnv_fifo_ram.sv
rtl/common/bnv_run_bme.sv
rtl/bnv_rr_pick.sv
rtl/bnv_pcie_rx.sv
rtl/bnv_regs_db.sv
rtl/bnv_regs.sv
rtl/bnv_life.sv
rtl/bnv_qctx.sv
rtl/bnv_arb_db.sv
rtl/bnv_arb_sq.sv
rtl/bnv_arb_list.sv
rtl/bnv_arb_fn.sv
rtl/bnv_arb.sv
rtl/bnv_fetch_rel.sv
rtl/bnv_fetch.sv
rtl/bnv_track_free.sv
rtl/bnv_track_sweep.sv
rtl/bnv_track_list.sv
rtl/bnv_track_abort.sv
rtl/bnv_track_dispatch.sv
rtl/bnv_track.sv
rtl/bnv_prp_fetch.sv
rtl/bnv_prp.sv
rtl/bnv_dma_queue.sv
rtl/bnv_dma_c2h.sv
rtl/bnv_dma_tag_ram.sv
rtl/bnv_dma_h2c.sv
rtl/bnv_dma_park.sv
rtl/bnv_dma.sv
rtl/bnv_atc_miss.sv
rtl/bnv_atc_epoch.sv
rtl/bnv_atc_inval.sv
rtl/bnv_atc.sv
rtl/bnv_cpl_hold.sv
rtl/bnv_cpl_msix.sv
rtl/bnv_cpl.sv
rtl/bnv_pcie_tx.sv
rtl/bnv_fw_regs.sv
rtl/bnv_top.sv
