// Simulation model of the ASAP7 platform's 32x46 register-file macro, after its Liberty view
module fakeregfile_32x46 (
    input             rclk,
    input             wclk,
    input             wen_in,
    input      [ 4:0] waddr_in,
    input      [45:0] wdata_in,
    input      [45:0] wmask_in,
    input             ren_in,
    input      [ 4:0] raddr_in,
    output reg [45:0] rdata_out
);

  reg [45:0] macro_array[0:31];

  always @(posedge wclk) begin
    if (wen_in) begin
      macro_array[waddr_in] <= (wdata_in & wmask_in) | (macro_array[waddr_in] & ~wmask_in);
    end
  end

  // The output is made unknown without ren_in so that a user relying on it being held is caught.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= macro_array[raddr_in];
    end else begin
      rdata_out <= {46{1'bx}};
    end
  end

endmodule
