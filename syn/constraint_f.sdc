current_design hrl_top

set clk_period 2083
set clk_io_max_pct 0.3
set port_load_ff 2.0

create_clock -name clk -period $clk_period [get_ports clk]

# The parent balances its clock tree against the insertion delay of this block, so port delays
# are taken from the clock at the reset synchronizer, a register of the tree like any other.
set io_reference [lindex [get_pins u_reset_sync.*/CLK] 0]
if {$io_reference eq ""} {
  error "no reset synchronizer clock pin to time the ports against"
}

# input and output budgets
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * $clk_io_max_pct}] -clock clk \
  -reference_pin $io_reference $data_inputs
set_input_delay -min 0 -clock clk -reference_pin $io_reference $data_inputs
set_output_delay -max [expr {$clk_period * $clk_io_max_pct}] -clock clk \
  -reference_pin $io_reference [all_outputs]
set_output_delay -min 0 -clock clk -reference_pin $io_reference [all_outputs]

# port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load $port_load_ff [all_outputs]

# rst_n is asserted asynchronously and released through hrl_reset_sync, so no port timing applies
set_false_path -from [get_ports rst_n]
