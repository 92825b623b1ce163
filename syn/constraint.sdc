# Clocks and port timing for sq_ptp_top and its units, 62.5 MHz in every domain

set clk_period 16.0
set dmtd_period 16.001
set io_max [expr {0.3 * $clk_period}]
set io_min 0.5

# clocks
set ref_ports [get_ports -quiet {clk_ref ref_clk clk}]
set dmtd_ports [get_ports -quiet {clk_dmtd dmtd_clk}]
set rx_ports [get_ports -quiet {clk_rx rx_clk}]

if {[llength $ref_ports] != 1} {
  error "no single reference clock port in [current_design]"
}
create_clock -name clk_ref -period $clk_period $ref_ports

if {[llength $dmtd_ports] == 1} {
  create_clock -name clk_dmtd -period $dmtd_period $dmtd_ports
}

foreach port $rx_ports {
  set index 0
  regexp {\[([0-9]+)\]$} [get_full_name $port] -> index
  create_clock -name clk_rx$index -period $clk_period $port
}

# crossings
# The domains are asynchronous, and every crossing goes through a level
# synchronizer, a held-word handshake or a Gray-coded FIFO. Instead of cutting
# these paths we bound each one to half a destination cycle without clock
# latency, which keeps the bits of a Gray pointer or a held word within one
# sample of each other. A clock group or false path would override the bound,
# so only hold is cut between domains, where it has no meaning. The DDMTD
# samplers, which take clk_ref and clk_rx<p> as data, fall under the same bound.
set crossing_max [expr {0.5 * $clk_period}]
foreach launch [all_clocks] {
  foreach capture [all_clocks] {
    if {[get_name $launch] ne [get_name $capture]} {
      set_max_delay -ignore_clock_latency -from $launch -to $capture $crossing_max
      set_false_path -hold -from $launch -to $capture
    }
  }
}

# RX timestamp and DDMTD samplers
# These paths carry time, not only data, so they get tighter bounds of their
# own, which win over the crossing bound because they name pins. Clock
# latency is counted on purpose here. The SFD toggle must reach the
# dual-edge sampler well inside the 4 ns between the recovered edge and the
# first sampling edge, and each DDMTD leg (clk_ref or clk_rx<p> from its port
# to a sampler flop, less the clk_dmtd latency there) enters the measured
# phase. Sign-off checks the match of the legs and the clk_dmtd skew.
set toggle_max 2.5
set dmtd_leg_max 1.5
set design [current_design]

# Pins are found by the full instance name, which holds the same in a flat
# unit netlist and in the hierarchical netlist of the block.
proc sq_timing_pins {cell_pattern pin_name} {
  set pins {}
  foreach cell [get_cells -quiet -hierarchical *] {
    if {![regexp $cell_pattern [get_full_name $cell]]} {
      continue
    }
    foreach pin [get_pins -quiet -of_objects $cell] {
      if {[get_property $pin lib_pin_name] eq $pin_name} {
        lappend pins $pin
      }
    }
  }
  return $pins
}

# Yosys names the toggle flop after the output it drives (rx.sfd_toggle).
set toggle_launch [sq_timing_pins {(^|[./])rx\.(toggle_reg|sfd_toggle)(\$|$)} CLK]
set toggle_capture [sq_timing_pins {\.toggle_sampler\.(rise|fall)_meta_reg(\$|$)} D]
if {[llength $toggle_launch] > 0 || [llength $toggle_capture] > 0
    || $design in {sq_mac sq_ptp_top}} {
  if {[llength $toggle_launch] == 0 || [llength $toggle_capture] == 0} {
    error "no SFD toggle or toggle sampler found in $design"
  }
  set_max_delay $toggle_max -from $toggle_launch -to $toggle_capture
}

set dmtd_samplers [sq_timing_pins {(^|[./])g_dmtd_channel\[[0-9]+\]\.sampler\.meta_reg(\$|$)} D]
set dmtd_leg_sources [concat $ref_ports $rx_ports]
if {[llength $dmtd_samplers] > 0 || $design in {sq_dmtd sq_ptp_top}} {
  if {[llength $dmtd_samplers] < 2} {
    error "no DDMTD sampler flops found in $design"
  }
  set_max_delay $dmtd_leg_max -from $dmtd_leg_sources -to $dmtd_samplers
}

set_clock_uncertainty -setup 0.2 [all_clocks]
set_clock_transition 0.2 [all_clocks]

# port domains
# Ports of the rx and dmtd domains are listed with the bits per port of
# each name. Every other port belongs to the reference clock, and so does
# every port of a unit with a single clock (rx_sync of the ESMC unit is the
# PCS status in the reference domain). A port whose clock is missing would
# keep its delay without a clock and never be timed, so that is an error.
set rx_port_bits {
  rst_rx 1 por_rx 1 serdes_rx_data 20 serdes_rx_bitslip 1
  rx_dv 2 rx_er 2 rxd 16 rx_bitslide 5 rx_sync 1
}
set dmtd_port_names {rst_dmtd dmtd_rst dmtd_por}

proc port_clock {port} {
  global rx_port_bits dmtd_port_names
  set name [get_full_name $port]
  set base $name
  set index 0
  regexp {^(.*)\[([0-9]+)\]$} $name -> base index
  if {[lsearch -exact $dmtd_port_names $base] >= 0} {
    set clock clk_dmtd
  } elseif {[dict exists $rx_port_bits $base]} {
    set clock clk_rx[expr {$index / [dict get $rx_port_bits $base]}]
  } else {
    return clk_ref
  }
  if {[llength [all_clocks]] == 1} {
    return clk_ref
  }
  if {[llength [get_clocks -quiet $clock]] != 1} {
    error "port $name of [current_design] has no clock $clock"
  }
  return $clock
}

# Ports face other units or the pads. Each side gets 30 % of the cycle, and
# data is held for at least 0.5 ns after the edge, so a unit's min output
# delay matches the min input delay its neighbour assumes.
foreach port [all_inputs -no_clocks] {
  set clock [port_clock $port]
  set_input_delay -max $io_max -clock $clock $port
  set_input_delay -min $io_min -clock $clock $port
}
# The layout flow repairs hold on estimated parasitics, which put the launch
# clock up to 0.25 ns later than the routed design has it, while the capture
# clock at a port is ideal. syn/pnr.sh sets SQ_OUTPUT_HOLD_GUARD so that the
# flow aims that much more hold at the output ports. Sign-off reads this file
# without it.
set output_hold_guard 0.0
if {[info exists ::env(SQ_OUTPUT_HOLD_GUARD)]} {
  set output_hold_guard $::env(SQ_OUTPUT_HOLD_GUARD)
}
foreach port [all_outputs] {
  set clock [port_clock $port]
  set_output_delay -max $io_max -clock $clock $port
  set_output_delay -min [expr {-$io_min - $output_hold_guard}] -clock $clock $port
}

set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.006 [all_outputs]

# ext_event_in and rst_por are asynchronous and are only read through
# two-flop synchronizers, so their input delay is not timed.
set event_ports [get_ports -quiet {ext_event_in rst_por}]
if {[llength $event_ports] > 0} {
  set_false_path -from $event_ports
}
