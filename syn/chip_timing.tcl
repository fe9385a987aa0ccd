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

# Paths that enter each unit from outside it, named by the units they pass through. A point
# outside every unit is a top-level port or the top's own logic.
proc owner {pin} {
  if {[regexp {^(u_[a-z_0-9]+)/} [get_full_name $pin] -> instance]} { return $instance }
  return top
}
set chains [dict create]
foreach instance [get_cells u_*] {
  if {[llength [get_lib_cells -quiet */[get_property $instance ref_name]]] > 0} continue
  set inputs [get_pins -quiet [get_full_name $instance]/* -filter "direction == input"]
  if {[llength $inputs] == 0} continue
  foreach path_end [find_timing_paths -path_delay max -through $inputs -group_path_count 100 \
      -endpoint_path_count 1 -sort_by_slack] {
    set route {}
    foreach point [get_property $path_end points] {
      set unit [owner [get_property $point pin]]
      if {[lindex $route end] ne $unit} { lappend route $unit }
    }
    set slack [get_property $path_end slack]
    set key [join $route " > "]
    if {![dict exists $chains $key] || $slack < [lindex [dict get $chains $key] 0]} {
      dict set chains $key [list $slack [get_full_name [get_property $path_end startpoint]] \
        [get_full_name [get_property $path_end endpoint]]]
    }
  }
}
puts "Worst path of each route between units"
set rows {}
dict for {key value} $chains {
  lappend rows [list {*}$value $key]
}
foreach row [lsort -real -index 0 $rows] {
  lassign $row slack startpoint endpoint key
  puts [format "route %6.0f ps  %s  (%s -> %s)" $slack $key $startpoint $endpoint]
}
puts "time [clock seconds] done"
