# CQ tail and phase of the completion engine, proved by induction at 2 and 4 entries
[tasks]
prove_cq2 prove cq2
prove_cq4 prove cq4
cover_cq2 cover cq2

[options]
prove: mode prove
prove: depth 4
prove: timeout 900
cover: mode cover
# Cover traces are turned into VCD by simulating the witness, much quicker than by the solver
cover: vcd_sim on
cover: depth 20
cover: timeout 900
multiclock off

[engines]
smtbmc bitwuzla

[script]
cq2: read_slang -DFV_CQ_SIZE=1 -DFV_LEMMAS --top fv_cpl_slot bnv_pkg.sv bnv_ram_1r1w.sv bnv_ram_1r1w_mask.sv bnv_ram_1r1w_lane.sv bnv_link_list.sv bnv_fifo.sv bnv_run_bme.sv bnv_rr_pick.sv bnv_cpl_hold.sv bnv_cpl_msix.sv bnv_cpl.sv fv_cpl_slot.sv
cq4: read_slang -DFV_CQ_SIZE=3 -DFV_LEMMAS --top fv_cpl_slot bnv_pkg.sv bnv_ram_1r1w.sv bnv_ram_1r1w_mask.sv bnv_ram_1r1w_lane.sv bnv_link_list.sv bnv_fifo.sv bnv_run_bme.sv bnv_rr_pick.sv bnv_cpl_hold.sv bnv_cpl_msix.sv bnv_cpl.sv fv_cpl_slot.sv
prep -top fv_cpl_slot
memory_map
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
fv_cpl_slot.sv
