# lc_bridge timing constraints (ASAP7 libraries, times in ps)

set clk_period 1876
set clk_port [get_ports clk_i]
create_clock -name clk_i -period $clk_period $clk_port

# Port budgets
# The neighbouring blocks are assumed to launch from and capture into flops,
# leaving 30% of the cycle to their logic and the wires to us. The minimum
# input delay sits just below the fastest clock-to-output of any flop in the
# fast-corner library (32.2 ps, DFFHQNx1), so a driving flop always gives at
# least the hold credit we take. The minimum output delay of zero leaves the
# receiver's hold check to the receiver, which takes the same 30 ps.
set input_max [expr {0.30 * $clk_period}]
set input_min 30
set output_max [expr {0.30 * $clk_period}]
set output_min 0

# In a layout the budgets start from the clock as it arrives at one of the
# unit's own flops, because the neighbours hang on the same balanced clock
# tree and launch and capture late by its latency as well. Taken from the
# clock port, every input of lc_sched reached its flops 200 to 300 ps early
# for hold after CTS, and the hold repair ran out of buffers.
set reference {}
if { [info exists ::env(LAYOUT_TIMING)] && $::env(LAYOUT_TIMING) } {
  set flop_clocks {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set name [get_full_name $pin]
    if { [string match */CLK $name] } {
      lappend flop_clocks $name
    }
  }
  if { [llength $flop_clocks] } {
    set reference [list -reference_pin [get_pins [lindex [lsort $flop_clocks] 0]]]
  }
}

set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set_input_delay -clock clk_i -max $input_max {*}$reference $data_inputs
set_input_delay -clock clk_i -min $input_min {*}$reference $data_inputs
set_output_delay -clock clk_i -max $output_max {*}$reference [all_outputs]
set_output_delay -clock clk_i -min $output_min {*}$reference [all_outputs]

# Exceptions
# Until CTS builds the reset tree, rst_ni drives every flop through one
# unbuffered net, so its recovery and removal checks mean nothing yet. We
# exclude it from the synthesis timing only. The layout runs (LAYOUT_TIMING
# set by syn/config.mk) time the buffered reset tree like any other input.
if { ![info exists ::env(LAYOUT_TIMING)] || !$::env(LAYOUT_TIMING) } {
  set_false_path -from [get_ports rst_ni]
}

# die_id_i is a strap that must stay stable while the die is out of reset.
set_false_path -from [get_ports die_id_i]
