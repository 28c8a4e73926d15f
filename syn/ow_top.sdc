# =============================================================================
# ow_top.sdc  Clock and port constraints for ow_top
# =============================================================================

# ASAP7 time unit is the picosecond
set clock_period 3125.0

# Clock
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays
# Logic outside the block takes up to 30% of the cycle at the slow corner and
# at least 5% at the fast corner, on inputs and outputs alike.
set data_inputs  [delete_from_list [all_inputs] [get_ports clk]]
set data_outputs [all_outputs]

set_input_delay  -max [expr {0.30 * $clock_period}] -clock clk $data_inputs
set_input_delay  -min [expr {0.05 * $clock_period}] -clock clk $data_inputs
set_output_delay -max [expr {0.30 * $clock_period}] -clock clk $data_outputs
set_output_delay -min [expr {0.05 * $clock_period}] -clock clk $data_outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs
