[tasks]
bmc
late
cover
edges half
edges_cover half

[options]
timeout 2400
vcd_sim on
bmc: mode bmc
bmc: depth 40
late: mode bmc
late: depth 40
cover: mode cover
cover: depth 40
edges: mode bmc
edges: depth 64
edges_cover: mode cover
edges_cover: depth 48
half: multiclock on

[engines]
bmc: abc scorr; dc2; bmc3
late: abc scorr; dc2; bmc3 -c
edges: abc scorr; dc2; bmc3
cover: smtbmc yices
edges_cover: smtbmc yices

[script]
half: read_verilog -formal -DSQ_MAC_HALF_STEPS sq_mac_rx_ts_clock.v
~half: read_verilog -formal sq_mac_rx_ts_clock.v
bmc: read_slang sq_counter.v sq_dual_edge_sampler.v sq_mac_rx_ts.v sq_mac_rx_ts_props.sv --top sq_mac_rx_ts_props
cover: read_slang sq_counter.v sq_dual_edge_sampler.v sq_mac_rx_ts.v sq_mac_rx_ts_props.sv --top sq_mac_rx_ts_props
late: read_slang sq_counter.v sq_dual_edge_sampler.v sq_mac_rx_ts.v sq_mac_rx_ts_props.sv --top sq_mac_rx_ts_props -G MAX_LAG=6
half: read_slang -D SQ_MAC_HALF_STEPS sq_counter.v sq_dual_edge_sampler.v sq_mac_rx_ts.v sq_mac_rx_ts_props.sv --top sq_mac_rx_ts_props
prep -top sq_mac_rx_ts_props
flatten
~half: setparam -set CLK_POLARITY 1 r:CLK_POLARITY=0
opt -full
memory_map
techmap
opt -fast
setundef -anyseq
setundef -zero -init

[files]
../../rtl/common/sq_widths.vh
../../rtl/common/sq_defs.vh
../../rtl/common/sq_counter.v
../../rtl/common/sq_dual_edge_sampler.v
../../rtl/mac/sq_mac_rx_ts.v
sq_mac_rx_ts_clock.v
sq_mac_rx_ts_props.sv
