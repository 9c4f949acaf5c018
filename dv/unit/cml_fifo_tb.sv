// Random test of the flop FIFO at several depths against a queue model.
module cml_fifo_tb;

  localparam int unsigned CASES = 4;
  localparam int unsigned DEPTHS[CASES] = '{1, 3, 4, 8};
  localparam int unsigned WIDTH = 16;
  localparam int unsigned CYCLES = 50_000;

  logic        clk;
  int unsigned seed;
  int unsigned errors[CASES];
  int unsigned pops  [CASES];
  int unsigned fulls [CASES];
  bit          done  [CASES];

  initial clk = 1'b0;
  always #5 clk = !clk;

  for (genvar g = 0; g < CASES; g++) begin : g_case
    localparam int unsigned DEPTH = DEPTHS[g];
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

    logic               rst_n;
    logic               push;
    logic [  WIDTH-1:0] push_data;
    logic               pop;
    logic [  WIDTH-1:0] head;
    logic               empty;
    logic               full;
    logic [COUNT_W-1:0] count;

    cml_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_push (push),
        .i_data (push_data),
        .i_pop  (pop),
        .o_data (head),
        .o_empty(empty),
        .o_full (full),
        .o_count(count)
    );

    logic        [WIDTH-1:0] queue        [$];
    int unsigned             state;
    int unsigned             value;
    int unsigned             push_percent;

    function automatic int unsigned next_random();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    task automatic report(input string what);
      errors[g]++;
      if (errors[g] <= 5) $display("depth %0d: %s", DEPTH, what);
    endtask

    initial begin
      rst_n = 1'b0;
      push = 1'b0;
      pop = 1'b0;
      push_data = '0;
      wait (seed != 0);
      state = seed * 32'h9e37_79b9 + g + 1;
      repeat (2) @(posedge clk);

      for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);
        if (cycle % 1000 == 0) push_percent = 10 + next_random() % 81;
        rst_n = (cycle % 10_000) != 9_999;

        // Status and head against the model
        if (rst_n) begin
          if (empty !== (queue.size() == 0))
            report($sformatf("empty %b at size %0d", empty, queue.size()));
          if (full !== (queue.size() == DEPTH))
            report($sformatf("full %b at size %0d", full, queue.size()));
          if (count !== COUNT_W'(queue.size()))
            report($sformatf("count %0d at size %0d", count, queue.size()));
          if (queue.size() != 0 && head !== queue[0])
            report($sformatf("head %h, expected %h", head, queue[0]));
        end

        // Pops only when not empty, pushes when not full or popping
        value = next_random();
        pop = rst_n && queue.size() != 0 && value[0];
        push = rst_n && (value % 100 < push_percent) && (queue.size() < DEPTH || pop);
        push_data = WIDTH'(next_random());

        @(posedge clk);
        if (!rst_n) begin
          queue.delete();
        end else begin
          if (queue.size() == DEPTH) fulls[g]++;
          if (pop) begin
            void'(queue.pop_front());
            pops[g]++;
          end
          if (push) queue.push_back(push_data);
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
        #(20 * CYCLES * 10);
        $display("FAIL cml_fifo_tb: watchdog expired");
        $fatal(1);
      end
    join_any
    disable fork;

    total_errors = 0;
    for (int unsigned g = 0; g < CASES; g++) begin
      $display("depth %0d: %0d pops, %0d cycles full, %0d errors", DEPTHS[g], pops[g], fulls[g],
               errors[g]);
      total_errors += errors[g];
      if (fulls[g] == 0 || pops[g] == 0) total_errors++;
    end
    if (total_errors != 0) begin
      $display("FAIL cml_fifo_tb: %0d errors or unreached cases", total_errors);
      $fatal(1);
    end
    $display("PASS cml_fifo_tb");
    $finish;
  end

endmodule
