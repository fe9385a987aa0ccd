[tasks]
bmc_cq2 bmc cq2
bmc_cq4 bmc cq4

[options]
bmc: mode bmc
bmc: timeout 900
bmc: depth 15
multiclock off

[engines]
bmc: abc bmc3

[script]
cq2: read_slang -DFV_CQ_SIZE=1 --top fv_cpl_ring bnv_pkg.sv bnv_ram_1r1w.sv bnv_fifo.sv bnv_rr_pick.sv bnv_cpl_hold.sv bnv_cpl_msix.sv bnv_cpl.sv fv_cpl_ring.sv
cq4: read_slang -DFV_CQ_SIZE=3 --top fv_cpl_ring bnv_pkg.sv bnv_ram_1r1w.sv bnv_fifo.sv bnv_rr_pick.sv bnv_cpl_hold.sv bnv_cpl_msix.sv bnv_cpl.sv fv_cpl_ring.sv
prep -top fv_cpl_ring
memory_map
setundef -zero -init
opt -fast

[files]
../../rtl/bnv_pkg.sv
../../rtl/common/bnv_ram_1r1w.sv
../../rtl/common/bnv_fifo.sv
../../rtl/bnv_rr_pick.sv
../../rtl/bnv_cpl_hold.sv
../../rtl/bnv_cpl_msix.sv
../../rtl/bnv_cpl.sv
fv_cpl_ring.sv
