rtl/bnv_pkg.sv
rtl/common/bnv_ram_1r1w.sv
rtl/common/bnv_fifo.sv
rtl/bnv_regs_db.sv
rtl/bnv_regs.sv
rtl/sva/bnv_sva_reset.sv
rtl/sva/bnv_regs_sva.sv
rtl/sva/bnv_regs_db_sva.sv
dv/unit/regs/tb_regs.sv
