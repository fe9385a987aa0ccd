# M27 sets the sweep's stage-1 forward flag at reset. The two sweeps run side by side from one zero
# state on the same inputs, resets included, and must give the same outputs in every cycle.
[tasks]
prove

[options]
mode prove
multiclock off

[engines]
abc pdr

[script]
read_slang --top bnv_track_sweep -G NUM_FUNC=2 -G NUM_TAG=4 gold/bnv_pkg.sv gold/common/bnv_ram_1r1w.sv gold/bnv_track_sweep.sv
hierarchy -top bnv_track_sweep
flatten
rename bnv_track_sweep gold
hierarchy -top gold
read_slang --top bnv_track_sweep -G NUM_FUNC=2 -G NUM_TAG=4 gate/bnv_pkg.sv gate/common/bnv_ram_1r1w.sv gate/bnv_track_sweep.sv
flatten bnv_track_sweep
rename bnv_track_sweep gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
prep -top miter
memory_map
setundef -zero -init
opt -fast

[files]
gold
gate
