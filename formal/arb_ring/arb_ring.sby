# Ring and CQ slot rules for one SQ on one CQ of sizes 2 to 5 and 2 to 4 entries
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: timeout 900
bmc: depth 20
cover: mode cover
# Cover traces are turned into VCD by simulating the witness, much quicker than by the solver
cover: vcd_sim on
cover: timeout 1800
cover: depth 24
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --top fv_arb_ring bnv_pkg.sv bnv_arb_pkg.sv bnv_ram_1r1w.sv bnv_ram_1r1w_mask.sv bnv_ram_1r1w_lane.sv bnv_fifo.sv bnv_arb_db.sv bnv_arb_fn.sv bnv_arb_list.sv bnv_arb_sq.sv bnv_arb.sv fv_arb_ring.sv
prep -top fv_arb_ring
memory_map

[files]
../../rtl/bnv_pkg.sv
../../rtl/bnv_arb_pkg.sv
../../rtl/common/bnv_ram_1r1w.sv
../../rtl/common/bnv_ram_1r1w_mask.sv
../../rtl/common/bnv_ram_1r1w_lane.sv
../../rtl/common/bnv_fifo.sv
../../rtl/bnv_arb_db.sv
../../rtl/bnv_arb_fn.sv
../../rtl/bnv_arb_list.sv
../../rtl/bnv_arb_sq.sv
../../rtl/bnv_arb.sv
fv_arb_ring.sv
