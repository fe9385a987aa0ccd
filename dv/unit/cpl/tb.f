rtl/bnv_pkg.sv
rtl/common/bnv_ram_1r1w.sv
rtl/common/bnv_ram_1r1w_mask.sv
rtl/common/bnv_ram_1r1w_lane.sv
rtl/common/bnv_link_list.sv
rtl/common/bnv_fifo.sv
rtl/common/bnv_run_bme.sv
rtl/bnv_cpl_hold.sv
rtl/bnv_cpl_msix.sv
rtl/bnv_cpl.sv
rtl/sva/bnv_sva_reset.sv
rtl/sva/bnv_cpl_sva.sv
rtl/sva/bnv_cpl_msix_sva.sv
rtl/sva/bnv_cpl_fv_sva.sv
dv/unit/cpl/tb_cpl.sv
