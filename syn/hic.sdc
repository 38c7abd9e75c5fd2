# ============================================================================
# hic.sdc : clock and port constraints at 333 MHz
# ============================================================================

# Times are in picoseconds, the unit of the ASAP7 standard cell libraries.
set clk_period        3000
set input_delay_max    900
set input_delay_min     50
set output_delay_max   900
set output_delay_min     50

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay  -clock clk -max $input_delay_max  $data_inputs
set_input_delay  -clock clk -min $input_delay_min  $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]
