# Core clock at 575 MHz, times in ps as the ASAP7 cell libraries give them
set clk_port [get_ports clk]
create_clock -name clk -period 1739 $clk_port
set_clock_uncertainty 50 [get_clocks clk]

# Port timing, a third of the cycle outside the block
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set_input_delay -clock clk -max 580 $data_inputs
set_input_delay -clock clk -min 40 $data_inputs
set_output_delay -clock clk -max 580 [all_outputs]
set_output_delay -clock clk -min 40 [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
