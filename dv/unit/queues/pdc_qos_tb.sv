// Testbench of the token regulators
package pdc_qos_tb_pkg;

`include "pdc_regmap.vh"

  class qos_test;
    localparam int PERIOD = 256;

    virtual pdc_qos_tb_if vif;
    int errors;
    int checks;
    longint cycle;

    function new(virtual pdc_qos_tb_if vif);
      this.vif = vif;
    endfunction

    function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        if (errors <= 20) $display("[%0t] mismatch: %s", $time, what);
      end
    endfunction

    function void set_regulator(int port, int limit, int rate, bit enable);
      int base = PDC_CFG_QOS_REG0_LIMIT_LSB + 32 * port;
      vif.cfg[base+:12]                              = 12'(limit);
      vif.cfg[base+PDC_QOS_REG0_RATE_LSB+:8]         = 8'(rate);
      vif.cfg[base+PDC_QOS_REG0_EN_LSB]              = enable;
    endfunction

    task step(bit [7:0] rd, bit [7:0] wr);
      @(negedge vif.clk);
      cycle++;
      vif.adm_rd_done = rd;
      vif.adm_wr_done = wr;
    endtask

    // Spend tokens of one port at a given number per cycle until qos_over rises, and return the
    // number spent. Port 3 stays disabled and must never be demoted.
    task spend(int port, int per_cycle, output int spent, output longint rose_at);
      bit [7:0] rd;
      bit [7:0] wr;
      spent   = 0;
      rose_at = -1;
      for (int k = 0; k < 4 * PERIOD && rose_at < 0; k++) begin
        rd = '0;
        wr = '0;
        if (per_cycle > 0) rd[port] = 1'b1;
        if (per_cycle > 1) wr[port] = 1'b1;
        if (per_cycle > 2) rd[4+port] = 1'b1;
        if (per_cycle > 3) wr[4+port] = 1'b1;
        rd[3] = 1'b1;
        wr[7] = 1'b1;
        step(rd, wr);
        check(!vif.qos_over[3], "disabled regulator demotes its port");
        if (vif.qos_over[port]) rose_at = cycle;
        else spent += per_cycle;
      end
    endtask

    task run();
      int spent;
      longint rose_at;
      longint fell_at;
      vif.rst_n = 1'b0;
      vif.cfg = '0;
      step('0, '0);
      step('0, '0);
      vif.rst_n = 1'b1;
      for (int round = 0; round < 4; round++) begin
        int limit = 20 + 17 * round;
        int rate  = 3 + 5 * round;
        int per_cycle = 1 + round;
        set_regulator(0, limit, rate, 1'b1);
        set_regulator(3, 5, 1, 1'b0);
        step('0, '0);
        step('0, '0);
        check(!vif.qos_over[0], "port over its budget right after enable");

        // a full budget, plus at most the refills that fell into the spending time
        spend(0, per_cycle, spent, rose_at);
        check(rose_at >= 0, $sformatf("round %0d: qos_over never rose", round));
        check(spent >= limit - per_cycle, $sformatf("round %0d: over after %0d of %0d tokens", round, spent, limit));
        check(spent <= limit + rate * (1 + spent / (per_cycle * PERIOD)) + per_cycle,
              $sformatf("round %0d: %0d tokens spent with limit %0d and rate %0d", round, spent, limit, rate));

        // the next refill ends the demotion, within one period
        fell_at = -1;
        for (int k = 0; k < PERIOD + 4 && fell_at < 0; k++) begin
          step('0, '0);
          if (!vif.qos_over[0]) fell_at = cycle;
        end
        check(fell_at >= 0 && fell_at - rose_at <= PERIOD + 2,
              $sformatf("round %0d: demotion lasted past one refill period", round));

        // disabling clears the demotion at once
        spend(0, 4, spent, rose_at);
        set_regulator(0, limit, rate, 1'b0);
        step('0, '0);
        step('0, '0);
        check(!vif.qos_over[0], "disabled regulator still demotes");
      end
      if (errors == 0 && checks > 0) $display("TEST PASSED");
      else $display("TEST FAILED");
    endtask
  endclass

endpackage

interface pdc_qos_tb_if (
  input logic clk
);
  logic          rst_n;
  logic [1279:0] cfg;
  logic [7:0]    adm_rd_done;
  logic [7:0]    adm_wr_done;
  logic [3:0]    qos_over;
endinterface

module pdc_qos_tb;
  import pdc_qos_tb_pkg::*;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  pdc_qos_tb_if vif (.clk(clk));

  pdc_qos u_qos (
    .clk        (clk),
    .rst_n      (vif.rst_n),
    .cfg        (vif.cfg),
    .adm_rd_done(vif.adm_rd_done),
    .adm_wr_done(vif.adm_wr_done),
    .qos_over   (vif.qos_over)
  );

  initial begin
    qos_test test;
    test = new(vif);
    test.run();
    $finish;
  end

endmodule
