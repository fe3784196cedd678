// Stimulus and checks for the wrapper units
package pdc_lib_pkg;

  // pass and fail bookkeeping
  class lib_log;
    static int errors;
    static int checks;

    static function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        if (errors <= 20) begin
          $display("[%0t] mismatch: %s", $time, what);
        end
      end
    endfunction

    static function bit finish();
      if (errors == 0 && checks > 0) begin
        $display("%0d checks", checks);
        $display("TEST PASSED");
        return 1'b1;
      end
      $display("%0d checks, %0d errors", checks, errors);
      $display("TEST FAILED");
      return 1'b0;
    endfunction
  endclass

  // Random writes and reads against an image of the array. The read port must return the word
  // written last and hold it until the next read, also while that word is rewritten.
  class ram_test #(
      int DEPTH = 32,
      int WIDTH = 256
  );
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    typedef logic [WIDTH-1:0] word_t;
    typedef logic [ADDR_W-1:0] addr_t;

    virtual pdc_lib_ram_if #(.DEPTH(DEPTH), .WIDTH(WIDTH)) vif;
    string name;
    word_t image[DEPTH];
    bit    written[DEPTH];
    word_t expected;
    bit    expected_known;
    int    reads;
    int    writes;

    function new(
    string name,
    virtual pdc_lib_ram_if #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) vif);
      this.name = name;
      this.vif  = vif;
    endfunction

    function word_t random_word();
      word_t word = '0;
      repeat ((WIDTH + 31) / 32) word = (word << 32) | word_t'($urandom());
      return word;
    endfunction

    function addr_t random_addr();
      return addr_t'($urandom_range(DEPTH - 1, 0));
    endfunction

    task automatic idle();
      vif.wr_en   <= 1'b0;
      vif.rd_en   <= 1'b0;
      vif.wr_addr <= '0;
      vif.rd_addr <= '0;
      vif.wr_data <= '0;
    endtask

    // rd_data now shows the result of the previous rising edge
    function void check_output();
      if (!expected_known) begin
        expected       = vif.rd_data;
        expected_known = 1'b1;
      end else begin
        lib_log::check(vif.rd_data === expected, $sformatf(
                       "%s read data %h, expected %h", name, vif.rd_data, expected));
      end
    endfunction

    task automatic cycle(int read_percent, int write_percent);
      bit    write = ($urandom_range(99, 0) < write_percent);
      bit    read = ($urandom_range(99, 0) < read_percent);
      addr_t write_addr = random_addr();
      addr_t read_addr = random_addr();
      word_t data = random_word();

      // same address in one cycle is not allowed
      if (write && read && write_addr == read_addr) begin
        if (DEPTH > 1 && $urandom_range(1, 0) == 1) begin
          read_addr = addr_t'((int'(write_addr) + 1) % DEPTH);
        end else begin
          read = 1'b0;
        end
      end

      vif.wr_en   <= write;
      vif.wr_addr <= write_addr;
      vif.wr_data <= data;
      vif.rd_en   <= read;
      vif.rd_addr <= read_addr;

      if (read) begin
        reads++;
        expected       = image[read_addr];
        expected_known = written[read_addr];
      end
      if (write) begin
        writes++;
        image[write_addr]   = data;
        written[write_addr] = 1'b1;
      end
    endtask

    task automatic run(int cycles);
      int phase_reads [5] = '{50, 90, 10, 0, 100};
      int phase_writes[5] = '{50, 10, 90, 100, 0};
      int phase;

      idle();
      expected_known = 1'b0;
      for (int n = 0; n < cycles; n++) begin
        @(negedge vif.clk);
        check_output();
        phase = (n / 97) % 5;
        cycle(phase_reads[phase], phase_writes[phase]);
      end
      @(negedge vif.clk);
      check_output();
      idle();
      $display("%s: %0d reads, %0d writes", name, reads, writes);
      lib_log::check(reads > cycles / 4 && writes > cycles / 4, {name, " too little traffic"});
    endtask
  endclass

  // Synchronizer against two reference stages, with asynchronous resets at random points
  class sync_test #(
      int WIDTH = 3
  );
    typedef logic [WIDTH-1:0] word_t;

    virtual pdc_lib_sync_if #(.WIDTH(WIDTH)) vif;
    word_t stage1;
    word_t stage2;
    int    resets;

    function new(virtual pdc_lib_sync_if #(.WIDTH(WIDTH)) vif);
      this.vif = vif;
    endfunction

    task automatic run(int cycles);
      int hold = 0;

      stage1 = '0;
      stage2 = '0;
      for (int n = 0; n < cycles; n++) begin
        @(posedge vif.clk);
        if (vif.rst_n) begin
          stage2 = stage1;
          stage1 = vif.d;
        end
        #1;
        lib_log::check(vif.q === stage2, $sformatf("sync q %b, expected %b", vif.q, stage2));

        // input changes somewhere inside the cycle
        #($urandom_range(7, 1));
        vif.d = word_t'($urandom());

        if (hold > 0) begin
          hold--;
          if (hold == 0) begin
            vif.rst_n = 1'b1;
          end
        end else if ($urandom_range(39, 0) == 0) begin
          resets++;
          vif.rst_n = 1'b0;
          #1;
          lib_log::check(vif.q === '0, "sync q not cleared by reset");
          stage1 = '0;
          stage2 = '0;
          hold   = $urandom_range(3, 1);
        end
      end
      $display("sync: %0d resets", resets);
      lib_log::check(resets > 2, "sync too few resets");
    endtask
  endclass

  // Reset synchronizer: output low at once on assert, high on the second rising edge after release
  class rst_sync_test;
    virtual pdc_lib_sync_if #(.WIDTH(3)) vif;
    int edges_since_release;
    int resets;

    function new(virtual pdc_lib_sync_if #(.WIDTH(3)) vif);
      this.vif = vif;
    endfunction

    task automatic run(int cycles);
      int hold = 0;

      edges_since_release = vif.rst_n_in ? 2 : 0;
      for (int n = 0; n < cycles; n++) begin
        @(posedge vif.clk);
        if (vif.rst_n_in && edges_since_release < 2) begin
          edges_since_release++;
        end
        #1;
        lib_log::check(vif.rst_n_out === (edges_since_release >= 2), $sformatf(
                       "rst_n_out %b after %0d edges", vif.rst_n_out, edges_since_release));

        #($urandom_range(7, 1));
        if (hold > 0) begin
          hold--;
          if (hold == 0) begin
            vif.rst_n_in = 1'b1;
          end
        end else if ($urandom_range(9, 0) == 0) begin
          resets++;
          vif.rst_n_in = 1'b0;
          edges_since_release = 0;
          #1;
          lib_log::check(vif.rst_n_out === 1'b0, "rst_n_out not asserted at once");

          // a short pulse sometimes ends inside the same cycle
          if ($urandom_range(3, 0) == 0) begin
            vif.rst_n_in = 1'b1;
          end else begin
            hold = $urandom_range(4, 1);
          end
        end
      end
      $display("rst_sync: %0d resets", resets);
      lib_log::check(resets > 2, "rst_sync too few resets");
    endtask
  endclass

endpackage
