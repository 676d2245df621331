# clocks
set clk_period 15.625
set tck_period 125.0

create_clock -name clk -period $clk_period [get_ports clk_i]
create_clock -name tck -period $tck_period [get_ports tck_i]
set_clock_groups -asynchronous -group {clk} -group {tck}

set_clock_uncertainty 0.25 [get_clocks clk]
set_clock_uncertainty 1.0 [get_clocks tck]

# ports of the system clock: 30% of the period at most, 5% at least
set clk_inputs [all_inputs -no_clocks]
set clk_outputs [all_outputs]
set_input_delay -clock clk -max [expr 0.30 * $clk_period] $clk_inputs
set_input_delay -clock clk -min [expr 0.05 * $clk_period] $clk_inputs
set_output_delay -clock clk -max [expr 0.30 * $clk_period] $clk_outputs
set_output_delay -clock clk -min [expr -0.05 * $clk_period] $clk_outputs

# ports of the test access port, timed against TCK instead
set tck_inputs [get_ports {tms_i tdi_i trst_ni}]
set tck_outputs [get_ports {tdo_o tdo_oe_o}]
set_input_delay -clock tck -max [expr 0.30 * $tck_period] $tck_inputs
set_input_delay -clock tck -min [expr 0.05 * $tck_period] $tck_inputs
set_output_delay -clock tck -max [expr 0.30 * $tck_period] $tck_outputs
set_output_delay -clock tck -min [expr -0.05 * $tck_period] $tck_outputs

# Both resets are asserted asynchronously and released through a two-flop
# synchronizer, so only the synchronizer outputs are timed.
set_false_path -from [get_ports {rst_ni trst_ni}]

set_load 0.01 [all_outputs]
