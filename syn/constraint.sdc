# bnv_top timing constraints, ASAP7 units (ps)
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# A port is driven or sampled by a flop on the same clock tree, so the port delays start from the
# clock arrival at one of the block's own flops. That arrival is zero with ideal clocks and the
# corner's insertion delay once the tree is built. A fixed clock latency would fit one unit at one
# corner only.
set io_clock [list -clock clk]
set flops [get_cells -quiet -hierarchical -filter "ref_name =~ DFF*"]
if {[llength $flops] > 0} {
  lappend io_clock -reference_pin [get_pins [get_full_name [lindex $flops 0]]/CLK]
}

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay {*}$io_clock -max [expr {0.3 * $clk_period}] $data_inputs
set_input_delay {*}$io_clock -min 20 $data_inputs
set_output_delay {*}$io_clock -max [expr {0.3 * $clk_period}] [all_outputs]
set_output_delay {*}$io_clock -min 20 [all_outputs]

# Inputs are driven and outputs loaded as the platform does for mapping, so that a unit run
# buffers the fanout of its own inputs.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# rst_n only clears the two-stage reset synchronizer asynchronously, and its release is
# resynchronized there, so the port itself has no timed path.
set_false_path -from [get_ports rst_n]
