# times in ns and loads in pF, the units of the standard-cell library

set period 15.625
create_clock -name clk -period $period [get_ports i_clk]

# margin for jitter and the clock tree, which is still ideal in synthesis
set_clock_uncertainty -setup 0.30 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]

set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set outputs [all_outputs]

# port budgets
# The neighbouring blocks launch and capture from registers on the same clock.
# Each side of a port takes 30 % of the period at most, and the least delay is
# a fast clock-to-output (inputs) or the hold time of the receiving register
# (outputs, hence negative).
set_input_delay -clock clk -max [expr {0.30 * $period}] $inputs
set_input_delay -clock clk -min 0.40 $inputs
set_output_delay -clock clk -max [expr {0.30 * $period}] $outputs
set_output_delay -clock clk -min -0.10 $outputs

# port environment
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $inputs
set_load 0.010 $outputs

# asynchronous inputs
# The R-trigger and the ECG data-ready line have no timing relation to i_clk
# and are read only through a two-register synchronizer, whose first stage may
# go metastable by design, so no path from these ports is timed.
set_false_path -from [get_ports {i_rtrig i_ecg_drdy_n}]
