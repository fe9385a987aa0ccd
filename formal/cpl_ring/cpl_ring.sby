[tasks]
bmc_cq2 bmc cq2h ring
bmc_cq4 bmc cq4h ring
bmc_wrap_cq2 bmc free ring
bmc_full_cq2 bmc full
cover_cq4 cover cq4h ring
cover_wrap_cq2 cover free ring
cover_full_cq2 cover full

[options]
bmc: mode bmc
bmc: timeout 900
cq2h: depth 15
cq4h: depth 15
free: depth 16
full: depth 28
cover: mode cover
# Cover traces are turned into VCD by simulating the witness, much quicker than by the solver
cover: vcd_sim on
cover: timeout 900
multiclock off

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
cq2h: read_slang -DFV_CQ_SIZE=1 --top fv_cpl_ring bnv_pkg.sv bnv_ram_1r1w.sv bnv_ram_1r1w_mask.sv bnv_ram_1r1w_lane.sv bnv_link_list.sv bnv_fifo.sv bnv_run_bme.sv bnv_rr_pick.sv bnv_cpl_hold.sv bnv_cpl_msix.sv bnv_cpl.sv fv_cpl_ring.sv
cq4h: read_slang -DFV_CQ_SIZE=3 --top fv_cpl_ring bnv_pkg.sv bnv_ram_1r1w.sv bnv_ram_1r1w_mask.sv bnv_ram_1r1w_lane.sv bnv_link_list.sv bnv_fifo.sv bnv_run_bme.sv bnv_rr_pick.sv bnv_cpl_hold.sv bnv_cpl_msix.sv bnv_cpl.sv fv_cpl_ring.sv
free: read_slang -DFV_CQ_SIZE=1 -DFV_NO_HOST --top fv_cpl_ring bnv_pkg.sv bnv_ram_1r1w.sv bnv_ram_1r1w_mask.sv bnv_ram_1r1w_lane.sv bnv_link_list.sv bnv_fifo.sv bnv_run_bme.sv bnv_rr_pick.sv bnv_cpl_hold.sv bnv_cpl_msix.sv bnv_cpl.sv fv_cpl_ring.sv
full: read_slang --top fv_cpl_full bnv_pkg.sv bnv_ram_1r1w.sv bnv_ram_1r1w_mask.sv bnv_ram_1r1w_lane.sv bnv_link_list.sv bnv_fifo.sv bnv_run_bme.sv bnv_rr_pick.sv bnv_cpl_hold.sv bnv_cpl_msix.sv bnv_cpl.sv fv_cpl_full.sv
ring: prep -top fv_cpl_ring
full: prep -top fv_cpl_full
memory_map
setundef -zero -init
opt -fast

[files]
../../rtl/bnv_pkg.sv
../../rtl/common/bnv_ram_1r1w.sv
../../rtl/common/bnv_ram_1r1w_mask.sv
../../rtl/common/bnv_ram_1r1w_lane.sv
../../rtl/common/bnv_link_list.sv
../../rtl/common/bnv_fifo.sv
../../rtl/common/bnv_run_bme.sv
../../rtl/bnv_rr_pick.sv
../../rtl/bnv_cpl_hold.sv
../../rtl/bnv_cpl_msix.sv
../../rtl/bnv_cpl.sv
fv_cpl_ring.sv
fv_cpl_full.sv
