# CLOCKS (picoseconds)
set clock_period 3000
create_clock -name clk -period $clock_period [get_ports clk]
# Hold uncertainty keeps only the skew margin, since hold is checked on a single edge.
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# The CUT runs on clk through the integrated clock gate. Its ports are timed against the
# clock that leaves the gate, so the gate's delay counts once layout propagates the clocks.
create_generated_clock -name cut_clk -source [get_ports clk] -divide_by 1 [get_ports cut_clk]
set_clock_uncertainty -setup 60 [get_clocks cut_clk]
set_clock_uncertainty -hold 20 [get_clocks cut_clk]

# PORT BUDGETS
# The APB bridge, the safety manager, the test pads and the CUT's scan flops each take 30
# percent of the period on their side and leave the rest to logic inside the block.
set input_max  [expr {0.30 * $clock_period}]
set input_min  50
set output_max [expr {0.30 * $clock_period}]
set output_min 50

set cut_inputs  [get_ports {cut_so[*]}]
set cut_outputs [get_ports {cut_se cut_test_mode cut_rst_n cut_si[*]}]
set block_inputs {}
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if {$name ne "rst_n" && ![string match "cut_so*" $name]} {
    lappend block_inputs $port
  }
}
set block_outputs {}
foreach port [all_outputs] {
  set name [get_full_name $port]
  if {![string match "cut_*" $name]} {
    lappend block_outputs $port
  }
}

set_input_delay  -max $input_max  -clock clk $block_inputs
set_input_delay  -min $input_min  -clock clk $block_inputs
set_output_delay -max $output_max -clock clk $block_outputs
set_output_delay -min $output_min -clock clk $block_outputs

set_input_delay  -max $input_max  -clock cut_clk $cut_inputs
set_input_delay  -min $input_min  -clock cut_clk $cut_inputs
set_output_delay -max $output_max -clock cut_clk $cut_outputs
set_output_delay -min $output_min -clock cut_clk $cut_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs] ;# femtofarads

# RESET
# rst_n fans out to every register and gets buffers only from the resizer after placement.
# Until then only data pins are timed. Layout sets reset_buffered and reads this file again
# before it builds the clock tree.
if {[info exists ::reset_buffered] && $::reset_buffered} {
  set_input_delay -max $input_max -clock clk [get_ports rst_n]
  set_input_delay -min $input_min -clock clk [get_ports rst_n]
}
