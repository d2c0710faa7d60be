# times in ns and loads in pF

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

# i_rtrig and the ECG data-ready line (i_ecg_drdy_n, i_drdy_n in the ECG
# front end) are asynchronous and read only through a two-register synchronizer
set asynchronous [get_ports -quiet {i_rtrig i_ecg_drdy_n i_drdy_n}]
if {[llength $asynchronous] > 0} {
  set_false_path -from $asynchronous
}

# i_rst_n reaches every register but gets its buffer tree only at placement,
# so it is left out of timing until then and floorplan_post.tcl takes this
# exception back
set_false_path -from [get_ports i_rst_n]
