# Routed-design checks of one layout, run by syn/pnr.sh in openroad

set results $::env(SQ_RESULTS)
set out [open $::env(SQ_SIGNOFF) w]

read_db $results/6_final.odb
define_corners slow fast
foreach corner {slow fast} {
  set key [string toupper $corner]_LIB_FILES
  foreach lib $::env($key) {
    read_liberty -corner $corner $lib
  }
}
read_sdc $::env(SQ_SDC)
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# clocks
foreach clock [all_clocks] {
  puts $out [format "clock %s %.3f" [get_name $clock] [get_property $clock period]]
}

# Signal nets with more than one pin must carry wires.
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "nets $signal_nets"
puts $out "unrouted $unrouted"

# worst slack per corner, left out when no path is found
proc worst_slack {corner delay} {
  set worst ""
  foreach path_end [find_timing_paths -scenes $corner -path_delay $delay -group_path_count 1] {
    set slack [$path_end slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

foreach corner {slow fast} {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack $corner $delay]
    if {$slack ne ""} {
      puts $out [format "%s %s %.3f" $check $corner [expr {$slack * 1e9}]]
    }
  }
}
close $out

foreach corner {slow fast} {
  report_checks -scenes $corner -path_delay max -group_path_count 5 \
    -fields {cap slew} -digits 3 > $::env(SQ_SIGNOFF_DIR)/setup_$corner.txt
  report_checks -scenes $corner -path_delay min -group_path_count 5 \
    -fields {cap slew} -digits 3 > $::env(SQ_SIGNOFF_DIR)/hold_$corner.txt
}
