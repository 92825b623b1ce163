[tasks]
prove
bmc
edges
late
cover

[options]
timeout 900
prove: mode prove
edges: mode bmc
edges: depth 60
edges: multiclock on
bmc: mode bmc
bmc: depth 40
late: mode bmc
late: depth 40
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
edges: smtbmc yices
bmc: smtbmc yices
late: smtbmc yices
cover: smtbmc yices

[script]
edges: read_verilog -formal -DSQ_MAC_HALF_STEPS sq_mac_rx_ts_clock.v
~edges: read_verilog -formal sq_mac_rx_ts_clock.v
~late: read_slang sq_counter.v sq_dual_edge_sampler.v sq_mac_rx_ts.v sq_mac_rx_ts_props.sv --top sq_mac_rx_ts_props
late: read_slang sq_counter.v sq_dual_edge_sampler.v sq_mac_rx_ts.v sq_mac_rx_ts_props.sv --top sq_mac_rx_ts_props -G MAX_LAG=6
prep -top sq_mac_rx_ts_props
flatten
~edges: setparam -set CLK_POLARITY 1 r:CLK_POLARITY=0
opt -full
memory_map
techmap
opt -fast
setundef -anyseq
setundef -zero -init

[files]
../../rtl/common/sq_defs.vh
../../rtl/common/sq_counter.v
../../rtl/common/sq_dual_edge_sampler.v
../../rtl/mac/sq_mac_rx_ts.v
sq_mac_rx_ts_clock.v
sq_mac_rx_ts_props.sv
