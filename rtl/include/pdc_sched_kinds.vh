// Grant kinds of the scheduler and the bank-pair partner

// column grants
localparam [2:0] PDC_SCH_COL_NONE = 3'd0;
localparam [2:0] PDC_SCH_COL_RD   = 3'd1;
localparam [2:0] PDC_SCH_COL_WR   = 3'd2;
localparam [2:0] PDC_SCH_COL_CAS  = 3'd3;
localparam [2:0] PDC_SCH_COL_SEQ  = 3'd4;

// row grants
localparam [2:0] PDC_SCH_ROW_NONE = 3'd0;
localparam [2:0] PDC_SCH_ROW_RDQ  = 3'd1;
localparam [2:0] PDC_SCH_ROW_WRQ  = 3'd2;
localparam [2:0] PDC_SCH_ROW_CMD  = 3'd3;
localparam [2:0] PDC_SCH_ROW_SEQ  = 3'd4;

// a bank pair is a bank and the one in the same place of the other half
localparam [PDC_BANK_W-1:0] PDC_SCH_PAIR_XOR = {1'b1, {(PDC_BANK_W-1){1'b0}}};
