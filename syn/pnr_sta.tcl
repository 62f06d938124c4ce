# worst setup and hold slack of the routed design at each corner, from its netlist and parasitics
# environment: PNR_RESULTS (the flow's results folder), PNR_WC_LIBS and PNR_BC_LIBS

define_corners WC BC
foreach lib $::env(PNR_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(PNR_BC_LIBS) {
  read_liberty -corner BC $lib
}

read_verilog $::env(PNR_RESULTS)/6_final.v
link_design $::env(PNR_TOP)
read_sdc $::env(PNR_RESULTS)/6_final.sdc
read_spef $::env(PNR_RESULTS)/6_final.spef
set_propagated_clock [all_clocks]

foreach corner {WC BC} {
  foreach delay {max min} {
    puts "corner $corner $delay"
    report_checks -scenes $corner -path_delay $delay -format slack_only
  }
}

source [file join [file dirname [info script]] gate_enables.tcl]
report_gate_enables
