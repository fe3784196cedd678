// PHY command opcodes and field widths

localparam integer PDC_OP_W = 5;

localparam [4:0] PDC_OP_NOP = 5'd0;
localparam [4:0] PDC_OP_ACT1 = 5'd1;
localparam [4:0] PDC_OP_ACT2 = 5'd2;
localparam [4:0] PDC_OP_PREPB = 5'd3;
localparam [4:0] PDC_OP_PREAB = 5'd4;
localparam [4:0] PDC_OP_REFPB = 5'd5;
localparam [4:0] PDC_OP_REFAB = 5'd6;
localparam [4:0] PDC_OP_RD = 5'd7;
localparam [4:0] PDC_OP_WR = 5'd8;
localparam [4:0] PDC_OP_MWR = 5'd9;
localparam [4:0] PDC_OP_MRW1 = 5'd10;
localparam [4:0] PDC_OP_MRW2 = 5'd11;
localparam [4:0] PDC_OP_MRR = 5'd12;
localparam [4:0] PDC_OP_CAS = 5'd13;
localparam [4:0] PDC_OP_MPC = 5'd14;
localparam [4:0] PDC_OP_SRE = 5'd15;
localparam [4:0] PDC_OP_SRX = 5'd16;
localparam [4:0] PDC_OP_PDE = 5'd17;
localparam [4:0] PDC_OP_PDX = 5'd18;
localparam [4:0] PDC_OP_DSE = 5'd19;
localparam [4:0] PDC_OP_DSX = 5'd20;

// MPC operands
localparam [7:0] PDC_MPC_ZQ_START = 8'h4F;
localparam [7:0] PDC_MPC_ZQ_LATCH = 8'h51;
localparam [7:0] PDC_MPC_OSC_START = 8'h07;
localparam [7:0] PDC_MPC_OSC_STOP = 8'h08;

// mode registers read by the sequencers
localparam [7:0] PDC_MR_REFRESH_RATE = 8'd4;
localparam [7:0] PDC_MR_OSC_LSB = 8'd35;
localparam [7:0] PDC_MR_OSC_MSB = 8'd36;

// power states published on STATUS
localparam [3:0] PDC_PWR_ACTIVE = 4'd0;
localparam [3:0] PDC_PWR_PD = 4'd1;
localparam [3:0] PDC_PWR_SR = 4'd2;
localparam [3:0] PDC_PWR_SR_CLKSTOP = 4'd3;
localparam [3:0] PDC_PWR_DS = 4'd4;
