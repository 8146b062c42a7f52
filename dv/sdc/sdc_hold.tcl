# Port budget hold check

set clock_period 2500.0
set budget_max 500.0
set budget_min 50.0
set reference u_flop/CLK
set errors {}

proc fail {message} {
  lappend ::errors $message
  puts "sdc: FAIL $message"
}

# Read the fast corner
# These are the BC files of the platform, and the SIMPLE file warns about
# timing groups on output pins on every read, so that warning is silenced.
suppress_msg 1212
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach name {
  asap7sc7p5t_AO_RVT_FF_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_FF_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib
} {
  puts "sdc: reading $name"
  read_liberty $lib_dir/$name
}

puts "sdc: reading $::env(FSH_SDC_NETLIST)"
read_verilog $::env(FSH_SDC_NETLIST)
link_design fsh_sdc_hold

# Read the constraints as a layout run does
# Layout runs are the ones that time hold, and they set FSH_LAYOUT, so the
# port delays are referred to a flop's clock pin here too. With an ideal
# clock the pin's latency is zero and the slacks equal those of the bare edge.
set ::env(FSH_LAYOUT) 1
puts "sdc: reading $::env(FSH_SDC_CONSTRAINTS) with FSH_LAYOUT set"
read_sdc $::env(FSH_SDC_CONSTRAINTS)

# Read back the port delays
set written $::env(FSH_SDC_OUT)/written.sdc
write_sdc -no_timestamp $written
set delay_pattern {^set_(input|output)_delay (-?[0-9.]+) -clock \[get_clocks \{clk\}\] -(min|max) -add_delay(?: -reference_pin \[get_pins \{([^\}]+)\}\])? \[get_ports \{([^\}]+)\}\]$}
set clock_pattern {^create_clock -name clk -period ([0-9.]+) \[get_ports \{clk\}\]$}
set file [open $written]
set period {}
while {[gets $file line] >= 0} {
  if {$line eq "" || [string match "#*" $line] || $line eq "current_design fsh_sdc_hold"} {
    continue
  }
  if {[regexp $clock_pattern $line -> value]} {
    set period $value
  } elseif {[regexp $delay_pattern $line -> direction value min_max pin port]} {
    set key "$port $min_max"
    if {[info exists delays($key)]} {
      fail "two $min_max delays on $port"
    }
    set delays($key) $value
    set pins($key) $pin
  } else {
    fail "cannot parse '$line' in $written"
  }
}
close $file

# Compare the clock and the port delays with the budgets
if {$period eq "" || $period != $clock_period} {
  fail "clock period '$period', expected $clock_period ps"
}
foreach {port min_max expected} [list \
  in_data max $budget_max in_data min $budget_min \
  out_data max $budget_max out_data min [expr {-$budget_min}]] {
  set key "$port $min_max"
  if {![info exists delays($key)]} {
    fail "no $min_max delay on $port"
    continue
  }
  puts "sdc: $port $min_max delay $delays($key) ps, expected $expected ps, reference pin '$pins($key)'"
  if {$delays($key) != $expected} {
    fail "$port $min_max delay $delays($key) ps, expected $expected ps"
  }
  if {$pins($key) ne $reference} {
    fail "$port $min_max delay refers to '$pins($key)', expected $reference"
  }
}
if {[info exists delays(clk\ min)] || [info exists delays(clk\ max)]} {
  fail "the clock port has an input delay"
}

# Time hold at the output and at the flop
proc hold_slack {label args} {
  set ends [find_timing_paths -path_delay min {*}$args]
  if {[llength $ends] != 1} {
    fail "[llength $ends] hold paths $label"
    return {}
  }
  set end [lindex $ends 0]
  set slack [get_property $end slack]
  if {![string is double -strict $slack]} {
    fail "cannot read the hold slack $label from '$slack'"
    return {}
  }
  set arrival [sta::format_time [$end data_arrival_time] 1]
  set required [sta::format_time [$end data_required_time] 1]
  puts "sdc: hold $label arrival $arrival ps, required $required ps, slack [format %.1f $slack] ps"
  return $slack
}
set output_slack [hold_slack "at out_data" -to [get_ports out_data]]
hold_slack "at u_flop/D" -to [get_pins u_flop/D]

# Require the output violation
# The flop and inverter reach out_data about 34 ps after the edge, short of
# the 50 ps of hold that the far flop is given, so a negative slack shows that
# the constraints check hold at outputs.
if {$output_slack ne "" && $output_slack >= 0} {
  fail "hold slack at out_data is [format %.1f $output_slack] ps, so the constraints do not check hold at outputs"
}

if {[llength $errors] > 0} {
  puts "sdc: failed"
  exit 1
}
puts "sdc: all checks passed"
