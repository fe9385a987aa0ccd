+define+BNV_ASAP7_MACROS
rtl/common/bnv_ram_1r1w.sv
rtl/common/bnv_ram_1r1w_mask.sv
rtl/common/bnv_ram_1r1w_lane.sv
rtl/common/bnv_ram_1p.sv
rtl/common/bnv_fifo_ram.sv
rtl/sva/bnv_fifo_ram_sva.sv
syn/models/fakeregfile_128x64.sv
syn/models/fakeram7_256x32.sv
dv/unit/ram/tb_ram.sv
