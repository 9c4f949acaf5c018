// Exhaustive single- and double-error test of the SECDED encoder and decoder.
module cml_secded_tb;
  import cml_pkg::*;

  localparam int unsigned CASES = 3;
  localparam int unsigned WIDTHS[CASES] = '{31, 34, 64};
  localparam int unsigned WORDS = 24;  // data words per width, each with every error pattern

  int unsigned seed;
  int unsigned errors[CASES];
  int unsigned checks[CASES];
  bit          done  [CASES];

  // Xorshift, so the words depend only on the seed and not on the simulator
  function automatic int unsigned next_random(inout int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  // One encoder and decoder pair per width. The decoder sees the codeword with
  // the bits of flip inverted.
  for (genvar g = 0; g < CASES; g++) begin : g_width
    localparam int unsigned DATA_W = WIDTHS[g];
    localparam int unsigned CHECK_W = secded_check_w(DATA_W);
    localparam int unsigned CODE_W = DATA_W + CHECK_W;

    logic [ DATA_W-1:0] data;
    logic [CHECK_W-1:0] check;
    logic [ CODE_W-1:0] flip;
    logic [ DATA_W-1:0] decoded;
    logic               error;
    logic               ce;
    logic               ue;

    cml_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .i_data (data),
        .o_check(check)
    );

    cml_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .i_data (data ^ flip[DATA_W-1:0]),
        .i_check(check ^ flip[CODE_W-1:DATA_W]),
        .o_data (decoded),
        .o_error(error),
        .o_ce   (ce),
        .o_ue   (ue)
    );

    task automatic expect_outcome(input string what, input bit want_ce, input bit want_ue);
      #1;
      checks[g]++;
      if (error !== (want_ce || want_ue) || ce !== want_ce || ue !== want_ue ||
          (!want_ue && decoded !== data)) begin
        errors[g]++;
        if (errors[g] <= 10) begin
          $display("width %0d, %s: data %h flip %h -> error %b ce %b ue %b data %h", DATA_W, what,
                   data, flip, error, ce, ue, decoded);
        end
      end
    endtask

    initial begin
      int unsigned state;
      int unsigned random_value;
      wait (seed != 0);
      state = seed ^ (32'h9e37_79b9 * (g + 1));
      for (int unsigned word = 0; word < WORDS; word++) begin
        // CORNER PATTERNS, THEN RANDOM WORDS
        case (word)
          0: data = '0;
          1: data = '1;
          2: data = DATA_W'({DATA_W{2'b01}});
          3: data = DATA_W'({DATA_W{2'b10}});
          default: begin
            for (int unsigned b = 0; b < DATA_W; b++) begin
              random_value = next_random(state);
              data[b] = random_value[16];
            end
          end
        endcase

        flip = '0;
        expect_outcome("clean", 1'b0, 1'b0);

        for (int unsigned i = 0; i < CODE_W; i++) begin
          flip = '0;
          flip[i] = 1'b1;
          expect_outcome("single", 1'b1, 1'b0);
        end

        for (int unsigned i = 0; i < CODE_W; i++) begin
          for (int unsigned j = i + 1; j < CODE_W; j++) begin
            flip = '0;
            flip[i] = 1'b1;
            flip[j] = 1'b1;
            expect_outcome("double", 1'b0, 1'b1);
          end
        end

        // POISON CODE
        flip = {CHECK_W'(POISON_FLIP), DATA_W'(0)};
        expect_outcome("poison", 1'b0, 1'b1);
      end
      done[g] = 1'b1;
    end
  end

  // VERDICT
  initial begin
    int unsigned total_errors;
    int unsigned total_checks;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (seed == 0) seed = 1;

    fork
      wait (done[0] && done[1] && done[2]);
      begin
        #10_000_000;
        $display("FAIL cml_secded_tb: watchdog expired");
        $fatal(1);
      end
    join_any
    disable fork;

    total_errors = 0;
    total_checks = 0;
    for (int unsigned g = 0; g < CASES; g++) begin
      $display("width %0d: %0d codewords checked, %0d wrong", WIDTHS[g], checks[g], errors[g]);
      total_errors += errors[g];
      total_checks += checks[g];
    end
    if (total_errors != 0 || total_checks == 0) begin
      $display("FAIL cml_secded_tb: %0d of %0d codewords decoded wrongly", total_errors,
               total_checks);
      $fatal(1);
    end
    $display("PASS cml_secded_tb");
    $finish;
  end

endmodule
