rtl/bnv_pkg.sv
rtl/bnv_arb_pkg.sv
rtl/common/bnv_ram_1r1w.sv
rtl/common/bnv_ram_1r1w_mask.sv
rtl/common/bnv_ram_1r1w_lane.sv
rtl/common/bnv_fifo.sv
rtl/bnv_arb_db.sv
rtl/bnv_arb_fn.sv
rtl/bnv_arb_list.sv
rtl/bnv_arb_sq.sv
rtl/bnv_arb.sv
rtl/sva/bnv_sva_reset.sv
rtl/sva/bnv_arb_sva.sv
dv/unit/arb/tb_arb.sv
