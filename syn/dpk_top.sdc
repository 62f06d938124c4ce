# asap7 times in picoseconds
set clock_period 2604
set clock_port [get_ports clk_i]
create_clock -name clk -period $clock_period $clock_port

# system bus ports take 30 percent of the period outside the block, and need a hold margin
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_port]
set_input_delay -max [expr {0.3 * $clock_period}] -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max [expr {0.3 * $clock_period}] -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]

# rst_ni enters through the reset synchronizer inside the host
set_false_path -from [get_ports rst_ni]

# alarm_i reaches only the asynchronous set of the alarm catcher, which the synchronizer behind it
# samples, so neither the set nor its release (recovery and removal) is timed. The catcher's reset
# comes from rst_ni and is released while the flop's data input equals its reset value.
set_false_path -from [get_ports alarm_i]

# The synchronized reset reaches every register unbuffered until placement builds its tree, so
# recovery and removal are timed only when TIME_RESET_PINS is set in the environment.
if {![info exists ::env(TIME_RESET_PINS)] || !$::env(TIME_RESET_PINS)} {
  set_false_path -to [all_registers -async_pins]
}

# Clock gates. Every gate cell's enable comes from one flop and is checked against the cell's clock
# pin with these margins, on top of the cell's own setup and hold.
set gate_cells [get_cells -hierarchical -filter "ref_name =~ ICG*"]
if {[llength $gate_cells] == 0} {
  error "no clock gate cells found"
}
set_clock_gating_check -setup 50 -hold 10 $gate_cells
