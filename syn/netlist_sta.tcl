# independent timing of the synthesized netlist, setup and hold, without wire loads
# environment: STA_TOP, STA_NETLIST, STA_SDC

set top $::env(STA_TOP)
set netlist $::env(STA_NETLIST)
set sdc_file $::env(STA_SDC)

set cell_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib {
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  fakeram_256x64.lib
  fakeram_512x8.lib
  fakeregfile_64x64.lib
} {
  read_liberty $cell_dir/$lib
}

read_verilog $netlist
link_design $top
read_sdc $sdc_file

check_setup -verbose
report_checks -path_delay max -group_path_count 10 -format end
report_checks -path_delay min -group_path_count 10 -format end
report_worst_slack -max
report_worst_slack -min
report_tns

source [file join [file dirname [info script]] gate_enables.tcl]
report_gate_enables
