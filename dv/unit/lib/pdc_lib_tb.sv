// Testbench top of the wrapper units
module pdc_lib_tb;
  import pdc_lib_pkg::*;

  localparam int CYCLE_LIMIT = 200000;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  // units under test
  pdc_lib_ram_if #(
      .DEPTH(32),
      .WIDTH(256)
  ) ram_wide_if (
      .clk(clk)
  );
  pdc_lib_ram_if #(
      .DEPTH(20),
      .WIDTH(7)
  ) ram_odd_if (
      .clk(clk)
  );
  pdc_lib_ram_if #(
      .DEPTH(80),
      .WIDTH(100)
  ) ram_deep_if (
      .clk(clk)
  );
  pdc_lib_ram_if #(
      .DEPTH(2),
      .WIDTH(1)
  ) ram_tiny_if (
      .clk(clk)
  );
  pdc_lib_sync_if #(.WIDTH(3)) sync_if (.clk(clk));

  pdc_ram_1r1w #(
      .DEPTH(32),
      .WIDTH(256)
  ) u_ram_wide (
      .clk    (clk),
      .wr_en  (ram_wide_if.wr_en),
      .wr_addr(ram_wide_if.wr_addr),
      .wr_data(ram_wide_if.wr_data),
      .rd_en  (ram_wide_if.rd_en),
      .rd_addr(ram_wide_if.rd_addr),
      .rd_data(ram_wide_if.rd_data)
  );

  pdc_ram_1r1w #(
      .DEPTH(20),
      .WIDTH(7)
  ) u_ram_odd (
      .clk    (clk),
      .wr_en  (ram_odd_if.wr_en),
      .wr_addr(ram_odd_if.wr_addr),
      .wr_data(ram_odd_if.wr_data),
      .rd_en  (ram_odd_if.rd_en),
      .rd_addr(ram_odd_if.rd_addr),
      .rd_data(ram_odd_if.rd_data)
  );

  pdc_ram_1r1w #(
      .DEPTH(80),
      .WIDTH(100)
  ) u_ram_deep (
      .clk    (clk),
      .wr_en  (ram_deep_if.wr_en),
      .wr_addr(ram_deep_if.wr_addr),
      .wr_data(ram_deep_if.wr_data),
      .rd_en  (ram_deep_if.rd_en),
      .rd_addr(ram_deep_if.rd_addr),
      .rd_data(ram_deep_if.rd_data)
  );

  pdc_ram_1r1w #(
      .DEPTH(2),
      .WIDTH(1)
  ) u_ram_tiny (
      .clk    (clk),
      .wr_en  (ram_tiny_if.wr_en),
      .wr_addr(ram_tiny_if.wr_addr),
      .wr_data(ram_tiny_if.wr_data),
      .rd_en  (ram_tiny_if.rd_en),
      .rd_addr(ram_tiny_if.rd_addr),
      .rd_data(ram_tiny_if.rd_data)
  );

  pdc_sync_2ff #(
      .WIDTH(3)
  ) u_sync (
      .clk  (clk),
      .rst_n(sync_if.rst_n),
      .d    (sync_if.d),
      .q    (sync_if.q)
  );

  pdc_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (sync_if.rst_n_in),
      .rst_n_out(sync_if.rst_n_out)
  );

  // test selection
  task automatic run_rams(int cycles);
    ram_test #(
        .DEPTH(32),
        .WIDTH(256)
    ) wide = new(
        "ram 32x256", ram_wide_if
    );
    ram_test #(
        .DEPTH(20),
        .WIDTH(7)
    ) odd = new(
        "ram 20x7", ram_odd_if
    );
    ram_test #(
        .DEPTH(80),
        .WIDTH(100)
    ) deep = new(
        "ram 80x100", ram_deep_if
    );
    ram_test #(
        .DEPTH(2),
        .WIDTH(1)
    ) tiny = new(
        "ram 2x1", ram_tiny_if
    );

    fork
      wide.run(cycles);
      odd.run(cycles);
      deep.run(cycles);
      tiny.run(cycles);
    join
  endtask

  initial begin
    string test;
    int    seed;
    bit    macros;

    if (!$value$plusargs("test=%s", test)) test = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    macros = 1'b0;
`ifdef PDC_ASAP7_MACROS
    macros = 1'b1;
`endif
    $display("test %s, seed %0d, macro build %0d", test, seed, macros);

    // ports quiet and resets asserted from time zero
    ram_wide_if.wr_en = 1'b0;
    ram_wide_if.rd_en = 1'b0;
    ram_odd_if.wr_en  = 1'b0;
    ram_odd_if.rd_en  = 1'b0;
    ram_deep_if.wr_en = 1'b0;
    ram_deep_if.rd_en = 1'b0;
    ram_tiny_if.wr_en = 1'b0;
    ram_tiny_if.rd_en = 1'b0;
    sync_if.rst_n     = 1'b0;
    sync_if.rst_n_in  = 1'b0;
    sync_if.d         = '0;

    fork
      begin
        repeat (CYCLE_LIMIT) @(posedge clk);
        lib_log::check(1'b0, "cycle limit reached");
        void'(lib_log::finish());
        $fatal(1, "cycle limit");
      end
    join_none

    fork
      begin
        #12;
        sync_if.rst_n    = 1'b1;
        sync_if.rst_n_in = 1'b1;
      end
    join_none

    case (test)
      "lib_ram_random": run_rams(5000);
      "lib_ram_macro": begin
        lib_log::check(macros, "bench built without PDC_ASAP7_MACROS");
        run_rams(5000);
      end
      "lib_sync": begin
        sync_test #(.WIDTH(3)) sync = new(sync_if);
        sync.run(3000);
      end
      "lib_rst_sync": begin
        rst_sync_test reset_sync = new(sync_if);
        reset_sync.run(3000);
      end
      default: lib_log::check(1'b0, {"unknown test '", test, "'"});
    endcase

    if (!lib_log::finish()) begin
      $fatal(1, "checks failed");
    end
    $finish;
  end

endmodule
