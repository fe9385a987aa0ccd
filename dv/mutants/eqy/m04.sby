# M04 sets stage C's valid at reset in the arbiter's SQ pipeline. Two arbiters of two functions and
# two pool queues run side by side from one zero state on the same inputs, resets included, and
# must give the same outputs in every cycle.
[tasks]
prove

[options]
mode prove
multiclock off

[engines]
abc pdr

[script]
read_slang --top bnv_arb -G NUM_FUNC=2 -G NUM_POOL=2 -G NUM_TAG=96 gold/bnv_pkg.sv gold/bnv_arb_pkg.sv gold/common/bnv_ram_1r1w.sv gold/common/bnv_fifo.sv gold/bnv_arb_db.sv gold/bnv_arb_fn.sv gold/bnv_arb_list.sv gold/bnv_arb_sq.sv gold/bnv_arb.sv
hierarchy -top bnv_arb
flatten
rename bnv_arb gold
hierarchy -top gold
read_slang --top bnv_arb -G NUM_FUNC=2 -G NUM_POOL=2 -G NUM_TAG=96 gate/bnv_pkg.sv gate/bnv_arb_pkg.sv gate/common/bnv_ram_1r1w.sv gate/common/bnv_fifo.sv gate/bnv_arb_db.sv gate/bnv_arb_fn.sv gate/bnv_arb_list.sv gate/bnv_arb_sq.sv gate/bnv_arb.sv
flatten bnv_arb
rename bnv_arb gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
prep -top miter
memory_map
setundef -zero -init
opt -fast

[files]
gold
gate
