# M27 sets the sweep's stage-1 forward flag at reset. The sweep and its mutated copy start from
# one state with reset asserted, see the same inputs, resets included, and must give the same
# outputs in every cycle. The miter's relation between the two copies closes the induction.
[options]
mode prove
depth 3
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --top m27_miter gold/bnv_pkg.sv gold/common/bnv_ram_1r1w.sv gold/common/bnv_ram_1r1w_mask.sv gold/common/bnv_ram_1r1w_lane.sv gold/bnv_track_sweep.sv gate/common/bnv_ram_1r1w.sv gate/common/bnv_ram_1r1w_mask.sv gate/common/bnv_ram_1r1w_lane.sv gate/bnv_track_sweep.sv m27_miter.sv
prep -top m27_miter

[files]
gold
gate
m27_miter.sv
