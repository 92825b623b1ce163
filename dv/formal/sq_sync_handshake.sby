[tasks]
overlap
powerup
stall
cover

[options]
timeout 600
overlap: mode prove
overlap: depth 6
powerup: mode prove
powerup: depth 4
stall: mode prove
cover: mode cover
cover: depth 40
multiclock on

[engines]
overlap: smtbmc yices
powerup: smtbmc yices
stall: abc pdr
cover: smtbmc yices

[script]
overlap: read_verilog -formal sq_formal_domains.v
stall: read_verilog -formal sq_formal_domains.v
cover: read_verilog -formal sq_formal_domains.v
powerup: read_verilog -formal -DSQ_FORMAL_RESETS=0 sq_formal_domains.v
overlap: read_slang sq_sync_level.v sq_sync_handshake.v sq_sync_handshake_props.sv --top sq_sync_handshake_props -G STALL=0
powerup: read_slang sq_sync_level.v sq_sync_handshake.v sq_sync_handshake_props.sv --top sq_sync_handshake_props -G STALL=0 -G POWERUP=1
stall: read_slang sq_sync_level.v sq_sync_handshake.v sq_sync_handshake_props.sv --top sq_sync_handshake_props
cover: read_slang sq_sync_level.v sq_sync_handshake.v sq_sync_handshake_props.sv --top sq_sync_handshake_props -G HELPERS=0
prep -top sq_sync_handshake_props
~powerup: setundef -zero -init

[files]
../../rtl/common/sq_sync_level.v
../../rtl/common/sq_sync_handshake.v
sq_formal_domains.v
sq_sync_handshake_props.sv
