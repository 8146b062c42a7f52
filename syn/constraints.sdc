# Feshie-EMB timing constraints

set clk_period 2500

# Clock
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
# Every port faces a neighbouring unit or an AXI interconnect that registers
# it, so 20% of the period is left to the far side. An input may change
# io_min after the edge, the far flop's clock-to-Q. An output must in turn
# hold io_min after the edge, so its minimum delay is negative. Both sides
# of a unit boundary then assume the same 50 ps.
set io_max [expr {0.20 * $clk_period}]
set io_min [expr {0.02 * $clk_period}]
set data_inputs [all_inputs -no_clocks]

# Layout runs refer the budgets to the clock pin of one flop. The far flop
# sits on the same clock tree in fsh_top, so after CTS the port is timed
# against the real insertion delay at each corner instead of against an
# ideal edge, which would ask for a hold buffer on every input. Take a
# rising-edge flop (DFFH), because the RAM wrappers also hold falling-edge
# flops (DFFL).
set io_reference {}
if {[info exists ::env(FSH_LAYOUT)]} {
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {[string match DFFH* [get_property [get_cells -of_objects $pin] ref_name]]} {
      set io_reference [list -reference_pin $pin]
      break
    }
  }
}

set_input_delay -max $io_max -clock clk {*}$io_reference $data_inputs
set_input_delay -min $io_min -clock clk {*}$io_reference $data_inputs
set_output_delay -max $io_max -clock clk {*}$io_reference [all_outputs]
set_output_delay -min [expr {-$io_min}] -clock clk {*}$io_reference [all_outputs]

# Reset
# Cut setup and recovery on every path from the reset before placement,
# because its fanout (over 4,000 pins at the top) is still unbuffered here.
# The reset is synchronized in fsh_rst_sync and its tree is built and timed
# at placement, so layout runs (FSH_LAYOUT) keep these checks. A unit sees
# the reset at its port, the top at the synchronizer flops.
if {![info exists ::env(FSH_LAYOUT)]} {
  set_false_path -setup -from [get_ports rst_n]
  set reset_sync_regs [get_cells -quiet u_rst_sync*]
  if {[llength $reset_sync_regs] > 0} {
    set_false_path -setup -from $reset_sync_regs
  }
  set_false_path -setup -to [all_registers -async_pins]
}
