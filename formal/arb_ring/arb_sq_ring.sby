# SQ ring rules of the arbiter pipeline, proved by induction at 2 and 4 entries
[tasks]
prove_sq2 prove sq2
prove_sq4 prove sq4
cover_sq4 cover sq4

[options]
prove: mode prove
prove: depth 4
prove: timeout 900
cover: mode cover
# Cover traces are turned into VCD by simulating the witness, much quicker than by the solver
cover: vcd_sim on
cover: depth 24
cover: timeout 900
multiclock off

[engines]
smtbmc bitwuzla

[script]
sq2: read_slang -DFV_SQ_SIZE=1 -DFV_LEMMAS --top fv_arb_sq_ring bnv_pkg.sv bnv_arb_pkg.sv bnv_ram_1r1w.sv bnv_ram_1r1w_mask.sv bnv_ram_1r1w_lane.sv bnv_arb_sq.sv fv_arb_sq_ring.sv
sq4: read_slang -DFV_SQ_SIZE=3 -DFV_LEMMAS --top fv_arb_sq_ring bnv_pkg.sv bnv_arb_pkg.sv bnv_ram_1r1w.sv bnv_ram_1r1w_mask.sv bnv_ram_1r1w_lane.sv bnv_arb_sq.sv fv_arb_sq_ring.sv
prep -top fv_arb_sq_ring

[files]
../../rtl/bnv_pkg.sv
../../rtl/bnv_arb_pkg.sv
../../rtl/common/bnv_ram_1r1w.sv
../../rtl/common/bnv_ram_1r1w_mask.sv
../../rtl/common/bnv_ram_1r1w_lane.sv
../../rtl/bnv_arb_sq.sv
fv_arb_sq_ring.sv
