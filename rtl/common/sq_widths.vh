// Widths shared by port lists, included ahead of the module header

`ifndef SQ_WIDTHS_VH
`define SQ_WIDTHS_VH

// time of day and timestamps
`define SQ_SEC_W 48
`define SQ_NS_W 30
`define SQ_FRAC_W 16
`define SQ_TS_W (`SQ_SEC_W + `SQ_NS_W + `SQ_FRAC_W)
`define SQ_MASTER_TS_W (`SQ_SEC_W + `SQ_NS_W)
`define SQ_EPOCH_W 4
`define SQ_TI_W 64

// frame path
`define SQ_TAG_W 3
`define SQ_SFD_NUM_W 3
`define SQ_SLIDE_W 5
`define SQ_RX_STATUS_W 4
`define SQ_TRANSPORT_W 2
`define SQ_IP6_ADDR_W 128
`define SQ_IP6_SCOPE_W 4

// PTP identities, port states and the Announce record
`define SQ_CLOCK_ID_W 64
`define SQ_PORT_ID_W 80
`define SQ_PS_W 4
`define SQ_ANN_W (8 + 8 + 8 + 16 + 8 + 64 + 16 + 80 + 16 + 8 + 16)

// re-lock sequencer stage, delay engine sequencer state, interrupt bits
`define SQ_STAGE_W 3
`define SQ_DELAY_STATE_W 6
`define SQ_IRQ_W 9

// event log records and codes, 32 records deep
`define SQ_EVT_CODE_W 8
`define SQ_EVT_RECORD_W 128
`define SQ_EVT_LOG_ADDR_W 5

// ESMC quality level and extended QL TLV fields
`define SQ_QL_W 4
`define SQ_ESSM_W 8

// register slots and counter indices
// transparent clock
`define SQ_TC_ARRIVAL_W 26
`define SQ_TC_RESIDENCE_W 30

`define SQ_REG_SLOT_W 7
`define SQ_REG_COUNTER_W 7

`endif
