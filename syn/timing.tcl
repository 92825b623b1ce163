# Slow-corner setup timing of a synthesized netlist, run by syn/synth.sh in openroad

set top $::env(SQ_TOP)
set reports $::env(SQ_REPORTS)

foreach lef $::env(SQ_LEFS) {
  read_lef $lef
}
foreach lib $::env(SQ_SLOW_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SQ_NETLIST)
link_design $top
read_sdc $::env(SQ_SDC)

# The netlist is not placed, so wires come from the library's default wire
# load model. Its area-selected models are not used because from about
# 320,000 um2 up they give even a single-fanout net 44 fF, which no placed
# net comes near.
set_wire_load_mode top
set_wire_load_model -name 1k

# Yosys leaves register outputs unbuffered, whatever their fanout. The flow
# buffers them after placement, so we do the same here first, or a select
# register with 254 loads adds 11 ns to every path through it.
repair_design -pre_placement -match_cell_footprint

proc pin_cell {pin} {
  if {[catch {get_full_name [get_cells -of_objects $pin]} cell]} {
    return ""
  }
  return $cell
}

# pins of a path from its endpoint back to its startpoint, clock network left out
proc data_pins {path} {
  set start [get_full_name [[$path start_path] pin]]
  set pins {}
  foreach pin [$path pins] {
    lappend pins $pin
    if {[get_full_name $pin] eq $start} {
      break
    }
  }
  return $pins
}

# Pins come from the endpoint back to the startpoint. The launching and
# capturing cells are not counted as logic levels.
proc path_depth {pins} {
  set cells {}
  foreach pin $pins {
    set cell [pin_cell $pin]
    if {$cell ne "" && [lsearch -exact $cells $cell] < 0} {
      lappend cells $cell
    }
  }
  set registers [expr {([pin_cell [lindex $pins 0]] ne "") + ([pin_cell [lindex $pins end]] ne "")}]
  return [expr {max(0, [llength $cells] - $registers)}]
}

# worst setup path per clock, over all paths and between registers only
proc report_worst {file clock kind args} {
  set group [expr {$clock eq "crossing" ? "path delay" : $clock}]
  set ends [find_timing_paths {*}$args -path_delay max -group_path_count 1 -path_group [list $group]]
  if {[llength $ends] == 0} {
    puts $file [format "%-10s %-9s %9s  %s" $clock $kind - "no constrained path"]
    return ""
  }
  set path_end [lindex $ends 0]
  set pins [data_pins [$path_end path]]
  set slack [expr {[$path_end slack] * 1e9}]
  puts $file [format "%-10s %-9s %9.3f  %s -> %s (%d)" $clock $kind $slack \
    [get_full_name [lindex $pins end]] [get_full_name [lindex $pins 0]] \
    [path_depth $pins]]
  return $slack
}

set summary [open $reports/timing_summary.txt w]
puts $summary [format "%-10s %-9s %9s  %s" clock paths slack_ns "start -> end (logic depth)"]
set worst ""
foreach clock [all_clocks] {
  set name [get_name $clock]
  set slack [report_worst $summary $name all]
  if {$slack ne "" && ($worst eq "" || $slack < $worst)} {
    set worst $slack
  }
  if {[llength [all_registers -clock $clock]] > 0} {
    report_worst $summary $name internal -from [all_registers -clock $clock -clock_pins] \
      -to [all_registers -data_pins]
  }
}

# crossings between domains, under their max delay bound
if {[llength [all_clocks]] > 1} {
  set slack [report_worst $summary crossing all]
  if {$slack ne "" && ($worst eq "" || $slack < $worst)} {
    set worst $slack
  }
}
if {$worst ne ""} {
  puts $summary [format "worst %.3f" $worst]
}
close $summary

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 3 > $reports/timing_paths.txt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -format end > $reports/timing_ends.txt
check_setup -verbose > $reports/timing_check.txt
report_tns > $reports/timing_tns.txt

# Ports that also reach another domain, where the crossing bound of the SDC
# times them. A synchronizer input is expected here,
# anything else means the port is in the wrong domain in the SDC, whose
# port_clock is used here.
proc report_crossings {file from_clock to_clock args} {
  # A search frees the paths of the one before, so print them at once.
  foreach path_end [find_timing_paths {*}$args -path_delay max \
      -group_path_count 1000 -endpoint_path_count 1 -unique_paths_to_endpoint] {
    set pins [data_pins [$path_end path]]
    puts $file [format "%-10s %-10s %s -> %s" $from_clock $to_clock \
      [get_full_name [lindex $pins end]] [get_full_name [lindex $pins 0]]]
  }
}

set domains [open $reports/timing_domains.txt w]
puts $domains [format "%-10s %-10s %s" port_clock other_clock "start -> end"]
foreach clock [all_clocks] {
  set name [get_name $clock]
  set inputs {}
  set outputs {}
  foreach port [all_inputs -no_clocks] {
    if {[port_clock $port] eq $name} {
      lappend inputs $port
    }
  }
  foreach port [all_outputs] {
    if {[port_clock $port] eq $name} {
      lappend outputs $port
    }
  }
  foreach other [all_clocks] {
    set other_name [get_name $other]
    if {$other_name eq $name} {
      continue
    }
    if {[llength $inputs] > 0} {
      report_crossings $domains $name $other_name -from $inputs -to $other
    }
    if {[llength $outputs] > 0} {
      report_crossings $domains $name $other_name -from $other -to $outputs
    }
  }
}
close $domains
