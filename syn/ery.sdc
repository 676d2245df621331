set clk_period 15.625
set tck_period 125.0
set has_tck [llength [get_ports -quiet tck_i]]

# clocks
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 0.25 [get_clocks clk]
if {$has_tck} {
  create_clock -name tck -period $tck_period [get_ports tck_i]
  set_clock_uncertainty 1.0 [get_clocks tck]
}

# test access port, timed against TCK
set tck_port_names {tms_i tdi_i trst_ni tdo_o tdo_oe_o}
set tck_inputs [get_ports -quiet {tms_i tdi_i trst_ni}]
set tck_outputs [get_ports -quiet {tdo_o tdo_oe_o}]

# every other port: 30% of the period at most, 5% at least
set clk_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[lsearch -exact $tck_port_names [get_name $port]] < 0} { lappend clk_inputs $port }
}
set clk_outputs {}
foreach port [all_outputs] {
  if {[lsearch -exact $tck_port_names [get_name $port]] < 0} { lappend clk_outputs $port }
}
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $clk_inputs
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $clk_inputs
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] $clk_outputs
# the unit that reads an output credits 5% of the period of hold from its driver
set_output_delay -clock clk -min [expr {-0.05 * $clk_period}] $clk_outputs

if {$has_tck} {
  set_input_delay -clock tck -max [expr {0.30 * $tck_period}] $tck_inputs
  set_input_delay -clock tck -min [expr {0.05 * $tck_period}] $tck_inputs
  set_output_delay -clock tck -max [expr {0.30 * $tck_period}] $tck_outputs
  set_output_delay -clock tck -min [expr {-0.05 * $tck_period}] $tck_outputs
}

set_load 0.01 [all_outputs]

# clock crossings
if {$has_tck} {
  # The first stage of every single-bit synchronizer samples the other clock by design,
  # and each reset synchronizer takes the other domain's reset on its clear pins. The
  # FIFO pointer synchronizers are bounded below instead.
  set sync_first {}
  foreach cell [get_cells -quiet {*_sync.stage_q?0?*}] {
    if {![string match {*.g_ptr_sync*} [get_name $cell]]} { lappend sync_first $cell }
  }
  set sync_clears [get_pins -quiet {*_rst_sync.stage_q*/RESET_B}]
  foreach launch {clk tck} {
    set_false_path -from [get_clocks $launch] -to $sync_first
    set_false_path -from [get_clocks $launch] -to $sync_clears
  }

  # TRST reaches every flop through a reset synchronizer, and the system reset reaches the
  # TCK side the same way. Their assertion is asynchronous, and their release leaves from
  # the synchronizer's last stage, where it is timed.
  set_false_path -from [get_ports -quiet trst_ni]
  set_false_path -from [get_ports -quiet rst_ni] -to [get_clocks tck]

  # FIFO crossings
  # A gray pointer keeps its one-bit steps on the other side only while its bits reach
  # the first synchronizer stage within one clk period, and a storage word read on TCK
  # must arrive before the write pointer has passed the synchronizer.
  set fifo_gray [get_cells -quiet {*_fifo.?gray_q*}]
  set fifo_gray_first [get_cells -quiet {*_fifo.g_ptr_sync*.stage_q?0?*}]
  set fifo_storage [get_cells -quiet {*_fifo.storage_q*}]
  # the timer takes no -datapath_only, so the bound leaves out clock latency and hold instead
  set_max_delay -ignore_clock_latency $clk_period -from $fifo_gray -to $fifo_gray_first
  set_false_path -hold -from $fifo_gray -to $fifo_gray_first
  set_max_delay -ignore_clock_latency $clk_period -from $fifo_storage -to [get_clocks tck]
  set_false_path -hold -from $fifo_storage -to [get_clocks tck]
}
