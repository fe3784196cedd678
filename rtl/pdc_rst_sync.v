// Reset synchronizer, asynchronous assert and synchronous release
module pdc_rst_sync (
    input  clk,
    input  rst_n_in,
    output rst_n_out
);

  reg rst_s1;
  reg rst_s2;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      rst_s1 <= 1'b0;
      rst_s2 <= 1'b0;
    end else begin
      rst_s1 <= 1'b1;
      rst_s2 <= rst_s1;
    end
  end

  assign rst_n_out = rst_s2;

endmodule
