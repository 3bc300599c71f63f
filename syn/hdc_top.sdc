# CLOCK
set clock_period 1876
create_clock -name clk -period $clock_period [get_ports clk_i]

# Layout runs set LAYOUT_TIMING=1. Before layout, setup keeps 10% of the
# period in reserve on top of skew and jitter, because placement, the clock
# tree and routing use about that much on paths of this length.
set layout_timing [expr {[info exists ::env(LAYOUT_TIMING)] && $::env(LAYOUT_TIMING)}]
set setup_margin [expr {$layout_timing ? 0.05 : 0.15}]
set_clock_uncertainty -setup [expr {$setup_margin * $clock_period}] [get_clocks clk]
set_clock_uncertainty -hold [expr {0.02 * $clock_period}] [get_clocks clk]

# PORT BUDGETS
# Every port faces a registered neighbour, which spends up to 30% of the
# period in its own logic and the wire. The minimum delays are a neighbour's
# clock-to-output on the input side and its hold time on the output side.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -clock clk -max [expr {0.30 * $clock_period}] $data_inputs
set_input_delay -clock clk -min [expr {0.05 * $clock_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.30 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min [expr {-0.02 * $clock_period}] [all_outputs]

# The reset is synchronized inside the block, so its input only has to
# reach the synchronizer within the period.
set_input_delay -clock clk -max [expr {0.50 * $clock_period}] [get_ports rst_ni]
set_input_delay -clock clk -min 0 [get_ports rst_ni]

# Ports are driven and loaded like the platform's small buffer
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

# RESETS
# Before placement the synchronized reset is one unbuffered net, so only
# data pins are timed. Recovery is timed once the reset tree is built.
if {!$layout_timing} {
  set_false_path -to [all_registers -async_pins]
}
