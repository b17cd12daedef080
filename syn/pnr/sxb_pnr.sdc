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

# Split points between units
#
# A signal between two units is named after the unit that drives it, so one
# arrival time per signal serves both sides: the receiver sees it as its
# input delay and the driver gets the rest of the period as output delay.
# The synthesis document (Place and route, Port budgets) gives the reason
# for each figure. The first pattern that a port matches sets its arrival.
set registered_arrival 400
set selected_arrival 600
set internal_arrivals {
  voq_adm_group*    1150
  voq_adm_len*      1150
  voq_adm_req*      900
  xpt_row_adm_free* 900
  xpt_row_flush_adj* 1450
  csr_grp_members*  1200
  seq_row_en*       600
  seq_reinit*       600
  seq_flush_valid*  600
  seq_purge_valid*  600
  seq_walk_valid*   600
  seq_cfg_apply*    600
  xpt_col_*         600
  xpt_row_acc_*     600
  ing_*             400
  voq_*             400
  seq_*             400
  xpt_*             400
  egr_*             400
  csr_*             400
  xb_*              400
}

# Earliest change of a signal between units, from a register at BC
set internal_min_arrival 20

# Ports of the block itself keep a third of the period outside
set external_share 0.33
set external_min_share 0.02

proc port_arrival {name} {
  foreach {pattern arrival} $::internal_arrivals {
    if {[string match $pattern $name]} {
      return $arrival
    }
  }
  return {}
}

set external_max [expr {$external_share * $clk_period}]
set external_min [expr {$external_min_share * $clk_period}]
set inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]

foreach port $inputs {
  set arrival [port_arrival [get_name $port]]
  if {$arrival eq {}} {
    set_input_delay -clock vclk -max $external_max $port
    set_input_delay -clock vclk -min $external_min $port
  } else {
    set_input_delay -clock vclk -max $arrival $port
    set_input_delay -clock vclk -min $internal_min_arrival $port
  }
}

foreach port [all_outputs] {
  set arrival [port_arrival [get_name $port]]
  if {$arrival eq {}} {
    set_output_delay -clock vclk -max $external_max $port
    set_output_delay -clock vclk -min $external_min $port
  } else {
    set_output_delay -clock vclk -max [expr {$clk_period - $arrival}] $port
    set_output_delay -clock vclk -min [expr {-$internal_min_arrival}] $port
  }
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]
