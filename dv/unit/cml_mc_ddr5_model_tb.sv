// Self-test of the DDR5 subchannel model, with DFI phases driven by hand.
module cml_mc_ddr5_model_tb;
  import cml_mc_pkg::*;

  localparam longint WATCHDOG = 400000;
  localparam int unsigned BURST_W = BURST_BEATS * DQ_W;
  localparam longint TAIL = 120;  // nCK run after the last planned phase of a case

  typedef logic [DFI_CA_W-1:0] ca_t;
  typedef logic [BURST_BEATS-1:0][DQ_W-1:0] burst_t;
  typedef logic [BURST_BEATS*DEVICE_W-1:0] pattern_t;

  // CLOCK, RESET, WATCHDOG
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
  end

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog expired");
  end

  task automatic fail(input string reason);
    $display("FAIL cml_mc_ddr5_model_tb: %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endtask

  // MODEL
  logic                              dfi_reset_n = 1'b0;
  logic [PHASES-1:0][  DFI_CA_W-1:0] dfi_address;
  logic [PHASES-1:0]                 dfi_cs_n;
  logic [PHASES-1:0]                 dfi_wrdata_en;
  logic [PHASES-1:0][DFI_DATA_W-1:0] dfi_wrdata;
  logic [PHASES-1:0]                 dfi_rddata_en;
  logic [PHASES-1:0][DFI_DATA_W-1:0] dfi_rddata;
  logic [PHASES-1:0]                 dfi_rddata_valid;
  logic                              dfi_init_start = 1'b0;
  logic                              dfi_init_complete;
  logic                              dfi_ctrlupd_req;
  logic                              dfi_ctrlupd_ack;
  logic                              dfi_phyupd_req;
  logic [       1:0]                 dfi_phyupd_type;
  logic                              dfi_phyupd_ack = 1'b0;
  logic [PHASES-1:0]                 dfi_alert_n;

  cml_mc_ddr5_model #(
      .SUBCH_ID(0)
  ) u_model (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_dfi_reset_n      (dfi_reset_n),
      .i_dfi_address      (dfi_address),
      .i_dfi_cs_n         (dfi_cs_n),
      .i_dfi_wrdata_en    (dfi_wrdata_en),
      .i_dfi_wrdata       (dfi_wrdata),
      .i_dfi_rddata_en    (dfi_rddata_en),
      .o_dfi_rddata       (dfi_rddata),
      .o_dfi_rddata_valid (dfi_rddata_valid),
      .i_dfi_init_start   (dfi_init_start),
      .o_dfi_init_complete(dfi_init_complete),
      .i_dfi_ctrlupd_req  (dfi_ctrlupd_req),
      .o_dfi_ctrlupd_ack  (dfi_ctrlupd_ack),
      .o_dfi_phyupd_req   (dfi_phyupd_req),
      .o_dfi_phyupd_type  (dfi_phyupd_type),
      .i_dfi_phyupd_ack   (dfi_phyupd_ack),
      .o_dfi_alert_n      (dfi_alert_n)
  );

  // PHASE PLAN
  // Every DFI phase of a case is planned by DRAM clock and driven at the falling edge before
  // the model samples it.
  ca_t                     plan_ca      [longint];
  bit                      plan_cs      [longint];
  bit                      plan_wren    [longint];
  logic   [DFI_DATA_W-1:0] plan_wrdata  [longint];
  bit                      plan_rden    [longint];
  bit                      plan_ctrlupd [longint];  // by cycle
  longint                  plan_end = 0;

  always @(negedge clk) begin
    dfi_ctrlupd_req <= plan_ctrlupd.exists(cycle);
    for (int phase = 0; phase < PHASES; phase++) begin
      longint at;
      at = cycle * PHASES + longint'(phase);
      dfi_cs_n[phase] <= !plan_cs.exists(at);
      dfi_address[phase] <= plan_ca.exists(at) ? plan_ca[at] : '1;
      dfi_wrdata_en[phase] <= plan_wren.exists(at);
      dfi_wrdata[phase] <= plan_wrdata.exists(at) ? plan_wrdata[at] : '0;
      dfi_rddata_en[phase] <= plan_rden.exists(at);
    end
  end

  // PHY UPDATE ACKNOWLEDGE
  // The acknowledge rises ack_delay cycles after the first cycle with the request high and
  // stays high ack_drop cycles into the first cycle with it low.
  int     ack_delay = 2;
  int     ack_drop = 1;
  bit     ack_on = 1;
  bit     req_seen = 0;
  longint req_rise = 0;
  longint req_fall = 0;

  always @(negedge clk) begin
    if (dfi_phyupd_req) begin
      if (!req_seen) req_rise = cycle;
      req_seen = 1;
      dfi_phyupd_ack <= dfi_phyupd_ack || (ack_on && cycle - req_rise >= longint'(ack_delay));
    end else begin
      if (req_seen) req_fall = cycle;
      req_seen = 0;
      dfi_phyupd_ack <= dfi_phyupd_ack && cycle - req_fall < longint'(ack_drop);
    end
  end

  // ALERT AND UPDATE MONITOR
  // Each is the cycle of the first edge seen in the case, or -1.
  longint       alert_fell;
  longint       alert_rose;
  longint       phyupd_ack_rose;
  longint       ctrlupd_ack_rose;
  logic   [1:0] phyupd_type_seen;
  bit           alert_was_low = 0;

  always @(posedge clk) begin
    if (dfi_alert_n != '0 && dfi_alert_n != '1) fail("dfi_alert_n phases differ");
    if (dfi_alert_n == '0 && !alert_was_low && alert_fell < 0) alert_fell = cycle;
    if (dfi_alert_n == '1 && alert_was_low && alert_rose < 0) alert_rose = cycle;
    alert_was_low = dfi_alert_n == '0;
    if (dfi_phyupd_ack && phyupd_ack_rose < 0) phyupd_ack_rose = cycle;
    if (dfi_ctrlupd_ack && ctrlupd_ack_rose < 0) ctrlupd_ack_rose = cycle;
    if (dfi_phyupd_req) phyupd_type_seen = dfi_phyupd_type;
  end

  // READ DATA
  logic   [DFI_DATA_W-1:0] got        [$];
  burst_t                  expected   [$];
  logic   [   BURST_W-1:0] ignore_mask[$];  // bits of each expected burst not compared

  always @(posedge clk) begin
    for (int phase = 0; phase < PHASES; phase++) begin
      if (dfi_rddata_valid[phase]) got.push_back(dfi_rddata[phase]);
    end
  end

  // TEST STATE
  mc_timing_t tm;
  int unsigned seed = 1;
  int unsigned legal_cases = 0;
  int unsigned caught = 0;
  string missed[$];
  string case_name;
  string case_rule;
  int unsigned rule_before;
  int unsigned errors_before;

  // CA WORDS
  // verilator lint_off UNUSEDSIGNAL
  function automatic ca_t first_word(input dram_cmd_e cmd, input dbank_t bank, input row_t row,
                                     input logic [7:0] mr_addr, input logic [7:0] op);
    ca_t ca;
    ca = '1;
    case (cmd)
      CMD_ACT: ca = {3'b000, bank, row[3:0], 2'b00};
      CMD_RD, CMD_RDA: ca = {3'b000, bank, 1'b1, 5'b11101};
      CMD_WR, CMD_WRA: ca = {3'b000, bank, 1'b1, 5'b01101};
      CMD_MRW: ca = {1'b1, mr_addr, 5'b00101};
      CMD_MRR: ca = {1'b1, mr_addr, 5'b10101};
      CMD_PRE: ca = {3'b000, bank, 1'b0, 5'b11011};
      CMD_PREAB: ca = {3'b000, 1'b0, 4'b1111, 1'b0, 5'b01011};
      CMD_REFAB: ca = {3'b000, 1'b0, 1'b1, 3'b111, 1'b0, 5'b10011};
      CMD_RFMAB: ca = {3'b000, 1'b0, 1'b0, 3'b111, 1'b0, 5'b10011};
      CMD_RFMSB: ca = {3'b000, 1'b1, 1'b0, 1'b1, bank[1:0], 1'b0, 5'b10011};
      CMD_MPC: ca = {1'b1, op, 5'b01111};
      default: ca = '1;
    endcase
    return ca;
  endfunction

  function automatic ca_t second_word(input dram_cmd_e cmd, input row_t row, input col_t col,
                                      input logic [7:0] op);
    ca_t ca;
    ca = '1;
    case (cmd)
      CMD_ACT: ca = {2'b00, row[15:4]};
      CMD_RD, CMD_WR: ca = {3'b011, 1'b1, 1'b1, col, 2'b00};
      CMD_RDA, CMD_WRA: ca = {3'b011, 1'b0, 1'b1, col, 2'b00};
      CMD_MRW: ca = {3'b011, 1'b0, 2'b11, op};
      CMD_MRR: ca = {3'b011, 11'd0};
      default: ca = '1;
    endcase
    return ca;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // PLANNING
  function automatic longint origin();
    return (cycle + 2) * PHASES;
  endfunction

  function automatic void note_end(input longint at);
    if (at > plan_end) plan_end = at;
  endfunction

  // Plan one command and, for reads and writes, its data phases. The last arguments break it.
  function automatic void put(
      input longint at, input dram_cmd_e cmd, input dbank_t bank = '0, input row_t row = '0,
      input col_t col = '0, input logic [7:0] mr_addr = '0, input logic [7:0] op = '0,
      input burst_t data = '0, input int data_shift = 0, input bit drop_enable = 0,
      input ca_t flip_first = '0, input ca_t flip_second = '0);
    plan_cs[at] = 1;
    plan_ca[at] = first_word(cmd, bank, row, mr_addr, op) ^ flip_first;
    if (cmd_two_clocks(cmd)) plan_ca[at+1] = second_word(cmd, row, col, op) ^ flip_second;
    note_end(at + 1);
    if (cmd inside {CMD_WR, CMD_WRA}) begin
      for (int i = 0; i < BURST_NCK; i++) begin
        longint phase_at;
        phase_at = at + longint'(tm.t_phy_wrlat) + longint'(i) + longint'(data_shift);
        if (!(drop_enable && i == BURST_NCK - 1)) plan_wren[phase_at] = 1;
        plan_wrdata[phase_at] = {data[2*i+1], data[2*i]};
        note_end(phase_at);
      end
    end
    if (cmd inside {CMD_RD, CMD_RDA, CMD_MRR}) begin
      for (int i = 0; i < BURST_NCK; i++) begin
        longint phase_at;
        phase_at = at + longint'(tm.t_rddata_en) + longint'(i) + longint'(data_shift);
        if (!(drop_enable && i == BURST_NCK - 1)) plan_rden[phase_at] = 1;
        note_end(phase_at);
      end
    end
  endfunction

  function automatic void expect_burst(input burst_t data, input logic [BURST_W-1:0] mask = '0);
    expected.push_back(data);
    ignore_mask.push_back(mask);
  endfunction

  function automatic burst_t random_burst();
    burst_t data;
    for (int beat = 0; beat < BURST_BEATS; beat++) data[beat] = DQ_W'({$urandom, $urandom});
    return data;
  endfunction

  function automatic void act_pre(input longint at, input dbank_t bank, input row_t row);
    put(at, CMD_ACT, bank, row);
    put(at + longint'(tm.t_ras), CMD_PRE, bank);
  endfunction

  // EXPECTED FAULTS
  function automatic burst_t with_symbol(input burst_t data, input int device, input int word,
                                         input logic [SYM_W-1:0] value);
    data[2*word][device*DEVICE_W+:DEVICE_W] ^= value[DEVICE_W-1:0];
    data[2*word+1][device*DEVICE_W+:DEVICE_W] ^= value[SYM_W-1:DEVICE_W];
    return data;
  endfunction

  function automatic burst_t with_stuck(input burst_t data, input int device,
                                        input logic [DEVICE_W-1:0] mask,
                                        input logic [DEVICE_W-1:0] value);
    for (int beat = 0; beat < BURST_BEATS; beat++) begin
      data[beat][device*DEVICE_W+:DEVICE_W] =
          (data[beat][device*DEVICE_W+:DEVICE_W] & ~mask) | (value & mask);
    end
    return data;
  endfunction

  function automatic burst_t with_flips(input burst_t data, input int device,
                                        input logic [BURST_BEATS-1:0] beat_mask,
                                        input pattern_t pattern);
    for (int beat = 0; beat < BURST_BEATS; beat++) begin
      if (beat_mask[beat])
        data[beat][device*DEVICE_W+:DEVICE_W] ^= pattern[beat*DEVICE_W+:DEVICE_W];
    end
    return data;
  endfunction

  function automatic logic [BURST_W-1:0] device_bits(input int device);
    logic [BURST_W-1:0] mask;
    mask = '0;
    for (int beat = 0; beat < BURST_BEATS; beat++) mask[beat*DQ_W+device*DEVICE_W+:DEVICE_W] = '1;
    return mask;
  endfunction

  // EXPECTED COUNTS
  task automatic expect_raa(input dbank_t bank, input int unsigned count);
    if (u_model.raa_count(bank) != count)
      fail($sformatf(
           "case %s: RAA of bank %0d is %0d, expected %0d",
           case_name,
           bank,
           u_model.raa_count(
               bank
           ),
           count
           ));
  endtask

  // The alert is low from alert_at, and the RFMab of cycle last_rfm raises it for the next one.
  task automatic expect_alert(input longint alert_at, input longint last_rfm,
                              input int unsigned count);
    if (alert_fell != alert_at || alert_rose != last_rfm + 1)
      fail($sformatf(
           "case %s: alert low from cycle %0d to %0d, expected %0d to %0d",
           case_name,
           alert_fell,
           alert_rose,
           alert_at,
           last_rfm + 1
           ));
    if (u_model.backoffs() != count || u_model.longest_backoff() != last_rfm - alert_at)
      fail($sformatf(
           "case %s: %0d back-offs, longest %0d cycles, expected %0d and %0d",
           case_name,
           u_model.backoffs(),
           u_model.longest_backoff(),
           count,
           last_rfm - alert_at
           ));
  endtask

  task automatic run_to(input longint at);
    while (cycle * PHASES <= at) @(posedge clk);
  endtask

  // CASES
  // Each case starts from a model reset and a DFI init, so cases share no bank or timing state.
  task automatic start_case(input string name, input string rule);
    plan_ca.delete();
    plan_cs.delete();
    plan_wren.delete();
    plan_wrdata.delete();
    plan_rden.delete();
    plan_ctrlupd.delete();
    plan_end = 0;
    got.delete();
    expected.delete();
    ignore_mask.delete();
    case_name = name;
    case_rule = rule;
    tm = TIMING_RESET;
    u_model.set_timing(tm);
    u_model.set_read_return(16, 0);
    u_model.set_quiet(rule != "");
    u_model.clear_faults();
    u_model.clear_counters();
    u_model.set_rfm(0);
    u_model.set_prac(0);
    u_model.set_phyupd_resp(PHYUPD_RESP_RESET);
    u_model.set_ctrlupd_delay(3);
    ack_delay = 2;
    ack_drop = 1;
    ack_on = 1;

    rst_n = 1'b0;
    dfi_reset_n = 1'b0;
    dfi_init_start = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    dfi_reset_n = 1'b1;
    dfi_init_start = 1'b1;
    while (!dfi_init_complete) @(posedge clk);
    @(posedge clk);
    got.delete();
    alert_fell = -1;
    alert_rose = -1;
    phyupd_ack_rose = -1;
    ctrlupd_ack_rose = -1;
    phyupd_type_seen = 2'b00;
    rule_before = rule != "" ? u_model.rule_errors(rule) : 0;
    errors_before = u_model.errors();
  endtask

  task automatic finish_case();
    run_to(plan_end + longint'(tm.t_rddata_en) + 64 + TAIL);
    if (case_rule == "") begin
      if (u_model.errors() != errors_before)
        fail($sformatf("legal case %s raised errors", case_name));
      if (got.size() != expected.size() * BURST_NCK)
        fail($sformatf(
             "case %s: %0d read data phases, expected %0d",
             case_name,
             got.size(),
             expected.size() * BURST_NCK
             ));
      foreach (expected[burst]) begin
        burst_t seen;
        for (int i = 0; i < BURST_NCK; i++) begin
          seen[2*i]   = got[burst*BURST_NCK+i][DQ_W-1:0];
          seen[2*i+1] = got[burst*BURST_NCK+i][2*DQ_W-1:DQ_W];
        end
        if (((seen ^ expected[burst]) & ~ignore_mask[burst]) != '0)
          fail($sformatf(
               "case %s: read burst %0d is %h, expected %h", case_name, burst, seen, expected[burst]
               ));
      end
      legal_cases++;
    end else if (u_model.rule_errors(case_rule) > rule_before) begin
      caught++;
    end else begin
      missed.push_back($sformatf("%s (%s)", case_name, case_rule));
    end
  endtask

  // LEGAL SEQUENCES
  task automatic legal_bounds();
    longint t;
    burst_t first;
    burst_t second;
    start_case("bounds", "");
    t = origin();
    first = random_burst();
    second = random_burst();

    // Four ACTs at tRRD, a fifth at tFAW, reads at tRCD and tCCD
    put(t + 0, CMD_ACT, 5'd0, 16'd5);
    put(t + 8, CMD_ACT, 5'd1, 16'd7);
    put(t + 16, CMD_ACT, 5'd4, 16'd6);
    put(t + 24, CMD_ACT, 5'd8, 16'd1);
    put(t + 26, CMD_RD, 5'd0, 16'd5, 7'd3);
    put(t + 32, CMD_ACT, 5'd12, 16'd2);
    put(t + 34, CMD_RD, 5'd1, 16'd7, 7'd0);
    put(t + 42, CMD_RD, 5'd4, 16'd6, 7'd1);
    expect_burst('0);
    expect_burst('0);
    expect_burst('0);

    // Writes at tRTW and tCCD_S_WR, tCCD_L_WR
    put(t + 56, CMD_WR, 5'd0, 16'd5, 7'd3, 8'd0, 8'd0, first);
    put(t + 64, CMD_WR, 5'd4, 16'd6, 7'd1, 8'd0, 8'd0, second);
    put(t + 88, CMD_WR, 5'd1, 16'd7, 7'd2, 8'd0, 8'd0, random_burst());

    // Reads at tWTR_S and tWTR_L, then RDA and WRA with the ACTs after them at the bound
    put(t + 124, CMD_RD, 5'd8, 16'd1, 7'd9);
    put(t + 136, CMD_RD, 5'd0, 16'd5, 7'd3);
    put(t + 148, CMD_PRE, 5'd0);
    put(t + 150, CMD_RDA, 5'd4, 16'd6, 7'd1);
    put(t + 164, CMD_WRA, 5'd8, 16'd1, 7'd9, 8'd0, 8'd0, random_burst());
    put(t + 168, CMD_PRE, 5'd1);
    put(t + 188, CMD_ACT, 5'd4, 16'd6);
    put(t + 200, CMD_PRE, 5'd12);
    put(t + 201, CMD_PRE, 5'd13);
    put(t + 270, CMD_ACT, 5'd8, 16'd1);
    expect_burst('0);
    expect_burst(first);
    expect_burst(second);

    // PREab at tRAS, REFab at tRP, a NOP inside tRFC, mode register commands at tRFC and tMRD
    put(t + 322, CMD_PREAB);
    put(t + 348, CMD_REFAB);
    put(t + 400, CMD_NOP);
    put(t + 820, CMD_MRW, '0, '0, '0, 8'd10, 8'h5A);
    put(t + 843, CMD_MPC, '0, '0, '0, 8'd0, 8'h81);
    put(t + 868, CMD_MRR, '0, '0, '0, 8'd10);
    expect_burst({{(BURST_W - 8) {1'b0}}, 8'h5A});

    // Two-clock commands in phase 3, the next command in the following phase 1
    put(t + 891, CMD_ACT, 5'd2, 16'd100);
    put(t + 899, CMD_ACT, 5'd16, 16'd200);
    put(t + 917, CMD_RD, 5'd2, 16'd100, 7'd127);
    put(t + 931, CMD_WR, 5'd16, 16'd200, 7'd64, 8'd0, 8'd0, first);
    put(t + 979, CMD_RD, 5'd16, 16'd200, 7'd64);
    expect_burst('0);
    expect_burst(first);

    // ACT to ACT of one bank at tRC, then PREab and RFMab
    put(t + 1003, CMD_ACT, 5'd24, 16'd3);
    put(t + 1055, CMD_PRE, 5'd24);
    put(t + 1081, CMD_ACT, 5'd24, 16'd4);
    put(t + 1133, CMD_PREAB);
    put(t + 1159, CMD_RFMAB);
    finish_case();
    if (u_model.mode_register(10) != 8'h5A) fail("MRW value not stored");
  endtask

  // Writes whose data lands after a later read of the same line was issued, with read data
  // spread over extra phases.
  task automatic legal_late_write_data();
    longint t;
    burst_t data[4];
    start_case("late write data", "");
    tm.t_phy_wrlat = 45;
    u_model.set_timing(tm);
    u_model.set_read_return(16, 40);
    t = origin();
    put(t, CMD_ACT, 5'd3, 16'd9);
    for (int i = 0; i < 4; i++) begin
      data[i] = random_burst();
      put(t + 26 + i * 80, CMD_WR, 5'd3, 16'd9, 7'(i), 8'd0, 8'd0, data[i]);
      put(t + 26 + i * 80 + 48, CMD_RD, 5'd3, 16'd9, 7'(i));
      expect_burst(data[i]);
    end
    finish_case();
  endtask

  // Stored data, flipped bits and a failed device
  task automatic legal_faults();
    longint t;
    burst_t data;
    burst_t flipped;
    logic [BURST_W-1:0] device_mask;
    logic [BURST_BEATS*DEVICE_W-1:0] pattern;
    start_case("faults", "");
    data = random_burst();
    u_model.poke(5'd20, 16'd300, 7'd5, data);
    if (u_model.peek(5'd20, 16'd300, 7'd5) != data) fail("peek does not return the poked burst");
    pattern = {$urandom, $urandom};
    u_model.flip_bits(5'd20, 16'd300, 7'd5, 3, 16'h0421, pattern);
    flipped = data;
    for (int beat = 0; beat < BURST_BEATS; beat++) begin
      if (beat inside {0, 5, 10}) flipped[beat][12+:4] ^= pattern[beat*4+:4];
    end
    device_mask = '0;
    for (int beat = 0; beat < BURST_BEATS; beat++) device_mask[beat*DQ_W+28+:4] = 4'hF;

    t = origin();
    put(t, CMD_ACT, 5'd20, 16'd300);
    put(t + 26, CMD_RD, 5'd20, 16'd300, 7'd5);
    expect_burst(flipped);
    run_to(t + 30);
    u_model.fail_device(7);
    put(t + 40, CMD_RD, 5'd20, 16'd300, 7'd5);
    expect_burst(flipped, device_mask);
    run_to(t + 44);
    u_model.clear_faults();
    put(t + 56, CMD_RD, 5'd20, 16'd300, 7'd5);
    expect_burst(flipped);
    finish_case();
  endtask

  // Refresh postponed to the limit, caught up and pulled in to the limit
  task automatic legal_refresh();
    longint t;
    start_case("refresh limits", "");
    tm.t_refi = 200;
    tm.t_rfc  = 50;
    u_model.set_timing(tm);
    t = origin();
    run_to(t - 5);
    u_model.enable_refresh_check();
    t = u_model.cycle_count * PHASES;
    for (int i = 0; i < 4; i++) put(t + 999 + i * 50, CMD_REFAB);
    for (int i = 0; i < 7; i++) put(t + 1250 + i * 50, CMD_REFAB);
    finish_case();
    if (u_model.max_owed() != 4)
      fail($sformatf("max owed refresh %0d, expected 4", u_model.max_owed()));
    if (u_model.refreshes() != 11) fail($sformatf("%0d REFab counted", u_model.refreshes()));
  endtask

  // Read-path faults on one line and on every line, cleared, and a rewrite under a fault
  task automatic legal_fault_injection();
    longint   t;
    longint   line_a;
    longint   line_b;
    burst_t   data_a;
    burst_t   data_b;
    burst_t   rewrite;
    pattern_t pattern;
    start_case("fault injection", "");
    data_a  = random_burst();
    data_b  = random_burst();
    rewrite = random_burst();
    pattern = {$urandom, $urandom};
    u_model.poke(5'd11, 16'd40, 7'd1, data_a);
    u_model.poke(5'd11, 16'd40, 7'd2, data_b);
    line_a = u_model.line_at(5'd11, 16'd40, 7'd1);
    line_b = u_model.line_at(5'd11, 16'd40, 7'd2);

    // Symbol error on line A only
    u_model.inject_symbol(3, 5, 8'hA5, line_a);
    t = origin();
    put(t, CMD_ACT, 5'd11, 16'd40);
    put(t + 26, CMD_RD, 5'd11, 16'd40, 7'd1);
    expect_burst(with_symbol(data_a, 3, 5, 8'hA5));
    put(t + 34, CMD_RD, 5'd11, 16'd40, 7'd2);
    expect_burst(data_b);
    run_to(t + 40);

    // Stuck bits on every line
    u_model.inject_stuck(9, 4'b1010, 4'b1000);
    put(t + 50, CMD_RD, 5'd11, 16'd40, 7'd1);
    expect_burst(with_stuck(with_symbol(data_a, 3, 5, 8'hA5), 9, 4'b1010, 4'b1000));
    put(t + 58, CMD_RD, 5'd11, 16'd40, 7'd2);
    expect_burst(with_stuck(data_b, 9, 4'b1010, 4'b1000));
    run_to(t + 64);

    // Line A cleared, a failed device on line B
    u_model.clear_faults_at(line_a);
    u_model.inject_failed_device(7, line_b);
    put(t + 74, CMD_RD, 5'd11, 16'd40, 7'd1);
    expect_burst(with_stuck(data_a, 9, 4'b1010, 4'b1000));
    put(t + 82, CMD_RD, 5'd11, 16'd40, 7'd2);
    expect_burst(with_stuck(data_b, 9, 4'b1010, 4'b1000), device_bits(7));
    run_to(t + 88);

    // A random symbol of device 2 on every line, flips on line A
    u_model.clear_faults();
    u_model.inject_symbol(2);
    u_model.inject_flip(0, 16'h8001, pattern, line_a);
    put(t + 98, CMD_RD, 5'd11, 16'd40, 7'd1);
    expect_burst(with_flips(data_a, 0, 16'h8001, pattern), device_bits(2));
    run_to(t + 102);

    // The rewrite reads back through the stuck bit, and the stored bursts stay as written
    u_model.clear_faults();
    u_model.inject_stuck(4, 4'b0001, 4'b0001, line_a);
    put(t + 112, CMD_WR, 5'd11, 16'd40, 7'd1, 8'd0, 8'd0, rewrite);
    put(t + 172, CMD_RD, 5'd11, 16'd40, 7'd1);
    expect_burst(with_stuck(rewrite, 4, 4'b0001, 4'b0001));
    finish_case();
    if (u_model.peek(5'd11, 16'd40, 7'd1) != rewrite) fail("a fault changed the stored line A");
    if (u_model.peek(5'd11, 16'd40, 7'd2) != data_b) fail("a fault changed the stored line B");
  endtask

  // RAA counts through ACT, RFMab, RFMsb and REFab, with both RFM windows met exactly
  task automatic legal_rfm();
    longint t;
    start_case("refresh management", "");
    tm.t_rfmab = 60;
    tm.t_rfmsb = 40;
    tm.t_rfc   = 50;
    u_model.set_timing(tm);
    u_model.set_rfm(1, 4, 6, 2);
    t = origin();

    // Six ACTs take bank 0 to RAAMMT, then RFMab
    for (int i = 0; i < 6; i++) act_pre(t + i * 78, 5'd0, 16'h1234);
    put(t + 470, CMD_RFMAB);
    put(t + 530, CMD_ACT, 5'd0, 16'h1234);
    put(t + 582, CMD_PRE, 5'd0);

    // RFMsb of bank address 0, an ACT to bank address 1 at once
    put(t + 608, CMD_RFMSB, 5'd0);
    put(t + 610, CMD_ACT, 5'd1, 16'h0042);
    put(t + 648, CMD_ACT, 5'd0, 16'h1234);

    put(t + 700, CMD_PREAB);
    put(t + 726, CMD_REFAB);

    run_to(t + 460);
    expect_raa(0, 6);
    expect_raa(4, 0);
    run_to(t + 600);
    expect_raa(0, 3);
    run_to(t + 690);
    expect_raa(0, 1);
    expect_raa(1, 1);
    finish_case();
    expect_raa(0, 0);
    expect_raa(1, 0);
    if (u_model.rfmab_commands() != 1 || u_model.rfmsb_commands() != 1)
      fail($sformatf(
           "%0d RFMab and %0d RFMsb counted", u_model.rfmab_commands(), u_model.rfmsb_commands()));
    if (u_model.row_acts(5'd0, 16'h1234) != 8)
      fail($sformatf("%0d ACTs of bank 0 row 1234 counted", u_model.row_acts(5'd0, 16'h1234)));
    if (u_model.max_raa() != 6) fail($sformatf("max RAA %0d, expected 6", u_model.max_raa()));

    start_case("RAA check off", "");
    u_model.set_rfm(0, 4, 6, 2);
    t = origin();
    for (int i = 0; i < 7; i++) act_pre(t + i * 78, 5'd0, 16'h0001);
    finish_case();
    expect_raa(0, 7);
  endtask

  // Alert from a row at the threshold, then a forced one that needs two RFMab
  task automatic legal_backoff();
    longint t;
    longint alert_at;
    start_case("back-off", "");
    tm.t_rfmab = 60;
    u_model.set_timing(tm);
    u_model.set_prac(1, 3, 60, 1);
    t = origin();
    act_pre(t, 5'd5, 16'd77);
    act_pre(t + 78, 5'd5, 16'd77);
    put(t + 156, CMD_ACT, 5'd5, 16'd77);
    alert_at = (t + 156) / PHASES + 1;

    // An ACT inside the window, the RFMab before the deadline, the row again after it
    put(t + 164, CMD_ACT, 5'd9, 16'd1);
    put(t + 208, CMD_PRE, 5'd5);
    put(t + 216, CMD_PRE, 5'd9);
    put(t + 242, CMD_RFMAB);
    put(t + 302, CMD_ACT, 5'd5, 16'd77);
    finish_case();
    expect_alert(alert_at, (t + 242) / PHASES, 1);

    start_case("forced back-off of two RFMab", "");
    tm.t_rfmab = 60;
    u_model.set_timing(tm);
    u_model.set_prac(1, 0, 80, 2);
    run_to(origin());
    @(negedge clk);
    u_model.force_alert();
    alert_at = cycle + 1;
    t = alert_at * PHASES;
    put(t + 8, CMD_ACT, 5'd0, 16'd1);
    put(t + 60, CMD_PRE, 5'd0);
    put(t + 90, CMD_RFMAB);
    put(t + 150, CMD_RFMAB);
    finish_case();
    expect_alert(alert_at, (t + 150) / PHASES, 1);
  endtask

  // PHY update at the response limit with refresh running, then controller updates
  task automatic legal_updates();
    longint t;
    longint start;
    start_case("PHY update at the response limit", "");
    tm.t_refi = 400;
    tm.t_rfc  = 50;
    u_model.set_timing(tm);
    u_model.set_phyupd_resp(20);
    ack_delay = 20;
    ack_drop = 4;
    t = origin();
    u_model.enable_refresh_check();
    put(t, CMD_ACT, 5'd3, 16'd9);
    put(t + 52, CMD_PRE, 5'd3);
    put(t + 80, CMD_REFAB);
    run_to(t + 132);
    @(negedge clk);
    start = cycle;
    u_model.start_phy_update(10, 2'b10);

    // Request from start + 1, acknowledge from start + 21, both low by start + 35
    put((start + 36) * PHASES, CMD_REFAB);
    put((start + 36) * PHASES + 50, CMD_ACT, 5'd3, 16'd9);
    finish_case();
    if (phyupd_ack_rose != start + 21)
      fail($sformatf("dfi_phyupd_ack rose in cycle %0d, expected %0d", phyupd_ack_rose, start + 21
           ));
    if (u_model.phy_updates() != 1 || u_model.worst_phyupd_ack() != 20)
      fail($sformatf(
           "%0d PHY updates, worst acknowledge %0d cycles",
           u_model.phy_updates(),
           u_model.worst_phyupd_ack()
           ));
    if (phyupd_type_seen != 2'b10) fail("dfi_phyupd_type not driven");
    if (u_model.max_owed() > 1) fail($sformatf("%0d REFab owed", u_model.max_owed()));

    start_case("controller update", "");
    u_model.set_ctrlupd_delay(5);
    start = origin() / PHASES + 2;
    for (int i = 0; i < 16; i++) plan_ctrlupd[start+i] = 1;
    put((start + 16) * PHASES, CMD_ACT, 5'd0, 16'd3);
    finish_case();
    if (ctrlupd_ack_rose != start + 5)
      fail($sformatf("dfi_ctrlupd_ack rose in cycle %0d, expected %0d", ctrlupd_ack_rose, start + 5
           ));
    if (u_model.ctrl_updates() != 1) fail("controller update not counted");

    start_case("controller update without acknowledge", "");
    u_model.set_ctrlupd_delay(-1);
    start = origin() / PHASES + 2;
    for (int i = 0; i < 16; i++) plan_ctrlupd[start+i] = 1;
    note_end((start + 16) * PHASES);
    finish_case();
    if (ctrlupd_ack_rose >= 0) fail("dfi_ctrlupd_ack rose with no delay set");
    if (u_model.ctrl_updates() != 1) fail("controller update not counted");
  endtask

  // Banks closed by RDA and WRA, taken up by PREab, REFab and updates at their precharge points,
  // and a DRAM reset after init
  task automatic legal_auto_precharge();
    longint t;
    longint start;
    start_case("auto-precharge points", "");
    t = origin();
    put(t, CMD_ACT, 5'd0, 16'd5);
    put(t + 8, CMD_ACT, 5'd4, 16'd6);
    put(t + 26, CMD_RDA, 5'd0, 16'd5, 7'd1);
    put(t + 40, CMD_WRA, 5'd4, 16'd6, 7'd2, 8'd0, 8'd0, random_burst());
    put(t + 60, CMD_PRE, 5'd0);
    put(t + 120, CMD_PREAB);
    put(t + 146, CMD_REFAB);
    expect_burst('0);
    finish_case();

    start_case("updates at the precharge points", "");
    t = origin();
    put(t, CMD_ACT, 5'd3, 16'd9);
    put(t + 26, CMD_WRA, 5'd3, 16'd9, 7'd4, 8'd0, 8'd0, random_burst());
    start = (t + 106 + PHASES - 1) / PHASES;
    for (int i = 0; i < 8; i++) plan_ctrlupd[start+i] = 1;
    t = (start + 8) * PHASES;
    put(t, CMD_ACT, 5'd5, 16'd2);
    put(t + 26, CMD_RDA, 5'd5, 16'd2, 7'd0);
    expect_burst('0);
    run_to(t + 48);
    @(negedge clk);
    start = cycle;
    u_model.start_phy_update(4);
    note_end((start + 20) * PHASES);
    finish_case();
    if (u_model.ctrl_updates() != 1 || u_model.phy_updates() != 1)
      fail($sformatf(
           "%0d controller and %0d PHY updates, expected one each",
           u_model.ctrl_updates(),
           u_model.phy_updates()
           ));

    start_case("DRAM reset after init", "");
    t = origin();
    put(t, CMD_MRW, '0, '0, '0, 8'd10, 8'h5A);
    run_to(t + 8);
    @(negedge clk);
    dfi_reset_n = 1'b0;
    repeat (6) @(negedge clk);
    if (!dfi_init_complete) fail("dfi_init_complete fell in a DRAM reset");
    dfi_reset_n = 1'b1;
    t = origin();
    put(t, CMD_MRR, '0, '0, '0, 8'd10);
    put(t + 23, CMD_MRW, '0, '0, '0, 8'h21, 8'hA5);
    expect_burst('0);
    finish_case();
    if (u_model.mode_register(8'h21) != 8'hA5) fail("MRW after a DRAM reset not stored");
  endtask

  task automatic legal_cases_run();
    legal_bounds();
    legal_late_write_data();
    legal_faults();
    legal_refresh();
    legal_fault_injection();
    legal_rfm();
    legal_backoff();
    legal_updates();
    legal_auto_precharge();
  endtask

  // BROKEN RULES
  // Each case breaks one rule by one clock, or once, and expects that rule's count to rise.
  task automatic broken_timing();
    longint t;

    start_case("ACT to ACT same bank", "tRC");
    tm.t_rc = 90;
    u_model.set_timing(tm);
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 52, CMD_PRE, 5'd0);
    put(t + 89, CMD_ACT, 5'd0);
    finish_case();

    start_case("ACT to ACT same group", "tRRD_L");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 7, CMD_ACT, 5'd1);
    finish_case();

    start_case("ACT to ACT other group", "tRRD_S");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 7, CMD_ACT, 5'd4);
    finish_case();

    start_case("fifth ACT", "tFAW");
    tm.t_faw = 40;
    u_model.set_timing(tm);
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 8, CMD_ACT, 5'd4);
    put(t + 16, CMD_ACT, 5'd8);
    put(t + 24, CMD_ACT, 5'd12);
    put(t + 39, CMD_ACT, 5'd16);
    finish_case();

    start_case("ACT to RD", "tRCD");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 25, CMD_RD, 5'd0);
    finish_case();

    start_case("ACT to PRE", "tRAS");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 51, CMD_PRE, 5'd0);
    finish_case();

    start_case("ACT to PREab", "tRAS");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 40, CMD_PREAB);
    finish_case();

    start_case("PRE to ACT", "tRP");
    tm.t_rc = 60;
    u_model.set_timing(tm);
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 52, CMD_PRE, 5'd0);
    put(t + 77, CMD_ACT, 5'd0);
    finish_case();

    start_case("RD to RD same group", "tCCD_L");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 8, CMD_ACT, 5'd1);
    put(t + 34, CMD_RD, 5'd0);
    put(t + 41, CMD_RD, 5'd1);
    finish_case();

    start_case("RD to RD other group", "tCCD_S");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 8, CMD_ACT, 5'd4);
    put(t + 34, CMD_RD, 5'd0);
    put(t + 41, CMD_RD, 5'd4);
    finish_case();

    start_case("WR to WR same group", "tCCD_L_WR");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 8, CMD_ACT, 5'd1);
    put(t + 34, CMD_WR, 5'd0);
    put(t + 65, CMD_WR, 5'd1);
    finish_case();

    start_case("WR to WR other group", "tCCD_S_WR");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 8, CMD_ACT, 5'd4);
    put(t + 34, CMD_WR, 5'd0);
    put(t + 41, CMD_WR, 5'd4);
    finish_case();

    start_case("RD to WR", "tRTW");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 8, CMD_ACT, 5'd4);
    put(t + 34, CMD_RD, 5'd0);
    put(t + 47, CMD_WR, 5'd4);
    finish_case();

    start_case("WR to RD same group", "tWTR_L");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 8, CMD_ACT, 5'd1);
    put(t + 34, CMD_WR, 5'd0);
    put(t + 81, CMD_RD, 5'd1);
    finish_case();

    start_case("WR to RD other group", "tWTR_S");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 8, CMD_ACT, 5'd4);
    put(t + 34, CMD_WR, 5'd0);
    put(t + 69, CMD_RD, 5'd4);
    finish_case();

    start_case("RD to PRE", "tRTP");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 60, CMD_RD, 5'd0);
    put(t + 71, CMD_PRE, 5'd0);
    finish_case();

    start_case("WR to PRE", "tWR");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 30, CMD_WR, 5'd0);
    put(t + 109, CMD_PRE, 5'd0);
    finish_case();

    start_case("RDA to ACT", "tRP");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 60, CMD_RDA, 5'd0);
    put(t + 97, CMD_ACT, 5'd0);
    finish_case();

    start_case("WRA to ACT", "tRP");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 30, CMD_WRA, 5'd0);
    put(t + 135, CMD_ACT, 5'd0);
    finish_case();

    start_case("PRE to REFab", "tRP");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 52, CMD_PRE, 5'd0);
    put(t + 77, CMD_REFAB);
    finish_case();

    start_case("REFab to ACT", "tRFC");
    t = origin();
    put(t, CMD_REFAB);
    put(t + 471, CMD_ACT, 5'd0);
    finish_case();

    start_case("MRW to MPC", "tMRD");
    t = origin();
    put(t, CMD_MRW, '0, '0, '0, 8'd3, 8'd1);
    put(t + 22, CMD_MPC);
    finish_case();

    start_case("MPC to MRW", "tMRD");
    t = origin();
    put(t, CMD_MPC);
    put(t + 22, CMD_MRW, '0, '0, '0, 8'd3, 8'd1);
    finish_case();

    start_case("MRR to PREab", "tMRR");
    t = origin();
    put(t, CMD_MRR, '0, '0, '0, 8'd3);
    put(t + 22, CMD_PREAB);
    finish_case();
  endtask

  task automatic broken_state();
    longint t;

    start_case("REFab with a bank open", "bank open");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 60, CMD_REFAB);
    finish_case();

    start_case("MRW with a bank open", "bank open");
    t = origin();
    put(t, CMD_ACT, 5'd7);
    put(t + 60, CMD_MRW, '0, '0, '0, 8'd3, 8'd1);
    finish_case();

    start_case("MPC right after PREab", "tRP");
    t = origin();
    put(t, CMD_ACT, 5'd7);
    put(t + 60, CMD_PREAB);
    put(t + 85, CMD_MPC);
    finish_case();

    start_case("RFMsb with a bank open", "bank open");
    t = origin();
    put(t, CMD_ACT, 5'd6);
    put(t + 60, CMD_RFMSB, 5'd2);
    finish_case();

    start_case("RD to a closed bank", "closed bank");
    t = origin();
    put(t, CMD_RD, 5'd0);
    finish_case();

    start_case("WR to a closed bank", "closed bank");
    t = origin();
    put(t, CMD_WR, 5'd9);
    finish_case();

    start_case("ACT to an open bank", "ACT open bank");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 100, CMD_ACT, 5'd0);
    finish_case();
  endtask

  task automatic broken_bus();
    longint t;

    start_case("command on the second clock", "second clock");
    t = origin();
    put(t + 3, CMD_ACT, 5'd0);
    put(t + 4, CMD_PRE, 5'd4);
    finish_case();

    start_case("RD on the second clock of an ACT", "second clock");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 39, CMD_ACT, 5'd4);
    put(t + 40, CMD_RD, 5'd0);
    finish_case();

    start_case("CA not high without a command", "idle CA");
    t = origin();
    plan_ca[t+2] = '0;
    note_end(t + 2);
    finish_case();

    start_case("RD without BL16", "encoding");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 30, CMD_RD, 5'd0, '0, '0, '0, '0, '0, 0, 0, 14'h0020);
    finish_case();

    start_case("partial WR", "encoding");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 30, CMD_WR, 5'd0, '0, '0, '0, '0, '0, 0, 0, '0, 14'h0800);
    finish_case();

    start_case("self refresh entry", "unsupported");
    t = origin();
    plan_cs[t] = 1;
    plan_ca[t] = 14'h3FF7;
    note_end(t);
    finish_case();

    start_case("write data one phase late", "wrdata_en");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 30, CMD_WR, 5'd0, '0, '0, '0, '0, '0, 1);
    finish_case();

    start_case("write data enable without a WR", "wrdata_en");
    t = origin();
    plan_wren[t+10] = 1;
    note_end(t + 10);
    finish_case();

    start_case("read enable missing", "rddata_en");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 30, CMD_RD, 5'd0, '0, '0, '0, '0, '0, 0, 1);
    finish_case();

    start_case("read enable without a RD", "rddata_en");
    t = origin();
    plan_rden[t+9] = 1;
    note_end(t + 9);
    finish_case();
  endtask

  task automatic broken_init_refresh();
    longint t;

    start_case("command before init complete", "init");
    rst_n = 1'b0;
    dfi_init_start = 1'b0;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    t = origin();
    put(t, CMD_ACT, 5'd0);
    finish_case();

    start_case("command in DRAM reset", "init");
    dfi_reset_n = 1'b0;
    t = origin();
    put(t, CMD_NOP);
    finish_case();
    dfi_reset_n = 1'b1;

    start_case("refresh owed past the limit", "refresh owed");
    tm.t_refi = 100;
    u_model.set_timing(tm);
    u_model.enable_refresh_check();
    t = origin();
    note_end(t + 520);
    finish_case();

    start_case("refresh pulled in past the limit", "refresh pulled in");
    tm.t_refi = 1000;
    tm.t_rfc  = 20;
    u_model.set_timing(tm);
    u_model.enable_refresh_check();
    t = origin();
    for (int i = 0; i < 5; i++) put(t + i * 20, CMD_REFAB);
    finish_case();
  endtask

  task automatic broken_rfm();
    longint t;

    start_case("ACT past RAAMMT", "RAAMMT");
    u_model.set_rfm(1, 4, 6, 2);
    t = origin();
    for (int i = 0; i < 7; i++) act_pre(t + i * 78, 5'd0, 16'd7);
    finish_case();

    start_case("RFMab with a bank open", "bank open");
    t = origin();
    put(t, CMD_ACT, 5'd3);
    put(t + 60, CMD_RFMAB);
    finish_case();

    start_case("ACT inside tRFMab", "tRFMab");
    tm.t_rfmab = 60;
    u_model.set_timing(tm);
    t = origin();
    put(t, CMD_RFMAB);
    put(t + 59, CMD_ACT, 5'd0);
    finish_case();

    start_case("ACT inside tRFMsb", "tRFMsb");
    tm.t_rfmsb = 40;
    u_model.set_timing(tm);
    t = origin();
    put(t, CMD_RFMSB, 5'd2);
    put(t + 39, CMD_ACT, 5'd6);
    finish_case();

    start_case("REFab inside tRFMsb", "tRFMsb");
    tm.t_rfmsb = 40;
    u_model.set_timing(tm);
    t = origin();
    put(t, CMD_RFMSB, 5'd2);
    put(t + 20, CMD_REFAB);
    finish_case();

    start_case("RFMsb inside tRP", "tRP");
    t = origin();
    put(t, CMD_ACT, 5'd2);
    put(t + 52, CMD_PRE, 5'd2);
    put(t + 77, CMD_RFMSB, 5'd2);
    finish_case();
  endtask

  task automatic broken_backoff();
    longint t;

    // The alert is seen from cycle t / 4 + 1, so the deadline is cycle t / 4 + 11
    start_case("ACT after the back-off deadline", "ACT in back-off");
    u_model.set_prac(1, 1, 10, 1);
    t = origin();
    put(t, CMD_ACT, 5'd0, 16'd5);
    put(t + 52, CMD_PRE, 5'd0);
    put(t + 78, CMD_ACT, 5'd0, 16'd5);
    finish_case();

    start_case("RFMab after the back-off deadline", "back-off deadline");
    tm.t_rfmab = 60;
    u_model.set_timing(tm);
    u_model.set_prac(1, 1, 10, 1);
    t = origin();
    put(t, CMD_ACT, 5'd0, 16'd5);
    put(t + 52, CMD_PRE, 5'd0);
    put(t + 78, CMD_RFMAB);
    finish_case();

    start_case("one RFMab of two", "back-off deadline");
    tm.t_rfmab = 60;
    u_model.set_timing(tm);
    u_model.set_prac(1, 1, 20, 2);
    t = origin();
    put(t, CMD_ACT, 5'd0, 16'd5);
    put(t + 52, CMD_PRE, 5'd0);
    put(t + 78, CMD_RFMAB);
    note_end(t + 120);
    finish_case();
  endtask

  task automatic broken_updates();
    longint t;
    longint start;

    start_case("late PHY update acknowledge", "phyupd response");
    u_model.set_phyupd_resp(20);
    ack_delay = 21;
    run_to(origin());
    @(negedge clk);
    start = cycle;
    u_model.start_phy_update(2);
    note_end((start + 40) * PHASES);
    finish_case();

    start_case("command during a PHY update", "update command");
    run_to(origin());
    @(negedge clk);
    start = cycle;
    u_model.start_phy_update(20);
    put((start + 10) * PHASES + 1, CMD_PRE, 5'd0);
    note_end((start + 40) * PHASES);
    finish_case();

    start_case("PHY update with a bank open", "update bank open");
    t = origin();
    put(t, CMD_ACT, 5'd4);
    run_to(t + 4);
    @(negedge clk);
    start = cycle;
    u_model.start_phy_update(4);
    note_end((start + 20) * PHASES);
    finish_case();

    start_case("PHY update acknowledge held", "phyupd ack held");
    ack_drop = 5;
    run_to(origin());
    @(negedge clk);
    start = cycle;
    u_model.start_phy_update(4);
    note_end((start + 30) * PHASES);
    finish_case();

    start_case("refresh owed during a PHY update", "refresh owed");
    tm.t_refi = 100;
    u_model.set_timing(tm);
    u_model.enable_refresh_check();
    run_to(origin());
    @(negedge clk);
    start = cycle;
    u_model.start_phy_update(200);
    note_end((start + 220) * PHASES);
    finish_case();

    start_case("command during a controller update", "update command");
    start = origin() / PHASES + 2;
    for (int i = 0; i < 10; i++) plan_ctrlupd[start+i] = 1;
    put((start + 5) * PHASES + 2, CMD_PRE, 5'd0);
    finish_case();

    start_case("controller update with a bank open", "update bank open");
    t = origin();
    put(t, CMD_ACT, 5'd4);
    start = t / PHASES + 3;
    for (int i = 0; i < 8; i++) plan_ctrlupd[start+i] = 1;
    note_end((start + 8) * PHASES);
    finish_case();
  endtask

  // A bank with its auto-precharge ahead is open for PRE, PREab, all-bank commands and updates
  task automatic broken_auto_precharge();
    longint t;
    longint start;

    start_case("PREab within tRAS of an RDA's ACT", "tRAS");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 26, CMD_RDA, 5'd0);
    put(t + 40, CMD_PREAB);
    finish_case();

    start_case("PREab within tRTP of an RDA", "tRTP");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 60, CMD_RDA, 5'd0);
    put(t + 66, CMD_PREAB);
    finish_case();

    start_case("PREab within tWR of a WRA", "tWR");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 30, CMD_WRA, 5'd0);
    put(t + 109, CMD_PREAB);
    finish_case();

    start_case("PRE within tRTP of an RDA", "tRTP");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 60, CMD_RDA, 5'd0);
    put(t + 71, CMD_PRE, 5'd0);
    finish_case();

    start_case("REFab before an RDA's precharge point", "bank open");
    t = origin();
    put(t, CMD_ACT, 5'd0);
    put(t + 26, CMD_RDA, 5'd0);
    put(t + 51, CMD_REFAB);
    finish_case();

    start_case("MRW before a WRA's precharge point", "bank open");
    t = origin();
    put(t, CMD_ACT, 5'd2);
    put(t + 30, CMD_WRA, 5'd2);
    put(t + 109, CMD_MRW, '0, '0, '0, 8'd3, 8'd1);
    finish_case();

    start_case("PHY update before a WRA's precharge point", "update bank open");
    t = origin();
    put(t, CMD_ACT, 5'd4);
    put(t + 26, CMD_WRA, 5'd4);
    run_to(t + 28);
    @(negedge clk);
    start = cycle;
    u_model.start_phy_update(4);
    note_end((start + 20) * PHASES);
    finish_case();

    start_case("controller update before an RDA's precharge point", "update bank open");
    tm.t_ras = 100;
    tm.t_rc  = 126;
    u_model.set_timing(tm);
    t = origin();
    put(t, CMD_ACT, 5'd4);
    put(t + 26, CMD_RDA, 5'd4);
    start = t / PHASES + 12;
    for (int i = 0; i < 6; i++) plan_ctrlupd[start+i] = 1;
    note_end((start + 6) * PHASES);
    finish_case();

    start_case("MRW in a DRAM reset after init", "init");
    @(negedge clk);
    dfi_reset_n = 1'b0;
    t = origin();
    put(t, CMD_MRW, '0, '0, '0, 8'h21, 8'h5A);
    finish_case();
    dfi_reset_n = 1'b1;
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    legal_cases_run();
    broken_timing();
    broken_state();
    broken_bus();
    broken_init_refresh();
    broken_rfm();
    broken_backoff();
    broken_updates();
    broken_auto_precharge();

    foreach (missed[i]) $display("FAIL cml_mc_ddr5_model_tb: rule not caught: %s", missed[i]);
    if (missed.size() != 0) $fatal(1);
    $display("PASS cml_mc_ddr5_model_tb: %0d legal cases, %0d broken rules caught", legal_cases,
             caught);
    $finish;
  end

endmodule
