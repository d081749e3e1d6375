# timing of the assembled block at one corner: the glue of pfd_top with each unit's routed netlist
# and parasitics where it has been laid out, and its synthesized netlist elsewhere
# environment: ASSEMBLED_LIBS, ASSEMBLED_GLUE, ASSEMBLED_ROUTED and ASSEMBLED_SYNTHESIZED
# ("instance netlist [spef]" triples and pairs), ASSEMBLED_SDC, ASSEMBLED_INSERTION

foreach lib $::env(ASSEMBLED_LIBS) {
  read_liberty $lib
}
read_verilog $::env(ASSEMBLED_GLUE)
foreach {instance netlist spef} $::env(ASSEMBLED_ROUTED) {
  read_verilog $netlist
}
foreach {instance netlist} $::env(ASSEMBLED_SYNTHESIZED) {
  read_verilog $netlist
}
link_design pfd_top
foreach {instance netlist spef} $::env(ASSEMBLED_ROUTED) {
  read_spef -path $instance $spef
}
read_sdc $::env(ASSEMBLED_SDC)

# the routed units carry their own clock trees; the flops of the glue and of a unit without a tree
# see an ideal clock at the expected insertion delay, where the unit constraints put them
set_propagated_clock [get_clocks clk]
set period [get_property [get_clocks clk] period]
proc ideal_clock {name pins} {
  create_clock -name $name -period $::period $pins
  set_clock_latency $::env(ASSEMBLED_INSERTION) [get_clocks $name]
  set_clock_uncertainty -setup 100 [get_clocks $name]
  set_clock_uncertainty -hold 20 [get_clocks $name]
}
ideal_clock clk_glue [get_pins */CLK]
foreach {instance netlist} $::env(ASSEMBLED_SYNTHESIZED) {
  ideal_clock clk_[string map {u_ {}} $instance] [get_pins $instance/clk]
}

# registers of the glue and of the routed units, so that every path between them is timed on
# netlists and parasitics that the layouts produced
set routed {}
foreach {instance netlist spef} $::env(ASSEMBLED_ROUTED) {
  lappend routed $instance
}
set launch_pins {}
set capture_pins {}
foreach pin [all_registers -clock_pins] {
  set name [get_full_name $pin]
  set slash [string first / $name]
  set owner [string range $name 0 [expr {$slash - 1}]]
  if {[string first / $name [expr {$slash + 1}]] < 0 || $owner in $routed} {
    lappend launch_pins $pin
  }
}
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  set slash [string first / $name]
  set owner [string range $name 0 [expr {$slash - 1}]]
  if {[string first / $name [expr {$slash + 1}]] < 0 || $owner in $routed} {
    lappend capture_pins $pin
  }
}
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
