rtl/bnv_pkg.sv
rtl/common/bnv_ram_1r1w.sv
rtl/common/bnv_ram_1r1w_mask.sv
rtl/common/bnv_ram_1r1w_lane.sv
rtl/common/bnv_fifo.sv
rtl/bnv_fetch_rel.sv
rtl/bnv_fetch.sv
rtl/sva/bnv_sva_reset.sv
rtl/sva/bnv_fetch_sva.sv
dv/unit/fetch/tb_fetch.sv
