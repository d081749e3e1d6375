# one unit of pfd_top at 3.0 ns; ASAP7 times are in picoseconds
set clock_period 3000
set clock_insertion 500
set wire_budget 100
set setup_uncertainty 100
set hold_uncertainty 20

# ports of pfd_top keep the budgets of pfd_top.sdc against the clock port
set block_delay_max 600
set block_delay_min 50
set block_ports {s_axi_* s_axis_* m_axis_* irq}

# a boundary signal leaves its unit by its launch time and must be captured by the next unit
# within the rest of the cycle; times are from the clock edge at the flops
set launch_default 1400

# signals that pass through a second unit within the cycle launch early, so that each chain fits:
#   ctl_job_valid/ctl_job_desc -> pfd_sch -> sch_job_take -> pfd_ctl
#   ilv_perm_valid -> pfd_ctl -> ctl_job_desc
#   sch_assign_lane -> pfd_ilv -> ilv_assign_ready -> pfd_sch -> sch_assign_valid -> pfd_ilv
#   ilv_gather_valid -> pfd_fft -> fft_fwd_idle -> pfd_sch -> sch_fwd_start/src/shift -> pfd_fft
# and the trellis read address launches early for the 128-entry read multiplexers of pfd_dec
set launch_budgets {
  sch_job_take        1800
  ilv_perm_valid*     400
  sch_assign_lane*    400
  ilv_assign_ready    900
  ilv_gather_valid    500
  fft_fwd_idle        1000
  ctl_trellis_state*  400
  ctl_trellis_branch* 400
}

# boundary delays are referenced to the clock at the flops: before the clock tree is built the
# unit's clock carries the expected insertion delay as an ideal latency, and once the netlist has
# the local reset flop, the clock as it reaches that flop's pin is the reference at every corner
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_latency $clock_insertion [get_clocks clk]
create_clock -name clk_port -period $clock_period
set_clock_uncertainty -setup $setup_uncertainty [get_clocks {clk clk_port}]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks {clk clk_port}]
set reference_pin [get_pins -quiet {u_rst_local.stage1_q*/CLK}]
if {[llength $reference_pin] == 1} {
  set boundary_clock [list -clock clk -reference_pin $reference_pin]
} else {
  create_clock -name clk_boundary -period $clock_period
  set_clock_latency -source $clock_insertion [get_clocks clk_boundary]
  set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk_boundary]
  set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk_boundary]
  set boundary_clock [list -clock clk_boundary]
}

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set outputs [all_outputs]
set block_inputs {}
set block_outputs {}
foreach pattern $block_ports {
  set block_inputs [concat $block_inputs [get_ports -quiet $pattern -filter "direction == input"]]
  set block_outputs [concat $block_outputs [get_ports -quiet $pattern -filter "direction == output"]]
}
set_input_delay -clock clk_port -max $block_delay_max $block_inputs
set_input_delay -clock clk_port -min $block_delay_min $block_inputs
set_output_delay -clock clk_port -max $block_delay_max $block_outputs
set_output_delay -clock clk_port -min $block_delay_min $block_outputs

# unit boundaries: an input arrives at the driver's launch time plus the wire budget, and an
# output must leave by its own launch time; neither changes before the clock reaches the flops
set boundary_inputs [delete_from_list $inputs $block_inputs]
set boundary_outputs [delete_from_list $outputs $block_outputs]
set required_default [expr {$clock_period - $setup_uncertainty - $launch_default}]
set_input_delay {*}$boundary_clock -max [expr {$launch_default + $wire_budget}] $boundary_inputs
set_input_delay {*}$boundary_clock -min 0 $boundary_inputs
set_output_delay {*}$boundary_clock -max $required_default $boundary_outputs
set_output_delay {*}$boundary_clock -min 0 $boundary_outputs
foreach {pattern launch} $launch_budgets {
  set in_ports [get_ports -quiet $pattern -filter "direction == input"]
  set out_ports [get_ports -quiet $pattern -filter "direction == output"]
  if {[llength $in_ports] > 0} {
    set_input_delay {*}$boundary_clock -max [expr {$launch + $wire_budget}] $in_ports
  }
  if {[llength $out_ports] > 0} {
    set_output_delay {*}$boundary_clock -max [expr {$clock_period - $setup_uncertainty - $launch}] \
      $out_ports
  }
}
