# Layout constraints of every block that make pnr builds
set clk_period 1739
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold compares launch and capture on the same edge, so jitter drops out and
# the propagated tree already carries the skew. The 10 ps left is margin.
set_clock_uncertainty -hold 10 [get_clocks clk]

# Port budgets, on a virtual clock of the same period. Every neighbour of a
# unit hangs on the same clock tree, so the router gives the virtual clock
# the arrival of the clock at the unit's registers as source latency. Timed
# against the ideal clock instead, every input path failed hold by the
# insertion delay (120 ps in the crossbar) and every output path lost it
# from setup.
create_clock -name vclk -period $clk_period
set_clock_uncertainty -setup 50 [get_clocks vclk]
set_clock_uncertainty -hold 10 [get_clocks vclk]

set io_max_share 0.33
set io_min_share 0.02
set inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set_input_delay -clock vclk -max [expr {$io_max_share * $clk_period}] $inputs
set_input_delay -clock vclk -min [expr {$io_min_share * $clk_period}] $inputs
set_output_delay -clock vclk -max [expr {$io_max_share * $clk_period}] [all_outputs]
set_output_delay -clock vclk -min [expr {$io_min_share * $clk_period}] [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]
