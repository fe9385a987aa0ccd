# Slow-corner timing of one unit synthesized by the stock flow, before placement
source [file dirname [info script]]/slow_corner.tcl
foreach lef {
  asap7_tech_1x_201209.lef asap7sc7p5t_28_R_1x_220121a.lef fakeregfile_128x64.lef
  fakeram7_256x32.lef
} {
  read_lef $platform/lef/$lef
}
read_verilog $::env(UNIT_NETLIST)
link_design $::env(UNIT)
read_sdc $::env(UNIT_SDC)

# The unit's inputs and outputs carry the top-level port budgets. Large fanouts are buffered
# first, because the flow only builds buffer trees after placement.
report_design_area
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# repair_design leaves a net that a port drives as it is, so every input gets a buffer first, as
# in the layout flow. Its fanout is then buffered like any other net.
buffer_ports -inputs
repair_design -pre_placement
report_checks -path_delay max -group_path_count 3 -format full -fields {fanout} -digits 0
report_worst_slack -max -digits 0
report_tns -digits 0
report_checks -path_delay max -group_path_count 200 -format end -digits 0

# The buffered netlist is what the whole-chip run links
if {[info exists ::env(UNIT_REPAIRED)]} {
  write_verilog $::env(UNIT_REPAIRED)
}
