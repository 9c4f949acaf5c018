// Random test of the RAM wrapper's tiling and read latency against a reference memory.
module cml_sram_tb;

  // Array shapes of the slice in both builds at the latency they use, the data bank shapes at
  // every latency, and two shapes that stay in flops
  localparam int unsigned CASES = 16;
  localparam int unsigned DEPTHS[CASES] = '{
      2048,
      256,
      2048,
      256,
      32768,
      4096,
      16,
      64,
      4096,
      2048,
      16,
      64,
      32768,
      4096,
      16,
      64
  };
  localparam int unsigned WIDTHS[CASES] = '{
      608,
      656,
      36,
      36,
      288,
      288,
      288,
      32,
      288,
      36,
      288,
      32,
      288,
      288,
      288,
      32
  };
  localparam int unsigned LATENCIES[CASES] = '{1, 1, 1, 1, 1, 1, 1, 1, 2, 2, 2, 2, 3, 3, 3, 3};
  localparam int unsigned OPS = 20_000;

  logic        clk;
  int unsigned seed;
  int unsigned errors[CASES];
  int unsigned reads [CASES];
  bit          done  [CASES];

  initial clk = 1'b0;
  always #5 clk = !clk;

  for (genvar g = 0; g < CASES; g++) begin : g_case
    localparam int unsigned DEPTH = DEPTHS[g];
    localparam int unsigned WIDTH = WIDTHS[g];
    localparam int unsigned LATENCY = LATENCIES[g];
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic              en;
    logic              we;
    logic [ADDR_W-1:0] addr;
    logic [ WIDTH-1:0] wdata;
    logic [ WIDTH-1:0] rdata;

    cml_sram_1p #(
        .DEPTH       (DEPTH),
        .WIDTH       (WIDTH),
        .READ_LATENCY(LATENCY)
    ) u_ram (
        .i_clk  (clk),
        .i_en   (en),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );

    typedef struct {
      int unsigned      due;    // first check that must see the data
      bit               known;  // the address was written before
      logic [WIDTH-1:0] data;
    } pending_t;

    logic        [ WIDTH-1:0] reference      [int unsigned];
    pending_t                 pending        [$];
    logic        [ WIDTH-1:0] expected;
    bit                       expected_known;
    int unsigned              state;
    int unsigned              value;
    logic        [ADDR_W-1:0] pool           [8];

    function automatic int unsigned next_random();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    initial begin
      en = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      expected_known = 1'b0;
      wait (seed != 0);
      state = seed * 32'h9e37_79b9 + g + 1;
      foreach (pool[i]) pool[i] = ADDR_W'(next_random() % DEPTH);

      for (int unsigned op = 0; op < OPS; op++) begin
        @(negedge clk);
        // Output check: the newest read whose latency has passed, held through later writes,
        // idle cycles and reads still in flight
        while (pending.size() != 0 && pending[0].due <= op) begin
          expected_known = pending[0].known;
          expected = pending[0].data;
          void'(pending.pop_front());
        end
        if (expected_known && rdata !== expected) begin
          errors[g]++;
          if (errors[g] <= 5) begin
            $display("%0dx%0d latency %0d op %0d: read %h, expected %h", DEPTH, WIDTH, LATENCY, op,
                     rdata, expected);
          end
        end

        value = next_random();
        en = value[1:0] != 2'b00;
        we = value[2];
        // Most addresses come from a small pool, so reads often follow writes to their address
        if (value[5:3] != 3'b000) addr = pool[value[8:6]];
        else addr = ADDR_W'(next_random() % DEPTH);
        for (int unsigned b = 0; b < WIDTH; b++) begin
          if (b % 32 == 0) value = next_random();
          wdata[b] = value[b%32];
        end

        @(posedge clk);
        if (en && we) begin
          reference[int'(addr)] = wdata;
        end else if (en) begin
          pending_t item;
          reads[g]++;
          item.due   = op + LATENCY;
          item.known = reference.exists(int'(addr));
          item.data  = item.known ? reference[int'(addr)] : '0;
          pending.push_back(item);
        end
      end
      done[g] = 1'b1;
    end
  end

  // VERDICT
  initial begin
    int unsigned total_errors;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (seed == 0) seed = 1;

    fork
      wait (done.and() != 0);
      begin
        #(20 * OPS * 10);
        $display("FAIL cml_sram_tb: watchdog expired");
        $fatal(1);
      end
    join_any
    disable fork;

    total_errors = 0;
    for (int unsigned g = 0; g < CASES; g++) begin
      $display("%0d x %0d, latency %0d: %0d reads, %0d wrong", DEPTHS[g], WIDTHS[g], LATENCIES[g],
               reads[g], errors[g]);
      total_errors += errors[g];
    end
    if (total_errors != 0) begin
      $display("FAIL cml_sram_tb: %0d wrong reads", total_errors);
      $fatal(1);
    end
    $display("PASS cml_sram_tb");
    $finish;
  end

endmodule
