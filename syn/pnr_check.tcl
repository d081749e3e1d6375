# timing of a routed unit at one corner, its nets without wires, and its ports and endpoints
# without constraints
# environment: CHECK_LEFS, CHECK_LIBS, CHECK_DEF, CHECK_SDC, CHECK_SPEF

foreach lef $::env(CHECK_LEFS) {
  read_lef $lef
}
foreach lib $::env(CHECK_LIBS) {
  read_liberty $lib
}
read_def $::env(CHECK_DEF)
read_sdc $::env(CHECK_SDC)
read_spef $::env(CHECK_SPEF)
set_propagated_clock [all_clocks]

# nets other than supplies with two or more pins and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "check unrouted $unrouted"

# ports without a minimum and a maximum delay on both edges, as the constraints were read
set handle [file tempfile sdc_copy]
close $handle
write_sdc $sdc_copy
set handle [open $sdc_copy]
set delays [dict create]
foreach line [split [read $handle] "\n"] {
  if {![regexp {^set_(input|output)_delay .*\[get_ports \{?([^{}]*?)\}?\]$} $line -> direction port]} {
    continue
  }
  set edges [expr {[string match "* -rise *" $line] ? "rise" : [string match "* -fall *" $line] ? "fall" : "rise fall"}]
  set limits [expr {[string match "* -min *" $line] ? "min" : [string match "* -max *" $line] ? "max" : "min max"}]
  foreach edge $edges {
    foreach limit $limits {
      dict set delays "$direction $port" $edge.$limit 1
    }
  }
}
close $handle
file delete $sdc_copy
set undelayed 0
foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port $ports {
    set key "$direction [get_full_name $port]"
    if {![dict exists $delays $key] || [dict size [dict get $delays $key]] != 4} {
      puts "port without a minimum and a maximum delay: $key"
      incr undelayed
    }
  }
}
puts "check undelayed_ports $undelayed"

# unclocked registers, unconstrained endpoints and combinational loops
sta::with_output_to_variable setup_text {
  check_setup
}
set warnings [regexp -all -line {^Warning} $setup_text]
puts -nonewline $setup_text
puts "check setup_warnings $warnings"

puts "check setup_wns [sta::format_time [sta::worst_slack_cmd max] 2]"
puts "check setup_tns [sta::format_time [sta::total_negative_slack_cmd max] 2]"
puts "check hold_wns [sta::format_time [sta::worst_slack_cmd min] 2]"
