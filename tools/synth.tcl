# full design at the asap7 slow corner, sram macros as black boxes with their own timing
# arguments: top, file list, constraints, report folder, threads

lassign $argv top file_list sdc_file out_dir threads

set cell_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# the first library sets picoseconds
set cell_libs [list \
    $cell_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    $cell_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $cell_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
    $cell_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $cell_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz]
set macro_libs [list \
    $cell_dir/fakeram_256x64.lib \
    $cell_dir/fakeram_512x8.lib \
    $cell_dir/fakeregfile_64x64.lib]

# the platform's dont-use list, without its ICG* entry: the clock gate wrapper instantiates an ICG
# cell, and sizing may pick another drive strength of it
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*} [concat $cell_libs $macro_libs]

# Equal registers stay apart, because the masked gadgets and the two share pipelines rely on their
# registers as written and a joined register would feed both cones.
set_keep_registers

# units stay apart for their own figures
set_keep_hierarchy {dpk_host dpk_seq dpk_route dpk_dma dpk_prng dpk_keccak dpk_mul dpk_conv dpk_samp dpk_rm dpk_rs dpk_cmp}

# file lists name their files from the repository root
proc list_files {path} {
  set files {}
  set handle [open $path]
  foreach line [split [read $handle] \n] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} continue
    if {[lindex $line 0] eq "-f"} {
      set files [concat $files [list_files [lindex $line 1]]]
    } else {
      lappend files $line
    }
  }
  close $handle
  return $files
}

read_rtl -top $top [list_files $file_list]

# registers keep their polarity for equivalence checking
set_design_rules -same_polarity
read_sdc $sdc_file

set_thread_count $threads

# the inner stages guide the equivalence checker and leave the netlist as it is
synthesize -stages $out_dir/stages

write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_checks -path_count 20 -format end > $out_dir/paths_end.rpt
report_checks -path_count 10 > $out_dir/paths.rpt
report_checks -path_count 2000 -slack_max 0 -format end > $out_dir/failing_end.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
