[tasks]
strict
live
powerup
cover
refill

[options]
timeout 900
strict: mode prove
strict: depth 4
live: mode prove
powerup: mode prove
powerup: depth 8
cover: mode cover
cover: depth 72
refill: mode cover
refill: depth 72
refill: skip 60
multiclock on

[engines]
strict: smtbmc yices
live: abc pdr
powerup: smtbmc yices
cover: smtbmc yices
refill: smtbmc yices

[script]
read_verilog -formal sq_formal_domains.v
strict: read_slang sq_sync_level.v sq_ram_2p.v sq_async_fifo_flush.v sq_async_fifo.v sq_async_fifo_props.sv --top sq_async_fifo_props -G LIVENESS=0
live: read_slang sq_sync_level.v sq_ram_2p.v sq_async_fifo_flush.v sq_async_fifo.v sq_async_fifo_props.sv --top sq_async_fifo_props -G SAFETY=0 -G HELPERS=0
powerup: read_slang sq_sync_level.v sq_ram_2p.v sq_async_fifo_flush.v sq_async_fifo.v sq_async_fifo_props.sv --top sq_async_fifo_props -G LIVENESS=0 -G POWERUP=1
cover: read_slang sq_sync_level.v sq_ram_2p.v sq_async_fifo_flush.v sq_async_fifo.v sq_async_fifo_props.sv --top sq_async_fifo_props -G HELPERS=0 -G COVERS=1
refill: read_slang sq_sync_level.v sq_ram_2p.v sq_async_fifo_flush.v sq_async_fifo.v sq_async_fifo_props.sv --top sq_async_fifo_props -G HELPERS=0 -G COVERS=2
prep -top sq_async_fifo_props
~powerup: setundef -zero -init

[files]
../../rtl/common/sq_sync_level.v
../../rtl/common/sq_ram_2p.v
../../rtl/common/sq_async_fifo_flush.v
../../rtl/common/sq_async_fifo.v
sq_formal_domains.v
sq_async_fifo_props.sv
