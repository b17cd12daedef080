# Core clock at 575 MHz, times in ps as the ASAP7 cell libraries give them
set clk_period 1739
set clk_port [get_ports clk]
set rst_port [get_ports rst_n]
create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty 50 [get_clocks clk]

# Only data pins are timed before placement. The reset reaches every register
# of the block and gets its buffer tree in layout, so its recovery paths are
# cut here and timed after the tree is built.
set_false_path -from $rst_port

# Port timing as a share of the cycle spent outside the block
set io_max_share 0.33
set io_min_share 0.02
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set data_inputs [lsearch -inline -all -not -exact $data_inputs $rst_port]
set_input_delay -clock clk -max [expr {$io_max_share * $clk_period}] $data_inputs
set_input_delay -clock clk -min [expr {$io_min_share * $clk_period}] $data_inputs
set_output_delay -clock clk -max [expr {$io_max_share * $clk_period}] [all_outputs]
set_output_delay -clock clk -min [expr {$io_min_share * $clk_period}] [all_outputs]

# Synthesis leaves wide nets unbuffered without a fan-out limit, and its path
# reports then show the row and column broadcasts far slower than layout
# will build them.
set_max_fanout 16 [current_design]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
