// Shared widths and default depths

// ports and channels
localparam integer PDC_NUM_PORTS = 4;
localparam integer PDC_PORT_W = 2;
localparam integer PDC_NUM_CH = 2;

// AXI
localparam integer PDC_AXI_ADDR_W = 34;
localparam integer PDC_AXI_ID_W = 8;
localparam integer PDC_AXI_DATA_W = 256;
localparam integer PDC_AXI_STRB_W = 32;
localparam integer PDC_AXI_LEN_W = 8;
localparam integer PDC_RD_OUTSTANDING = 32;
localparam integer PDC_WR_OUTSTANDING = 16;

// AXI encodings
localparam [1:0] PDC_BURST_FIXED = 2'd0;
localparam [1:0] PDC_BURST_INCR = 2'd1;
localparam [1:0] PDC_BURST_WRAP = 2'd2;
localparam [1:0] PDC_RESP_OKAY = 2'd0;
localparam [1:0] PDC_RESP_SLVERR = 2'd2;
localparam [1:0] PDC_RESP_DECERR = 2'd3;

// granule: 32 bytes, one BL16 burst on an x16 channel
localparam integer PDC_GRAN_W = 256;
localparam integer PDC_MASK_W = 32;
localparam integer PDC_GRAN_SHIFT = 5;

// device geometry per channel
localparam integer PDC_NUM_BANKS = 16;
localparam integer PDC_BANK_W = 4;
localparam integer PDC_BG_W = 2;
localparam integer PDC_BA_W = 2;
localparam integer PDC_ROW_W = 18;
localparam integer PDC_COL_W = 6;

// channel queues and buffers
localparam integer PDC_RDQ_DEPTH = 48;
localparam integer PDC_RDQ_CRIT = 4;
localparam integer PDC_WRQ_DEPTH = 32;
localparam integer PDC_RDB_SLOTS = 32;
localparam integer PDC_SLOT_W = 5;
localparam integer PDC_WIDX_W = 5;

// QoS, ages and timing counters
localparam integer PDC_URG_W = 2;
localparam integer PDC_AGE_W = 16;
localparam integer PDC_NCK_W = 16;

// read tag: {sequencer, port, slot}
localparam integer PDC_TAG_W = 8;

// PHY data per phase
localparam integer PDC_DFI_DATA_W = 128;
localparam integer PDC_DFI_MASK_W = 16;
