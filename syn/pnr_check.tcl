# timing of a routed unit at one corner, and its nets without wires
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

# signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "check unrouted $unrouted"
puts "check setup_wns [sta::format_time [sta::worst_slack_cmd max] 2]"
puts "check setup_tns [sta::format_time [sta::total_negative_slack_cmd max] 2]"
puts "check hold_wns [sta::format_time [sta::worst_slack_cmd min] 2]"
