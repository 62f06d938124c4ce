# one line per clock gate cell: where its enable starts, the cells on the way, and the worst setup
# and hold slack at the enable over every corner read; the report readers fail a gate whose enable
# does not come from exactly one register through buffers alone

proc report_gate_enables {} {
  set count 0
  foreach cell [get_cells -hierarchical -filter "ref_name =~ ICG*"] {
    set pin [get_pins [get_full_name $cell]/ENA]
    set starts {}
    foreach start [get_fanin -to $pin -startpoints_only -flat] {
      lappend starts [get_full_name $start]
    }
    set refs {}
    foreach path_cell [get_fanin -to $pin -flat -only_cells] {
      lappend refs [get_property $path_cell ref_name]
    }
    puts [format "gate %s starts %s cells %s setup %.2f hold %.2f" [get_full_name $cell] \
      [join $starts ","] [join [lsort -unique $refs] ","] \
      [get_property $pin slack_max] [get_property $pin slack_min]]
    incr count
  }
  puts "gates $count"
}
