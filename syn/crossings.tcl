# Combinational crossings between the units of bnv_top, from the RTL before technology mapping
yosys -import

set out_dir $::env(CROSS_DIR)

set files {}
set f [open rtl/bnv.f r]
while {[gets $f line] >= 0} {
  set line [string trim $line]
  if {$line ne "" && [string index $line 0] ne "#"} { lappend files $line }
}
close $f
lappend files syn/models/fakeram7_256x32.sv syn/models/fakeregfile_128x64.sv

# The unit's submodules are flattened into it. Memories are mapped to flops, so that a read port
# without a register is seen as logic from its address.
set unit $::env(UNIT)
read_slang -D SYNTHESIS -D BNV_ASAP7_MACROS --ignore-assertions --top $unit \
  --blackboxed-module fakeram7_256x32 --blackboxed-module fakeregfile_128x64 {*}$files
hierarchy -check -top $unit
yosys proc
flatten
opt
memory
opt -fast

proc longest_path {selection} {
  global out_dir
  tee -q -o $out_dir/ltp.txt ltp -noff {*}$selection
  set fh [open $out_dir/ltp.txt]
  set text [read $fh]
  close $fh
  if {[regexp {length=([0-9]+)} $text -> length]} { return $length }
  return 0
}

proc port_name {path} { return [lindex [split $path /] end] }

set outputs [open $out_dir/$unit.outputs.md w]
set inputs [open $out_dir/$unit.inputs.md w]

# Outputs with a path from an input that meets no flop. The depth is counted on the cells that
# lie between those inputs and the output.
foreach path [lsort [tee -q -s result.string select -list $unit/o:*]] {
  set name [port_name $path]
  select -set cone $unit/w:$name %cie*
  set sources [tee -q -s result.string select -list @cone $unit/i:* %i]
  if {$sources eq ""} continue
  select -set between @cone @cone $unit/i:* %i %coe* %i
  set depth [longest_path {@between}]
  set names [lsort [lmap source $sources {port_name $source}]]
  puts $outputs "| `$unit` | `$name` | [join [lmap n $names {string cat `$n`}] {, }] | $depth |"
}

# Inputs that meet logic before their first flop
foreach path [lsort [tee -q -s result.string select -list $unit/i:*]] {
  set name [port_name $path]
  if {$name in {clk rst_n}} continue
  set logic [tee -q -s result.string select -list $unit/w:$name %coe1 $unit/c:* %i]
  if {$logic eq ""} continue
  puts $inputs "| `$unit` | `$name` |"
}
close $outputs
close $inputs
