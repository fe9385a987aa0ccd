# Doorbell target: safety and progress bounded to depth 12. The progress task allows two cycles
# of latency beyond arbiter stalls and earlier events, and a latency of one fails at this depth.
# A copy of bnv_regs_db whose FIFO push waits one more cycle fails bmc_progress at step 11.
[tasks]
bmc_safety bmc safety
bmc_progress bmc progress
cover safety

[options]
bmc: mode bmc
bmc: timeout 900
bmc: depth 12
cover: mode cover
# Cover traces are turned into VCD by simulating the witness, much quicker than by the solver
cover: vcd_sim on
cover: timeout 900
cover: depth 30
multiclock off
vcd_sim on

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
progress: read_slang -DFV_PROGRESS -DFV_PROGRESS_BOUND=2 --top fv_regs_db bnv_pkg.sv bnv_ram_1r1w.sv bnv_fifo.sv bnv_regs_db.sv fv_regs_db.sv
safety: read_slang --top fv_regs_db bnv_pkg.sv bnv_ram_1r1w.sv bnv_fifo.sv bnv_regs_db.sv fv_regs_db.sv
prep -top fv_regs_db
memory_map
opt -fast

[files]
../../rtl/bnv_pkg.sv
../../rtl/common/bnv_ram_1r1w.sv
../../rtl/common/bnv_fifo.sv
../../rtl/bnv_regs_db.sv
fv_regs_db.sv
