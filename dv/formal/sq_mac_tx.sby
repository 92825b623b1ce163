[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
cover: mode cover
cover: depth 60
cover: skip 36

[engines]
prove: abc scorr; dc2; pdr
cover: smtbmc yices

[script]
read_slang sq_counter.v sq_mac_crc.v sq_mac_tx.v sq_mac_tx_props.sv --top sq_mac_tx_props
prep -top sq_mac_tx_props

[files]
../../rtl/common/sq_widths.vh
../../rtl/common/sq_defs.vh
../../rtl/common/sq_counter.v
../../rtl/mac/sq_mac_crc.v
../../rtl/mac/sq_mac_tx.v
sq_mac_tx_props.sv
