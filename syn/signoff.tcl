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

# Every net with more than one pin must carry wires, apart from the supplies.
# Clock tree synthesis marks its nets CLOCK, so those are counted as well.
set routed_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr routed_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "nets $routed_nets"
puts $out "unrouted $unrouted"

# antenna violations left by the router's repair
set antenna [check_antennas -report_file $::env(SQ_SIGNOFF_DIR)/antenna.txt]
puts $out "antenna $antenna"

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

# RX timestamp and DDMTD figures, from the pins the SDC found. A figure is
# left out when any of its paths is missing, and syn/pnr.sh fails a design
# that should have it.
proc path_ends {corner from to} {
  return [find_timing_paths -from $from -to $to -scenes $corner -path_delay max \
    -group_path_count [expr {4 * [llength $to]}] -endpoint_path_count 1]
}

proc end_pins {ends} {
  set pins {}
  foreach path_end $ends {
    lappend pins [get_full_name [$path_end pin]]
  }
  return [lsort -unique $pins]
}

# The toggle figure is the launch latency and path less the capture latency,
# worked out here so that it does not rest on the options of the SDC bound.
if {[llength $toggle_capture] > 0} {
  foreach corner {slow fast} {
    set ends [path_ends $corner $toggle_launch $toggle_capture]
    if {[llength [end_pins $ends]] != [llength $toggle_capture]} {
      continue
    }
    set worst ""
    foreach path_end $ends {
      set delay [expr {[$path_end data_arrival_time] - [$path_end target_clk_delay]}]
      if {$worst eq "" || $delay > $worst} {
        set worst $delay
      }
    }
    puts $out [format "toggle %s %.3f" $corner [expr {$worst * 1e9}]]
  }
}

# Each DDMTD leg is the arrival of its clock at the sampler flop. Channel 0
# samples clk_ref, and every other channel is compared with it.
if {[llength $dmtd_samplers] > 0} {
  foreach corner {slow fast} {
    set ends [path_ends $corner $dmtd_leg_sources $dmtd_samplers]
    if {[llength [end_pins $ends]] != [llength $dmtd_samplers]} {
      continue
    }
    set legs [dict create]
    set latencies {}
    foreach path_end $ends {
      regexp {g_dmtd_channel\[([0-9]+)\]} [get_full_name [$path_end pin]] -> channel
      dict set legs $channel [$path_end data_arrival_time]
      lappend latencies [$path_end target_clk_delay]
    }
    if {![dict exists $legs 0] || [dict size $legs] < 2} {
      continue
    }
    set mismatch 0.0
    dict for {channel leg} $legs {
      set mismatch [expr {max($mismatch, abs($leg - [dict get $legs 0]))}]
    }
    set skew [expr {[tcl::mathfunc::max {*}$latencies] - [tcl::mathfunc::min {*}$latencies]}]
    puts $out [format "dmtd_leg %s %.3f" $corner [expr {$mismatch * 1e9}]]
    puts $out [format "dmtd_skew %s %.3f" $corner [expr {$skew * 1e9}]]
  }
}

# Every data port needs a clocked minimum and maximum delay. A port whose
# clock the SDC did not find keeps its delay without a clock, and paths from
# it are then never timed, so we read the delays back as the timer holds them.
set sdc_file $::env(SQ_SIGNOFF_DIR)/timing.sdc
write_sdc -no_timestamp $sdc_file
set port_delays [dict create]
set file [open $sdc_file]
foreach line [split [read $file] "\n"] {
  if {![regexp {^set_(input|output)_delay \S+ (.*)\[get_ports \{(.*)\}\]$} \
      $line -> direction options names]} {
    continue
  }
  if {[string first "-clock " $options] < 0} {
    continue
  }
  set kinds {}
  foreach kind {min max} {
    if {[string first "-$kind" $options] >= 0} {
      lappend kinds $kind
    }
  }
  if {$kinds eq ""} {
    set kinds {min max}
  }
  foreach name $names {
    dict lappend port_delays $name {*}$kinds
  }
}
close $file

set unchecked_file [open $::env(SQ_SIGNOFF_DIR)/unchecked.txt w]
set unchecked 0
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set name [get_full_name $port]
  set kinds {}
  if {[dict exists $port_delays $name]} {
    set kinds [dict get $port_delays $name]
  }
  if {"min" ni $kinds || "max" ni $kinds} {
    puts $unchecked_file "port without clocked min and max delay: $name"
    incr unchecked
  }
}

# Unclocked registers, unconstrained endpoints and loops. The SDC cuts the
# asynchronous inputs, so an endpoint that only they reach is expected.
set async_ports {}
foreach port [get_ports -quiet {ext_event_in rst_por}] {
  lappend async_ports [get_full_name $port]
}
set setup_file $::env(SQ_SIGNOFF_DIR)/check_setup.txt
check_setup -verbose -no_clock -unconstrained_endpoints -loops -generated_clocks > $setup_file
set file [open $setup_file]
set section ""
foreach line [split [read $file] "\n"] {
  if {[regexp {^Warning: (.*)$} $line -> section]} {
    continue
  }
  if {![regexp {^\s+(\S.*)$} $line -> name]} {
    continue
  }
  if {[string match "*unconstrained endpoint*" $section]} {
    set object [get_pins -quiet $name]
    if {$object eq ""} {
      set object [get_ports -quiet $name]
    }
    if {$object ne ""} {
      set starts 0
      set others 0
      foreach start [get_fanin -to $object -startpoints_only] {
        incr starts
        if {[get_full_name $start] ni $async_ports} {
          incr others
        }
      }
      if {$starts > 0 && $others == 0} {
        continue
      }
    }
  }
  puts $unchecked_file "$section $name"
  incr unchecked
}
close $file
close $unchecked_file
puts $out "unchecked $unchecked"
close $out

foreach corner {slow fast} {
  report_checks -scenes $corner -path_delay max -group_path_count 5 \
    -fields {cap slew} -digits 3 > $::env(SQ_SIGNOFF_DIR)/setup_$corner.txt
  report_checks -scenes $corner -path_delay min -group_path_count 5 \
    -fields {cap slew} -digits 3 > $::env(SQ_SIGNOFF_DIR)/hold_$corner.txt
}
