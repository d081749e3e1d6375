# timing of the assembled block at one corner: the glue of pfd_top with each unit's routed netlist
# and parasitics where it has been laid out, and the unit's ports alone elsewhere
# environment: ASSEMBLED_LIBS, ASSEMBLED_GLUE, ASSEMBLED_ROUTED and ASSEMBLED_BOXES
# ("instance netlist [spef]" triples and pairs), ASSEMBLED_SDC, ASSEMBLED_INSERTION

foreach lib $::env(ASSEMBLED_LIBS) {
  read_liberty $lib
}
read_verilog $::env(ASSEMBLED_GLUE)
foreach {instance netlist spef} $::env(ASSEMBLED_ROUTED) {
  read_verilog $netlist
}
foreach {instance netlist} $::env(ASSEMBLED_BOXES) {
  read_verilog $netlist
}
link_design pfd_top
foreach {instance netlist spef} $::env(ASSEMBLED_ROUTED) {
  read_spef -path $instance $spef
}
read_sdc $::env(ASSEMBLED_SDC)

# a balanced top-level tree is modelled: each routed unit's clock port is delayed so that its local
# reset flop, the reference of the unit constraints, sees the edge when that of the latest routed
# unit does, and the flops of the glue see an ideal clock then
set_propagated_clock [get_clocks clk]
set period [get_property [get_clocks clk] period]
proc reference_latency {instance} {
  set paths [find_timing_paths -to [get_pins $instance/u_rst_local.stage1_q*/RESETN] -path_delay max]
  return [[lindex $paths 0] target_clk_delay]
}
set latency {}
set target 0
foreach {instance netlist spef} $::env(ASSEMBLED_ROUTED) {
  dict set latency $instance [reference_latency $instance]
  set target [expr {max($target, [dict get $latency $instance])}]
}
if {[dict size $latency] == 0} {
  set target [expr {$::env(ASSEMBLED_INSERTION) * 1e-12}]
}
foreach {instance netlist spef} $::env(ASSEMBLED_ROUTED) {
  set offset [expr {$target - [dict get $latency $instance]}]
  puts "check reference_latency $instance [sta::format_time [dict get $latency $instance] 1]"
  foreach pin [get_pins -of_objects [get_nets $instance/clk]] {
    if {[llength [split [get_full_name $pin] /]] > 2} {
      set_assigned_delay -net -from [get_ports clk] -to $pin [sta::format_time $offset 3]
    }
  }
}
proc ideal_clock {name pins} {
  create_clock -name $name -period $::period $pins
  set_clock_latency [sta::format_time $::target 3] [get_clocks $name]
  set_clock_uncertainty -setup 100 [get_clocks $name]
  set_clock_uncertainty -hold 20 [get_clocks $name]
}
ideal_clock clk_glue [get_pins */CLK]

# registers of the glue and of the routed units, so that every path between them is timed on
# netlists and parasitics that the layouts produced
set routed {}
foreach {instance netlist spef} $::env(ASSEMBLED_ROUTED) {
  lappend routed $instance
}
proc laid_out {pins routed} {
  set kept {}
  foreach pin $pins {
    set name [get_full_name $pin]
    set slash [string first / $name]
    if {[string first / $name [expr {$slash + 1}]] < 0 || [string range $name 0 [expr {$slash - 1}]] in $routed} {
      lappend kept $pin
    }
  }
  return $kept
}
set launch_pins [laid_out [all_registers -clock_pins] $routed]
set capture_pins [laid_out [all_registers -data_pins] $routed]
set boundary_pins {}
foreach instance $routed {
  set boundary_pins [concat $boundary_pins [get_pins $instance/*]]
}
set boundary_pins [delete_from_list $boundary_pins [get_pins */clk]]
puts "check routed_units [llength $routed]"

# paths between those registers that cross a boundary of a routed unit
foreach {check delay} {setup max hold min} {
  set paths [find_timing_paths -from $launch_pins -through $boundary_pins -to $capture_pins \
    -path_delay $delay -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]
  set worst 0
  foreach path $paths {
    set slack [$path slack]
    if {$slack < $worst} {
      set worst $slack
    }
  }
  puts "check ${check}_violations [llength $paths]"
  puts "check ${check}_wns [sta::format_time $worst 2]"
  report_checks -from $launch_pins -through $boundary_pins -to $capture_pins -path_delay $delay \
    -group_path_count 20 -format summary -slack_max 0
}
