[tasks]
writer
reader
checks
order
writer_cover
reader_cover

[options]
timeout 2700
vcd_sim on
writer: mode bmc
writer: depth 53
reader: mode bmc
reader: depth 20
checks: mode bmc
checks: depth 24
order: mode bmc
order: depth 24
writer_cover: mode cover
writer_cover: depth 34
reader_cover: mode cover
reader_cover: depth 20

[engines]
writer: abc scorr; dc2; bmc3
reader: abc scorr; dc2; bmc3
checks: abc scorr; dc2; bmc3
order: abc scorr; dc2; bmc3
writer_cover: smtbmc boolector
reader_cover: smtbmc boolector

[script]
writer: read_slang sq_ram_2p.v sq_tc_ingress.v sq_tc_correct.v sq_tc_egress.v sq_tc_path.v sq_tc_path_props.sv --top sq_tc_path_props --blackboxed-module sq_tc_egress -G SIDE=0 -G ADDR_W=5 -G SLOTS_LOG2=1 -G MAX_WORDS=32
writer_cover: read_slang sq_ram_2p.v sq_tc_ingress.v sq_tc_correct.v sq_tc_egress.v sq_tc_path.v sq_tc_path_props.sv --top sq_tc_path_props --blackboxed-module sq_tc_egress -G SIDE=0 -G ADDR_W=5 -G SLOTS_LOG2=1 -G MAX_WORDS=32
reader: read_slang sq_ram_2p.v sq_tc_ingress.v sq_tc_correct.v sq_tc_egress.v sq_tc_path.v sq_tc_path_props.sv --top sq_tc_path_props --blackboxed-module sq_tc_ingress --blackboxed-module sq_tc_correct -G SIDE=1 -G ADDR_W=4 -G SLOTS_LOG2=1 -G MIN_WORDS=4 -G MAX_WORDS=5 -G EVENT_MIN=4 -G EVENT_MAX=5 -G ARRIVAL=0 -G STRICT_ORDER=0 -G GROUP=1
checks: read_slang sq_ram_2p.v sq_tc_ingress.v sq_tc_correct.v sq_tc_egress.v sq_tc_path.v sq_tc_path_props.sv --top sq_tc_path_props --blackboxed-module sq_tc_ingress -G SIDE=1 -G ADDR_W=4 -G SLOTS_LOG2=1 -G MIN_WORDS=7 -G MAX_WORDS=8 -G EVENT_MIN=7 -G EVENT_MAX=8 -G STRICT_ORDER=0 -G GROUP=2
order: read_slang sq_ram_2p.v sq_tc_ingress.v sq_tc_correct.v sq_tc_egress.v sq_tc_path.v sq_tc_path_props.sv --top sq_tc_path_props --blackboxed-module sq_tc_ingress -G SIDE=1 -G ADDR_W=4 -G SLOTS_LOG2=1 -G MIN_WORDS=7 -G MAX_WORDS=8 -G EVENT_MIN=7 -G EVENT_MAX=8 -G STRICT_ORDER=1 -G GROUP=2
reader_cover: read_slang sq_ram_2p.v sq_tc_ingress.v sq_tc_correct.v sq_tc_egress.v sq_tc_path.v sq_tc_path_props.sv --top sq_tc_path_props --blackboxed-module sq_tc_ingress --blackboxed-module sq_tc_correct -G SIDE=1 -G ADDR_W=4 -G SLOTS_LOG2=1 -G MIN_WORDS=4 -G MAX_WORDS=5 -G EVENT_MIN=4 -G EVENT_MAX=5 -G ARRIVAL=0 -G STRICT_ORDER=0 -G GROUP=1
prep -top sq_tc_path_props
cutpoint -blackbox
flatten
opt -full
memory_map
techmap
opt -fast
setundef -anyseq
setundef -zero -init

[files]
../../rtl/common/sq_widths.vh
../../rtl/common/sq_defs.vh
../../rtl/common/sq_ram_2p.v
../../rtl/tc/sq_tc_ingress.v
../../rtl/tc/sq_tc_correct.v
../../rtl/tc/sq_tc_egress.v
../../rtl/tc/sq_tc_path.v
sq_tc_path_props.sv
