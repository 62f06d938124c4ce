# worst hold slack of the routed design with the fast corner's library files alone, so that every
# arc of the fast cells is timed, including those the slow files lack
# environment: PNR_RESULTS, PNR_TOP, PNR_BC_LIBS

foreach lib $::env(PNR_BC_LIBS) {
  read_liberty $lib
}

read_verilog $::env(PNR_RESULTS)/6_final.v
link_design $::env(PNR_TOP)
read_sdc $::env(PNR_RESULTS)/6_final.sdc
read_spef $::env(PNR_RESULTS)/6_final.spef
set_propagated_clock [all_clocks]

puts "corner BC alone min"
report_checks -path_delay min -format slack_only
report_checks -path_delay min -group_path_count 5 -digits 1
