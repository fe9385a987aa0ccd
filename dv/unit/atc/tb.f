rtl/bnv_pkg.sv
rtl/common/bnv_ram_1r1w.sv
rtl/common/bnv_fifo.sv
rtl/common/bnv_fifo_ram.sv
rtl/bnv_atc_epoch.sv
rtl/bnv_atc_inval.sv
rtl/bnv_atc_miss.sv
rtl/bnv_atc.sv
rtl/sva/bnv_sva_reset.sv
rtl/sva/bnv_atc_sva.sv
rtl/sva/bnv_atc_epoch_sva.sv
rtl/sva/bnv_fifo_ram_sva.sv
dv/unit/atc/tb_atc.sv
