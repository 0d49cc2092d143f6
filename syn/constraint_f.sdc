set clk_period 2083
set clk_io_max_pct 0.3
set clk_io_flop_pct 0.2
set clk_io_logic_pct 0.6
set port_load_ff 2.0

create_clock -name clk -period $clk_period [get_ports clk]
set data_inputs [all_inputs -no_clocks]

if {[current_design] ne "hrl_loop"} {
  # The parent balances its clock tree against the insertion delay of this block, so port delays
  # are taken from the clock at the reset synchronizer, a register of the tree like any other.
  set io_reference [lindex [get_pins u_reset_sync.*/CLK] 0]
  if {$io_reference eq ""} {
    error "no reset synchronizer clock pin to time the ports against"
  }

  # input and output budgets
  set_input_delay -max [expr {$clk_period * $clk_io_max_pct}] -clock clk \
    -reference_pin $io_reference $data_inputs
  set_input_delay -min 0 -clock clk -reference_pin $io_reference $data_inputs
  set_output_delay -max [expr {$clk_period * $clk_io_max_pct}] -clock clk \
    -reference_pin $io_reference [all_outputs]
  set_output_delay -min 0 -clock clk -reference_pin $io_reference [all_outputs]

  # rst_n is asserted asynchronously and released through hrl_reset_sync, so no port timing applies
  set_false_path -from [get_ports rst_n]
} else {
  # The loop partition has no reset synchronizer, so its ports are timed against the flop that
  # drives walk_ctl_active, which sits on the ungated clock at the partition edge.
  set io_reference [get_pins u_walk.walk_ctl_active*/CLK]
  if {[llength $io_reference] != 1} {
    error "no walk_ctl_active flop clock pin to time the ports against"
  }

  # a pattern that matches no port is an error, so no budget is lost to a renamed port
  proc loop_ports {patterns} {
    set ports {}
    foreach pattern $patterns {
      set matched [get_ports -quiet $pattern]
      if {[llength $matched] == 0} {
        error "no loop partition port matches $pattern"
      }
      lappend ports {*}$matched
    }
    return $ports
  }

  # A port leaves the neighbouring unit clk_io_flop_pct of the period where that unit launches or
  # captures at a flop or macro pin at most one gate or multiplexer away, and clk_io_logic_pct
  # where it has more logic. Inputs default to the first and outputs to the second.
  set_input_delay -max [expr {$clk_period * $clk_io_flop_pct}] -clock clk \
    -reference_pin $io_reference $data_inputs
  set_output_delay -max [expr {$clk_period * $clk_io_logic_pct}] -clock clk \
    -reference_pin $io_reference [all_outputs]

  # Inputs with the logic share are the two gate enables (decoded from ctl state, the store gate
  # also from the commit request in ingest), the pointer-table read data (macro and read
  # multiplexer in hitbuf) and the ports that close the commit's collision check. That check runs
  # from store_cell_rdata through the bank select in ingest and back in on the cell enables and
  # the collision bit of the hit-table row in one cycle. The logic share at both ends leaves 40%
  # of the period to each half inside and 20% to ingest. The whole row takes it, although only its
  # collision bit is late.
  set_input_delay -max [expr {$clk_period * $clk_io_logic_pct}] -clock clk \
    -reference_pin $io_reference [loop_ports {ingest_store_bank_gate* ctl_pend_gate_en*
    ingest_store_cell_en ingest_store_cell_we ingest_store_row_wdata* hitbuf_walk_ptr_rdata*}]

  # the pointer table in hitbuf decodes the walk's row request as the hit table does inside
  set_output_delay -max [expr {$clk_period * $clk_io_flop_pct}] -clock clk \
    -reference_pin $io_reference [loop_ports {walk_store_row_*}]

  # every port, registered or not, may change from the reference edge on
  set_input_delay -min 0 -clock clk -reference_pin $io_reference $data_inputs
  set_output_delay -min 0 -clock clk -reference_pin $io_reference [all_outputs]
}

# port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load $port_load_ff [all_outputs]
