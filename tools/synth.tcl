# the macro libraries come last, because the first library sets the time unit

lassign $argv top filelist sdc out_dir threads dont_use tie_cells
set libs [lrange $argv 7 end]

# file list: sources, +incdir+ and nested -f
proc read_filelist {path sources_var includes_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  set handle [open $path r]
  set words {}
  foreach line [split [read $handle] "\n"] {
    regsub {(//|#).*$} $line {} line
    lappend words {*}$line
  }
  close $handle
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      read_filelist [lindex $words $index] sources includes
    } elseif {[string match "+incdir+*" $word]} {
      foreach dir [split [string range $word 8 end] "+"] {
        if {$dir ne ""} {
          lappend includes $dir
        }
      }
    } else {
      lappend sources $word
    }
  }
}

set sources {}
set includes {}
read_filelist $filelist sources includes

set_thread_count $threads
foreach lib $libs {
  read_liberty -dont_use $dont_use $lib
}
set_tie_cells -low [lrange $tie_cells 0 1] -high [lrange $tie_cells 2 3]
set_design_rules -same_polarity
set_reset_inputs rst_n

set include_options {}
foreach dir $includes {
  lappend include_options -include $dir
}
# modules left as instances, for the glue of the assembled block
set blackbox_options {}
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach module $::env(SYNTH_BLACKBOXES) {
    lappend blackbox_options -blackbox $module
  }
}
read_rtl -top $top {*}$include_options {*}$blackbox_options {*}$sources
read_sdc $sdc

# stages of the build for the equivalence check, when a folder is given
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

file mkdir $out_dir
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_results
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_checks -path_count 20 > $out_dir/timing_setup.txt
report_wns > $out_dir/wns.txt
report_tns > $out_dir/tns.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/drv.txt
