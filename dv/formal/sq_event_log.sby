[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang sq_ram_2p.v sq_event_log.v sq_event_log_props.sv --top sq_event_log_props
prep -top sq_event_log_props

[files]
../../rtl/common/sq_widths.vh
../../rtl/common/sq_ram_2p.v
../../rtl/ctrl/sq_event_log.v
sq_event_log_props.sv
