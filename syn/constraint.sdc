# =============================================================================
# constraint.sdc : Clock, port delays and exceptions for every unit
# =============================================================================

# Times in ps and loads in fF, as in the ASAP7 libraries.

# =============================================================================
# Clock
# =============================================================================

# The flow reads the period from the first create_clock line, so it stays a literal
create_clock -name core_clock -period 1876 [get_ports clk_i]
set clock_period [get_property [get_clocks core_clock] period]

set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold  10 [get_clocks core_clock]

# =============================================================================
# Port delays
# =============================================================================

# A path between two units is split at the port. The sender's output delay and
# the receiver's input delay add up to the cycle, so the two halves together
# fit in one cycle whatever logic sits on either side. For hold, the sender
# keeps its outputs stable for as long as the receiver assumes.
set input_delay_max   [expr {0.50 * $clock_period}]
set input_delay_min   40
set output_delay_max  [expr {$clock_period - $input_delay_max}]
set output_delay_min  [expr {-$input_delay_min}]

set data_inputs  [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Port delays are taken from the clock pin of one flop, so that after clock tree
# synthesis they include the tree delay that a flop of the neighbouring unit
# sees. Taken from the clock port, every input into a flop or macro fails hold
# by the whole tree delay.
# A unit without flops (a feed-through demultiplexer) has only port-to-port
# paths, so its delays are taken from the clock itself.
set reference_flop [lindex [get_cells -hierarchical -filter "ref_name =~ DFF*"] 0]
set reference       {}
if {$reference_flop ne ""} {
  set reference [list -reference_pin [get_pins [get_full_name $reference_flop]/CLK]]
}

set_input_delay  -max $input_delay_max  -clock core_clock {*}$reference $data_inputs
set_input_delay  -min $input_delay_min  -clock core_clock {*}$reference $data_inputs
set_output_delay -max $output_delay_max -clock core_clock {*}$reference $data_outputs
set_output_delay -min $output_delay_min -clock core_clock {*}$reference $data_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs

# =============================================================================
# Exceptions
# =============================================================================

# At opw_top the reset port only reaches the two flops of opw_rst_sync, whose
# second stage absorbs a release that misses recovery. Inside a unit rst_ni
# comes from that synchronizer and is timed like any other input.
if {[current_design] eq "opw_top"} {
  set_false_path -from [get_ports rst_ni]
}

# The reset tree is not buffered until placement, so before then recovery and
# removal are left out and the reset is timed on data pins only. The clock tree
# step removes this exception again (reset_timing.tcl).
set_false_path -to [all_registers -async_pins]
