[tasks]
overlap
powerup
cover

[options]
timeout 600
overlap: mode prove
powerup: mode prove
cover: mode cover
cover: depth 40
multiclock on

[engines]
overlap: abc pdr
powerup: abc pdr
cover: smtbmc yices

[script]
read_verilog -formal sq_formal_domains.v
read_slang sq_sync_level.v sq_sync_pulse.v sq_sync_pulse_props.sv --top sq_sync_pulse_props
prep -top sq_sync_pulse_props
~powerup: setundef -zero -init

[files]
../../rtl/common/sq_sync_level.v
../../rtl/common/sq_sync_pulse.v
sq_formal_domains.v
sq_sync_pulse_props.sv
