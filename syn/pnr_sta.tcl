# worst setup and hold slack, clock skew and clock latency of the routed design at each corner, from its
# netlist and parasitics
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

# A skew report for the same scenes as the last one reuses its paths, and it crashed when timing had
# changed in between, so no command that changes timing goes among or after these reports.
foreach corner {WC BC} {
  foreach check {setup hold} {
    puts "skew $corner $check"
    report_clock_skew -scenes $corner -$check -digits 2
  }
  puts "latency $corner"
  report_clock_latency -scenes $corner -digits 2
}

source [file join [file dirname [info script]] gate_enables.tcl]
report_gate_enables
