current_design hrl_top

set clk_period 2083
set clk_io_max_pct 0.3

create_clock -name clk -period $clk_period [get_ports clk]

# input and output budgets
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * $clk_io_max_pct}] -clock clk $data_inputs
set_input_delay -min 0 -clock clk $data_inputs
set_output_delay -max [expr {$clk_period * $clk_io_max_pct}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# rst_n is asserted asynchronously and released through hrl_reset_sync, so no port timing applies
set_false_path -from [get_ports rst_n]
