rtl/bnv_pkg.sv
rtl/common/bnv_ram_1r1w.sv
rtl/common/bnv_fifo.sv
rtl/bnv_prp_fetch.sv
rtl/bnv_prp.sv
rtl/sva/bnv_sva_reset.sv
rtl/sva/bnv_prp_sva.sv
dv/unit/prp/tb_prp.sv
