# times in ns and loads in pF, the units of the standard-cell library
# A unit alone gets the clock and port budgets of pcp_top. Most unit ports face
# a register of the neighbouring unit, so these budgets are pessimistic for them.

set period 15.625
create_clock -name clk -period $period [get_ports i_clk]

set_clock_uncertainty -setup 0.30 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]

set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set outputs [all_outputs]

set_input_delay -clock clk -max [expr {0.30 * $period}] $inputs
set_input_delay -clock clk -min 0.40 $inputs
set_output_delay -clock clk -max [expr {0.30 * $period}] $outputs
set_output_delay -clock clk -min -0.10 $outputs

set_driving_cell -lib_cell sg13g2_buf_2 -pin X $inputs
set_load 0.010 $outputs

# asynchronous inputs, as in pcp_top.sdc, where the unit has them (the ECG
# front end calls its data-ready input i_drdy_n)
set asynchronous [get_ports -quiet {i_rtrig i_ecg_drdy_n i_drdy_n}]
if {[llength $asynchronous] > 0} {
  set_false_path -from $asynchronous
}
