// Shared widths and sizes as macros, for ANSI port lists ahead of the module body

`ifndef PDC_WIDTHS_VH
`define PDC_WIDTHS_VH

// ports and channels
`define PDC_NUM_PORTS 4
`define PDC_PORT_W 2
`define PDC_NUM_CH 2

// AXI
`define PDC_AXI_ADDR_W 34
`define PDC_AXI_ID_W 8
`define PDC_AXI_DATA_W 256
`define PDC_AXI_STRB_W 32
`define PDC_AXI_LEN_W 8
`define PDC_AXI_SIZE_W 3
`define PDC_AXI_BURST_W 2
`define PDC_AXI_QOS_W 4
`define PDC_AXI_RESP_W 2
`define PDC_RD_OUTSTANDING 32
`define PDC_WR_OUTSTANDING 16

// read burst tracker index, log2 of PDC_RD_OUTSTANDING
`define PDC_RD_BURST_W 5

// APB
`define PDC_APB_ADDR_W 12
`define PDC_APB_DATA_W 32

// granule: 32 bytes, one BL16 burst on an x16 channel
`define PDC_GRAN_W 256
`define PDC_MASK_W 32
`define PDC_GRAN_SHIFT 5

// access: the granules of one aligned 64-byte line, with a granule mask
`define PDC_LINE_GRANS 2
`define PDC_GMASK_W 2
`define PDC_LINE_COL_W 5
`define PDC_LINE_W 512
`define PDC_LINE_MASK_W 64

// device geometry per channel
`define PDC_NUM_BANKS 16
`define PDC_BANK_W 4
`define PDC_BG_W 2
`define PDC_BA_W 2
`define PDC_ROW_W 18
`define PDC_COL_W 6

// channel queues and buffers
`define PDC_RDQ_DEPTH 48
`define PDC_RDQ_CRIT 4
`define PDC_WRQ_DEPTH 32
`define PDC_RDB_SLOTS 32
`define PDC_SLOT_W 5
`define PDC_WIDX_W 5

// QoS, ages and timing counters
`define PDC_URG_W 2
`define PDC_AGE_W 16
`define PDC_NCK_W 16

// read tag: {sequencer, port, slot}
`define PDC_TAG_W 8

// configuration and timing buses
`define PDC_CFG_W 1280
`define PDC_TV_W 352

// PHY commands, data per phase, frequency and low power
`define PDC_OP_W 5
`define PDC_DFI_DATA_W 128
`define PDC_DFI_MASK_W 16
`define PDC_FREQ_W 2
`define PDC_LP_WAKEUP_W 4

// channel state and mode-register data
`define PDC_PWR_STATE_W 4
`define PDC_DEV_STATE_W 2
`define PDC_WAKE_LAT_W 12
`define PDC_MRR_DATA_W 8
`define PDC_MR4_CODE_W 3

// register file, command list and interrupt events
`define PDC_LIST_IDX_W 6
`define PDC_LIST_ENTRY_W 32
`define PDC_LIST_ERR_W 4
`define PDC_MR_ADDR_W 8
`define PDC_INT_EVENT_W 13
`define PDC_ADMIT_AGE_W 12

// saturating count of commands dropped at issue, per channel
`define PDC_DROP_CNT_W 16

// index into a table of the given depth, one bit at least
`define PDC_IDX_W(depth) (((depth) > 1) ? $clog2(depth) : 1)

`endif
