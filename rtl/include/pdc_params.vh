// Shared widths and default depths as localparams, values from pdc_widths.vh

`include "pdc_widths.vh"

// ports and channels
localparam integer PDC_NUM_PORTS = `PDC_NUM_PORTS;
localparam integer PDC_PORT_W = `PDC_PORT_W;
localparam integer PDC_NUM_CH = `PDC_NUM_CH;

// AXI
localparam integer PDC_AXI_ADDR_W = `PDC_AXI_ADDR_W;
localparam integer PDC_AXI_ID_W = `PDC_AXI_ID_W;
localparam integer PDC_AXI_DATA_W = `PDC_AXI_DATA_W;
localparam integer PDC_AXI_STRB_W = `PDC_AXI_STRB_W;
localparam integer PDC_AXI_LEN_W = `PDC_AXI_LEN_W;
localparam integer PDC_RD_OUTSTANDING = `PDC_RD_OUTSTANDING;
localparam integer PDC_WR_OUTSTANDING = `PDC_WR_OUTSTANDING;

// AXI encodings
localparam [1:0] PDC_BURST_FIXED = 2'd0;
localparam [1:0] PDC_BURST_INCR = 2'd1;
localparam [1:0] PDC_BURST_WRAP = 2'd2;
localparam [1:0] PDC_RESP_OKAY = 2'd0;
localparam [1:0] PDC_RESP_SLVERR = 2'd2;
localparam [1:0] PDC_RESP_DECERR = 2'd3;

// granule
localparam integer PDC_GRAN_W = `PDC_GRAN_W;
localparam integer PDC_MASK_W = `PDC_MASK_W;
localparam integer PDC_GRAN_SHIFT = `PDC_GRAN_SHIFT;

// access of one line
localparam integer PDC_LINE_GRANS = `PDC_LINE_GRANS;
localparam integer PDC_GMASK_W = `PDC_GMASK_W;
localparam integer PDC_LINE_COL_W = `PDC_LINE_COL_W;
localparam integer PDC_LINE_W = `PDC_LINE_W;
localparam integer PDC_LINE_MASK_W = `PDC_LINE_MASK_W;

// device geometry per channel
localparam integer PDC_NUM_BANKS = `PDC_NUM_BANKS;
localparam integer PDC_BANK_W = `PDC_BANK_W;
localparam integer PDC_BG_W = `PDC_BG_W;
localparam integer PDC_BA_W = `PDC_BA_W;
localparam integer PDC_ROW_W = `PDC_ROW_W;
localparam integer PDC_COL_W = `PDC_COL_W;

// channel queues and buffers
localparam integer PDC_RDQ_DEPTH = `PDC_RDQ_DEPTH;
localparam integer PDC_RDQ_CRIT = `PDC_RDQ_CRIT;
localparam integer PDC_WRQ_DEPTH = `PDC_WRQ_DEPTH;
localparam integer PDC_RDB_SLOTS = `PDC_RDB_SLOTS;
localparam integer PDC_SLOT_W = `PDC_SLOT_W;
localparam integer PDC_WIDX_W = `PDC_WIDX_W;

// QoS, ages and timing counters
localparam integer PDC_URG_W = `PDC_URG_W;
localparam integer PDC_AGE_W = `PDC_AGE_W;
localparam integer PDC_NCK_W = `PDC_NCK_W;

// read tag
localparam integer PDC_TAG_W = `PDC_TAG_W;

// PHY data per phase
localparam integer PDC_DFI_DATA_W = `PDC_DFI_DATA_W;
localparam integer PDC_DFI_MASK_W = `PDC_DFI_MASK_W;
