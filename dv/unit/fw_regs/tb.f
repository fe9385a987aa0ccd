rtl/bnv_pkg.sv
rtl/common/bnv_ram_1r1w.sv
rtl/bnv_rr_pick.sv
rtl/bnv_fw_regs.sv
rtl/sva/bnv_sva_reset.sv
rtl/sva/bnv_fw_regs_sva.sv
dv/unit/fw_regs/tb_fw_regs.sv
