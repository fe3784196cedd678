`include "pdc_widths.vh"

// Granule address to channel, bank, row and column, and the capacity check of a burst. The
// channel bit is taken out of the address at MAP_CTRL.CH_BIT, and the bank-group and bank bits
// are folded with the row bits selected by the hash masks.
module pdc_addr_map (
    input  wire [`PDC_CFG_W-1:0]      cfg,
    input  wire [`PDC_AXI_ADDR_W-1:0] map_addr,
    input  wire [`PDC_AXI_ADDR_W-1:0] map_chk_addr,
    output wire                       map_ch,
    output wire [`PDC_BANK_W-1:0]     map_bank,
    output wire [`PDC_ROW_W-1:0]      map_row,
    output wire [`PDC_COL_W-1:0]      map_col,
    output wire                       map_chk_decerr
);

  `include "pdc_params.vh"
  `include "pdc_regmap.vh"

  wire [3:0]                  map_ch_bit;
  wire [4:0]                  map_ch_pos;
  wire [PDC_ROW_W-1:0]        map_bg_hash0;
  wire [PDC_ROW_W-1:0]        map_bg_hash1;
  wire [PDC_ROW_W-1:0]        map_ba_hash0;
  wire [PDC_ROW_W-1:0]        map_ba_hash1;
  wire [14:0]                 map_capacity;
  wire [PDC_AXI_ADDR_W-1:0]   map_low_mask;
  wire [PDC_AXI_ADDR_W-1:0]   map_shifted;
  wire [PDC_AXI_ADDR_W-1:0]   map_local_full;
  wire [32:0]                 map_local;
  wire [PDC_BG_W-1:0]         map_bg;
  wire [PDC_BA_W-1:0]         map_ba;
  wire                        unused_map;

  // fields
  assign map_ch_bit   = cfg[PDC_CFG_MAP_CTRL_CH_BIT_MSB:PDC_CFG_MAP_CTRL_CH_BIT_LSB];
  assign map_bg_hash0 = cfg[PDC_CFG_MAP_BG_HASH0_MASK_MSB:PDC_CFG_MAP_BG_HASH0_MASK_LSB];
  assign map_bg_hash1 = cfg[PDC_CFG_MAP_BG_HASH1_MASK_MSB:PDC_CFG_MAP_BG_HASH1_MASK_LSB];
  assign map_ba_hash0 = cfg[PDC_CFG_MAP_BA_HASH0_MASK_MSB:PDC_CFG_MAP_BA_HASH0_MASK_LSB];
  assign map_ba_hash1 = cfg[PDC_CFG_MAP_BA_HASH1_MASK_MSB:PDC_CFG_MAP_BA_HASH1_MASK_LSB];
  assign map_capacity = cfg[PDC_CFG_MAP_CAPACITY_MIB_MSB:PDC_CFG_MAP_CAPACITY_MIB_LSB];

  // channel bit removal
  assign map_ch_pos     = 5'd6 + {1'b0, map_ch_bit};
  assign map_low_mask   = ({{(PDC_AXI_ADDR_W-1){1'b0}}, 1'b1} << map_ch_pos) - 1'b1;
  assign map_shifted    = map_addr >> 1;
  assign map_local_full = (map_addr & map_low_mask) | (map_shifted & ~map_low_mask);
  assign map_local      = map_local_full[32:0];
  assign map_ch         = map_addr[{1'b0, map_ch_pos}];

  // device fields
  assign map_row  = map_local[32:15];
  assign map_col  = {map_local[12:8], map_local[5]};
  assign map_bg   = map_local[7:6] ^ {^(map_row & map_bg_hash1), ^(map_row & map_bg_hash0)};
  assign map_ba   = map_local[14:13] ^ {^(map_row & map_ba_hash1), ^(map_row & map_ba_hash0)};
  assign map_bank = {map_bg, map_ba};

  // capacity in MiB
  assign map_chk_decerr = {1'b0, map_chk_addr[33:20]} >= map_capacity;

  assign unused_map = ^{cfg, map_local_full[33], map_local[4:0], map_chk_addr[19:0]};

endmodule
