# Slow-corner timing of the whole chip, linked from the unit netlists, before placement
source [file dirname [info script]]/slow_corner.tcl
set top [expr {[info exists ::env(CHIP_TOP)] ? $::env(CHIP_TOP) : "bnv_top"}]
foreach netlist $::env(CHIP_NETLISTS) {
  read_verilog $netlist
}
link_design $top
read_sdc $::env(CHIP_SDC)

# Reset pins are checked after placement, once the reset tree is built. The unit runs leave them
# out the same way, because there the reset port is a false path.
set_false_path -to [all_registers -async_pins]

# Unit runs
puts "Unit runs"
foreach unit $::env(CHIP_UNITS) {
  set status_file $::env(CHIP_UNITS_DIR)/$unit/$unit.synth_status
  set status "not run"
  if {[file exists $status_file]} {
    set fh [open $status_file]
    set status [string trim [read $fh]]
    close $fh
  }
  set linked [expr {[file exists $::env(CHIP_UNITS_DIR)/$unit/$unit.repaired.v] ? "linked" : "missing"}]
  puts [format "unit %-12s %-8s %s" $unit $linked $status]
}

# Cells, area and macros of the linked netlist
puts "time [clock seconds] linked"
set counts [dict create]
foreach cell [get_cells -hierarchical *] {
  dict incr counts [get_property $cell ref_name]
}
set cells 0
set area 0.0
dict for {name count} $counts {
  set lib_cell [get_lib_cells -quiet */$name]
  if {[llength $lib_cell] == 0} {
    if {$name in $::env(CHIP_UNITS) && ![file exists $::env(CHIP_UNITS_DIR)/$name/$name.repaired.v]} {
      puts "chip black box $name"
    }
    continue
  }
  incr cells $count
  set area [expr {$area + $count * [get_property [lindex $lib_cell 0] area]}]
  if {[string match fake* $name]} {
    puts "chip macros $name $count"
  }
}
puts [format "chip cells %d area %.0f" $cells $area]

# The unit netlists were buffered in their own runs, so a net between units drives one input
# buffer in each unit it reaches. Buffering the linked chip again took minutes per 50,000 cells,
# so it is not done here.
report_checks -path_delay max -path_group clk -group_path_count 5 -format full -fields {fanout} -digits 0
report_worst_slack -max -digits 0
report_tns -digits 0
report_checks -path_delay max -group_path_count 200 -format end -digits 0

puts "time [clock seconds] reported"

# Worst path between each pair of units, among the worst paths of the worst endpoints. A point
# outside every unit is a top-level port or the top's own logic.
proc owner {pin} {
  set name [get_full_name $pin]
  if {[regexp {^(u_[a-z_0-9]+)/} $name -> instance]} { return $instance }
  return top
}
set pairs [dict create]
set path_ends [find_timing_paths -path_delay max -group_path_count 20000 -endpoint_path_count 1 \
  -sort_by_slack]
foreach path_end $path_ends {
  if {[regexp {/(RESETN|SETN)$} [get_full_name [get_property $path_end endpoint]]]} continue
  set from [owner [get_property $path_end startpoint]]
  set to [owner [get_property $path_end endpoint]]
  if {$from eq $to} continue
  set slack [get_property $path_end slack]
  set key "$from $to"
  if {![dict exists $pairs $key]} {
    dict set pairs $key [list $slack 0 [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
  dict set pairs $key [lreplace [dict get $pairs $key] 1 1 [expr {[lindex [dict get $pairs $key] 1] + 1}]]
}
puts "Paths between units, among the worst [llength $path_ends] endpoints"
dict for {key value} $pairs {
  lassign $value slack count startpoint endpoint
  puts [format "crossing %-12s %-12s %6.0f %5d %s -> %s" {*}$key $slack $count $startpoint $endpoint]
}
puts "time [clock seconds] done"
