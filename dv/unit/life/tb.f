rtl/bnv_pkg.sv
rtl/common/bnv_ram_1r1w.sv
rtl/bnv_rr_pick.sv
rtl/bnv_life.sv
rtl/sva/bnv_sva_reset.sv
rtl/sva/bnv_life_sva.sv
dv/unit/life/tb_life.sv
