rtl/bnv_pkg.sv
rtl/common/bnv_ram_1r1w.sv
rtl/bnv_qctx.sv
rtl/sva/bnv_sva_reset.sv
rtl/sva/bnv_qctx_sva.sv
dv/unit/qctx/tb_qctx.sv
