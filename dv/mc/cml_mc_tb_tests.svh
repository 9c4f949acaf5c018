// Tasks and tests of the controller testbench, as class methods so each is compiled once.
class cml_mc_tb_runner;

  // STROBE PATTERNS
  localparam int STRB_FULL = 0;
  localparam int STRB_RANDOM = 1;
  localparam int STRB_NONE = 2;
  localparam int STRB_WORDS = 3;

  localparam int UNSUPPORTED_KINDS = 12;
  localparam int POLL_LIMIT = 2000;

  // SETTINGS OF THE NEXT BRING-UP
  mc_timing_t timing;
  int unsigned drain_high;
  int unsigned drain_low;
  int unsigned age_limit;
  bit refresh_enable;
  bit adaptive_page;
  int unsigned phy_latency;  // PHY read latency of the subchannel models, nCK
  longint normal_cycle;
  bit ras_config;  // the bring-up also writes the refresh management and update registers
  bit prac_enable;
  int unsigned raaimt;
  int unsigned raammt;
  int unsigned raa_ref_dec;
  int unsigned abo_window;
  int unsigned abo_rfms;
  int unsigned phyupd_resp;

  mc_addr_t pool[SUBCH][$];

  function new();
    defaults();
  endfunction

  function void defaults();
    timing = TIMING_RESET;
    drain_high = DRAIN_HIGH_RESET;
    drain_low = DRAIN_LOW_RESET;
    age_limit = AGE_LIMIT_RESET;
    refresh_enable = 1;
    adaptive_page = 1;
    phy_latency = 16;
    ras_config = 0;
    prac_enable = 0;
    raaimt = RAAIMT_RESET;
    raammt = RAAMMT_RESET;
    raa_ref_dec = RAA_REF_DEC_RESET;
    abo_window = ABO_WINDOW_RESET;
    abo_rfms = ABO_RFMS_RESET;
    phyupd_resp = PHYUPD_RESP_RESET;
  endfunction

  // SUBCHANNEL MODELS
  task dram_timing();
    u_dram0.set_timing(timing);
    u_dram1.set_timing(timing);
    u_dram0.set_read_return(phy_latency, 0);
    u_dram1.set_read_return(phy_latency, 0);
    if (ras_config) begin
      u_dram0.set_rfm(0, raaimt, raammt, raa_ref_dec);
      u_dram1.set_rfm(0, raaimt, raammt, raa_ref_dec);
      u_dram0.set_prac(prac_enable, 0, abo_window, abo_rfms);
      u_dram1.set_prac(prac_enable, 0, abo_window, abo_rfms);
      u_dram0.set_phyupd_resp(phyupd_resp);
      u_dram1.set_phyupd_resp(phyupd_resp);
    end
  endtask

  task dram_refresh_check(input bit on);
    if (on) begin
      u_dram0.enable_refresh_check();
      u_dram1.enable_refresh_check();
    end else begin
      u_dram0.disable_refresh_check();
      u_dram1.disable_refresh_check();
    end
  endtask

  // The pattern holds four bits per DRAM beat, so it reaches every word of the burst.
  task dram_flip(input int s, input mc_addr_t addr, input int device, input logic [63:0] pattern);
    dbank_t bank;
    row_t   row;
    col_t   col;
    bank = model.map.bank_id(addr) [DBANK_W-1:0];
    row  = model.map.row_of(addr);
    col  = model.map.col_of(addr);
    if (s == 0) u_dram0.flip_bits(bank, row, col, device, '1, pattern);
    else u_dram1.flip_bits(bank, row, col, device, '1, pattern);
  endtask

  task dram_fail_device(input int s, input int device);
    if (s == 0) u_dram0.fail_device(device);
    else u_dram1.fail_device(device);
  endtask

  function int dram_errors(input int s);
    if (s == 0) return u_dram0.errors();
    return u_dram1.errors();
  endfunction

  // APB
  task apb_write(input logic [11:0] addr, input logic [31:0] data, input bit expect_err = 0);
    logic [31:0] rdata;
    bit err;
    u_apb.access(1, addr, data, rdata, err);
    if (err != expect_err) begin
      tb_fail($sformatf(
              "APB write %03h = %08h: PSLVERR %0d, expected %0d", addr, data, err, expect_err));
    end
  endtask

  task apb_read(input logic [11:0] addr, output logic [31:0] data, input bit expect_err = 0);
    bit err;
    u_apb.access(0, addr, '0, data, err);
    if (err != expect_err) begin
      tb_fail($sformatf("APB read %03h: PSLVERR %0d, expected %0d", addr, err, expect_err));
    end
  endtask

  task apb_expect(input logic [11:0] addr, input logic [31:0] mask, input logic [31:0] value,
                  input string what);
    logic [31:0] data;
    apb_read(addr, data);
    if ((data & mask) !== (value & mask)) begin
      tb_fail($sformatf(
              "%s: register %03h reads %08h, expected %08h under mask %08h",
              what,
              addr,
              data,
              value,
              mask
              ));
    end
  endtask

  task poll(input logic [11:0] addr, input logic [31:0] mask, input logic [31:0] value,
            input string what, input int limit = POLL_LIMIT);
    logic [31:0] data;
    for (int i = 0; i < limit; i++) begin
      apb_read(addr, data);
      if ((data & mask) == value) return;
    end
    tb_fail($sformatf("%s: register %03h still %08h after %0d reads", what, addr, data, limit));
  endtask

  // SOFTWARE COMMANDS
  task sw_command(input int s, input int unsigned cmd, input logic [7:0] mr_addr,
                  input logic [7:0] op);
    logic [31:0] word;
    word = (32'(s) << 24) | (32'(cmd) << 16) | (32'(mr_addr) << 8) | 32'(op);
    apb_write(REG_SW_CMD, word);
    poll(REG_SW_STATUS, 32'(1) << s, 0, $sformatf("software command %0d on subchannel %0d", cmd, s
         ));
    apb_expect(REG_IRQ_STATUS, 32'(1) << s, 32'(1) << s, "sw_done after a software command");
    apb_write(REG_IRQ_STATUS, 32'(1) << s);
  endtask

  task mode_register_read(input int s, input logic [7:0] mr_addr, output logic [7:0] value);
    logic [31:0] data;
    sw_command(s, SW_MRR, mr_addr, 0);
    poll(REG_MRR_DATA + 12'(4 * s), 32'h8000_0000, 32'h8000_0000, "MRR data valid");
    apb_read(REG_MRR_DATA + 12'(4 * s), data);
    value = data[7:0];
  endtask

  // RESET AND BRING-UP
  task reset_controller(input int cycles = 8);
    @(negedge clk);
    process_events();
    rst_n = 1'b0;
    host_allowed = 0;
    dram_refresh_check(0);
    u_axi0.reset_drop();
    u_axi1.reset_drop();
    model.forget();
    repeat (cycles) @(negedge clk);
    monitor_reset();
    rst_n = 1'b1;
  endtask

  function logic [31:0] ctrl_word(input bit normal);
    return (normal ? CTRL_NORMAL : 0) | (refresh_enable ? CTRL_REFRESH : 0) |
        (adaptive_page ? CTRL_ADAPTIVE : 0);
  endfunction

  task configure();
    for (int i = 0; i < 6; i++) apb_write(REG_TIMING0 + 12'(4 * i), timing_word(timing, i));
    apb_write(REG_REFRESH, timing_word(timing, 6));
    apb_write(REG_DRAIN, (32'(drain_low) << 8) | 32'(drain_high));
    apb_write(REG_AGE_LIMIT, 32'(age_limit));
    apb_write(REG_CTRL, ctrl_word(0));
    if (ras_config) begin
      apb_write(REG_TIMING_RFM, timing_word(timing, 7));
      apb_write(REG_RAA, (32'(raa_ref_dec) << 24) | (32'(raammt) << 8) | 32'(raaimt));
      apb_write(REG_ABO, 32'(abo_window));
      apb_write(REG_RFM_CTRL, (32'(abo_rfms) << 4) | (32'(prac_enable) << 2));
      apb_write(REG_PHYUPD_RESP, 32'(phyupd_resp));
    end
    timing_now = timing;
    age_limit_now = age_limit;
    dram_timing();
  endtask

  task dfi_init();
    apb_write(REG_DFI_CTRL, 32'h1);
    apb_write(REG_DFI_CTRL, 32'h3);
    poll(REG_STATUS, 32'h30, 32'h30, "DFI init complete");
  endtask

  // Mode registers as a DDR5-3200 part wants them: CL 26 and BL16 in MR0, then ZQ calibration.
  task init_commands();
    for (int s = 0; s < SUBCH; s++) begin
      sw_command(s, SW_PREAB, 0, 0);
      sw_command(s, SW_MRW, 8'd0, 8'h08);
      sw_command(s, SW_MRW, 8'd8, 8'h08);
      sw_command(s, SW_MPC, 0, 8'h05);  // ZQCal start
      sw_command(s, SW_MPC, 0, 8'h04);  // ZQCal latch
    end
  endtask

  task enter_normal();
    apb_write(REG_CTRL, ctrl_word(1));
    host_allowed = 1;
    poll(REG_STATUS, 32'h1, 32'h1, "normal mode");
    normal_cycle = cycle_count;
    if (refresh_enable) dram_refresh_check(1);
  endtask

  task bring_up();
    reset_controller();
    configure();
    dfi_init();
    init_commands();
    enter_normal();
  endtask

  // ADDRESSES
  function mc_addr_t line_addr(input int port, input int bank, input int row, input int col);
    bank_id_t id;
    id = {channel, 1'(port), 5'(bank)};
    return model.map.encode(id, row_t'(row), col_t'(col));
  endfunction

  function int bank_of(input mc_addr_t addr);
    return int'(model.map.bank_id(addr) [DBANK_W-1:0]);
  endfunction

  // k-th of n banks, spread over the bank groups
  function int spread_bank(input int k);
    return (k * 13) % DBANKS;
  endfunction

  function void make_pool(input int port, input int count, input int banks, input int rows);
    pool[port].delete();
    for (int i = 0; i < count; i++) begin
      pool[port].push_back(line_addr(
                           port, spread_bank(i % banks), (i / banks) % rows, $urandom_range(127)));
    end
  endfunction

  function mc_addr_t pool_line(input int port);
    return pool[port][$urandom_range(pool[port].size()-1)];
  endfunction

  // TRANSACTIONS
  function cml_mc_txn read_txn(input mc_addr_t addr, input int len = 1,
                               input logic [1:0] burst = MC_BURST_INCR, input mc_id_t id = 0);
    cml_mc_txn t;
    t = new();
    t.is_write = 0;
    t.id = id;
    t.addr = addr;
    t.len = MC_LEN_W'(len);
    t.burst = burst;
    return t;
  endfunction

  function logic [MC_STRB_W-1:0] strobe(input int kind);
    logic [MC_STRB_W-1:0] mask;
    case (kind)
      STRB_FULL: mask = '1;
      STRB_NONE: mask = '0;
      STRB_WORDS: begin
        mask = '0;
        for (int w = 0; w < MC_WORDS_PER_BEAT; w++) begin
          if ($urandom_range(1) == 1) mask[WORD_BYTES*w+:WORD_BYTES] = '1;
        end
      end
      default:   mask = {$urandom(), $urandom()} >> 32;
    endcase
    return mask;
  endfunction

  // Poison goes only on fully strobed words, where the specification fixes the outcome.
  function void fill_beats(input cml_mc_txn t, input int kind, input int poison_pct = 0);
    logic [MC_STRB_W-1:0] mask;
    beat_flags_t user;
    int beats;
    beats = int'(t.len) + 1;
    t.wdata.delete();
    t.wstrb.delete();
    t.wuser.delete();
    for (int i = 0; i < beats; i++) begin
      mask = strobe(kind);
      if (i == 0 && t.burst == MC_BURST_INCR) mask &= ~((MC_STRB_W'(1) << t.addr[4:0]) - 1);
      user = '0;
      for (int w = 0; w < MC_WORDS_PER_BEAT; w++) begin
        if (&mask[WORD_BYTES*w+:WORD_BYTES] && $urandom_range(99) < poison_pct) user[w] = 1'b1;
      end
      t.wdata.push_back(rand_beat());
      t.wstrb.push_back(mask);
      t.wuser.push_back(user);
    end
  endfunction

  function cml_mc_txn write_txn(input mc_addr_t addr, input int len = 1,
                                input logic [1:0] burst = MC_BURST_INCR, input mc_id_t id = 0,
                                input int kind = STRB_FULL, input int poison_pct = 0);
    cml_mc_txn t;
    t = read_txn(addr, len, burst, id);
    t.is_write = 1;
    fill_beats(t, kind, poison_pct);
    return t;
  endfunction

  // Supported shape at a line: full line INCR, WRAP from either half, one beat, unaligned INCR
  function cml_mc_txn random_shape(input mc_addr_t line, input bit write, input mc_id_t id,
                                   input int full_pct = 70, input int poison_pct = 0);
    cml_mc_txn t;
    int kind;
    t = read_txn(line, 1, MC_BURST_INCR, id);
    case ($urandom_range(
        5
    ))
      0, 1: ;
      2: begin
        t.burst   = MC_BURST_WRAP;
        t.addr[5] = 1'($urandom());
      end
      3: begin
        t.len = 0;
        t.addr[5] = 1'($urandom());
      end
      4: t.addr[4:0] = 5'($urandom());
      default: begin
        t.len = 0;
        t.addr[5:0] = 6'($urandom());
      end
    endcase
    if (write) begin
      t.is_write = 1;
      if ($urandom_range(99) < full_pct) kind = STRB_FULL;
      else if ($urandom_range(9) == 0) kind = STRB_NONE;
      else if ($urandom_range(1) == 0) kind = STRB_WORDS;
      else kind = STRB_RANDOM;
      fill_beats(t, kind, poison_pct);
    end
    return t;
  endfunction

  function void make_unsupported(input cml_mc_txn t, input int kind);
    t.addr[5:0] = '0;
    t.size = MC_SIZE_32B;
    t.burst = MC_BURST_INCR;
    case (kind)
      0: begin
        t.size = 3'd4;
        t.len  = 0;
      end
      1: begin
        t.size = 3'd3;
        t.len  = 1;
      end
      2: begin
        t.size = 3'd6;
        t.len  = 0;
      end
      3: begin
        t.burst = MC_BURST_FIXED;
        t.len   = 0;
      end
      4: begin
        t.burst = 2'd3;
        t.len   = 1;
      end
      5: t.len = 2;
      6: t.len = 3;
      7: t.len = 15;
      8: begin
        t.burst = MC_BURST_WRAP;
        t.len   = 0;
      end
      9: begin
        t.burst = MC_BURST_WRAP;
        t.len = 1;
        t.addr[4:0] = 5'd8;
      end
      10: begin
        t.burst = MC_BURST_WRAP;
        t.len   = 3;
      end
      default: begin
        t.len = 1;
        t.addr[5] = 1'b1;
      end
    endcase
  endfunction

  // Rejected request: kind 0 to 11 an unsupported shape, 12 a high address bit, 13 another
  // channel, 14 the other subchannel
  function cml_mc_txn error_txn(input int port, input bit write, input int kind, input mc_id_t id);
    cml_mc_txn t;
    bank_id_t  bank;
    mc_addr_t  line;
    line = line_addr(port, $urandom_range(DBANKS - 1), $urandom_range(1023), $urandom_range(127));
    t = read_txn(line, 1, MC_BURST_INCR, id);
    if (kind < UNSUPPORTED_KINDS) begin
      make_unsupported(t, kind);
    end else if (kind == 12) begin
      t.addr[MAP_TOP_LSB+$urandom_range(MAP_TOP_MSB-MAP_TOP_LSB)] = 1'b1;
    end else begin
      bank = model.map.bank_id(line);
      if (kind == 13) bank[7:6] = bank[7:6] + CHANNEL_W'($urandom_range(1, 3));
      else bank[5] = ~bank[5];
      t.addr = model.map.encode(bank, model.map.row_of(line), model.map.col_of(line));
    end
    if (write) begin
      t.is_write = 1;
      fill_beats(t, STRB_FULL);
    end
    return t;
  endfunction

  function void push(input int port, input cml_mc_txn t);
    t.port = port;
    model.queued(t);
    if (port == 0) u_axi0.push(t);
    else u_axi1.push(t);
  endfunction

  function int unsigned port_pending(input int port);
    if (port == 0) return u_axi0.pending();
    return u_axi1.pending();
  endfunction

  function int unsigned port_reads(input int port);
    if (port == 0) return u_axi0.reads_pending();
    return u_axi1.reads_pending();
  endfunction

  function int unsigned port_writes(input int port);
    if (port == 0) return u_axi0.writes_pending();
    return u_axi1.writes_pending();
  endfunction

  task issue(input int port, input cml_mc_txn t, input int unsigned max_pending = 64);
    while (port_pending(port) >= max_pending) @(posedge clk);
    push(port, t);
  endtask

  // Paces a read stream on the reads alone, so queued writes do not hold it back
  task issue_read(input int port, input cml_mc_txn t, input int unsigned max_reads = 40);
    while (port_reads(port) >= max_reads) @(posedge clk);
    push(port, t);
  endtask

  task wait_done(input cml_mc_txn t, input longint limit = 100000);
    longint start;
    start = cycle_count;
    while (!t.checked) begin
      @(posedge clk);
      if (cycle_count - start > limit) tb_fail($sformatf("%s never completed", t.describe()));
    end
  endtask

  task wait_idle(input longint limit = 400000);
    longint start;
    start = cycle_count;
    while (u_axi0.pending() + u_axi1.pending() > 0) begin
      @(posedge clk);
      if (cycle_count - start > limit) begin
        tb_fail($sformatf(
                "ports not idle after %0d cycles: %0d and %0d pending",
                limit,
                u_axi0.pending(),
                u_axi1.pending()
                ));
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // Full-line writes to every line of the pool, so later reads have known data
  task preload(input int port, input int poison_pct = 0);
    foreach (pool[port][i]) begin
      issue(port, write_txn(
            pool[port][i], 1, MC_BURST_INCR, mc_id_t'($urandom()), STRB_FULL, poison_pct), 48);
    end
  endtask

  // DFI LOG QUERIES
  function bit same_line(input dfi_event_t e, input mc_addr_t addr);
    return e.bank == dbank_t'(bank_of(addr)) && e.row == model.map.row_of(addr) &&
        e.col == model.map.col_of(addr);
  endfunction

  function longint first_command(input int s, input dram_cmd_e cmd_a, input dram_cmd_e cmd_b,
                                 input mc_addr_t addr, input longint from);
    foreach (dfi_log[s][i]) begin
      if (dfi_log[s][i].cycle >= from && (dfi_log[s][i].cmd == cmd_a || dfi_log[s][i].cmd == cmd_b) &&
          same_line(
              dfi_log[s][i], addr
          )) begin
        return dfi_log[s][i].cycle;
      end
    end
    return -1;
  endfunction

  function int count_commands(input int s, input dram_cmd_e cmd_a, input dram_cmd_e cmd_b,
                              input mc_addr_t addr, input longint from, input longint to);
    int count;
    count = 0;
    foreach (dfi_log[s][i]) begin
      if (dfi_log[s][i].cycle >= from && dfi_log[s][i].cycle <= to &&
          (dfi_log[s][i].cmd == cmd_a || dfi_log[s][i].cmd == cmd_b) && same_line(
              dfi_log[s][i], addr
          )) begin
        count++;
      end
    end
    return count;
  endfunction

  // Writes below the drain mark issue only once no read waits, so the write queue can still
  // hold writes when the ports are idle. The scheduler may first catch up on four postponed
  // refreshes, and a full queue of writes to one bank takes a row cycle each, so the end of
  // test waits 2,000 cycles and then until no WR has been seen on either DFI for 1,000.
  task wait_writes_issued(input longint limit = 100000);
    longint start;
    longint last;
    start = cycle_count;
    repeat (2000) @(posedge clk);
    forever begin
      last = -1;
      for (int s = 0; s < SUBCH; s++) begin
        for (int b = 0; b < DBANKS; b++) if (last_wr_cycle[s][b] > last) last = last_wr_cycle[s][b];
      end
      if (cycle_count - last > 1000) break;
      if (cycle_count - start > limit) begin
        tb_fail($sformatf("write commands still issuing %0d cycles after the ports went idle",
                          limit));
      end
      @(posedge clk);
    end
  endtask

  // END OF TEST
  task finish();
    wait_idle();
    repeat (400) @(posedge clk);
    wait_writes_issued();
    for (int s = 0; s < SUBCH; s++) begin
      if (dram_errors(s) != 0) begin
        tb_fail($sformatf("subchannel model %0d counted %0d rule violations", s, dram_errors(s)));
      end
    end
    if (clear_check) check_clears();
    if (u_axi0.aborted + u_axi1.aborted > 0) begin
      tb_note($sformatf("%0d requests dropped by reset", u_axi0.aborted + u_axi1.aborted));
    end
  endtask

  // INITIALIZATION AND REGISTERS
  task test_init_sequence();
    logic [31:0] data;
    logic [7:0] value;
    cml_mc_txn probe_read;
    cml_mc_txn probe_write;
    cml_mc_txn t;
    mc_addr_t line;
    reset_controller();

    // Reset values
    apb_expect(REG_ID, '1, {16'h4D43, 4'd1, 4'd0, 6'd0, channel}, "ID");
    apb_expect(REG_CTRL, '1, 32'h6, "CTRL reset");
    apb_expect(REG_STATUS, '1, 32'h0, "STATUS reset");
    apb_expect(REG_DFI_CTRL, '1, 32'h0, "DFI_CTRL reset");
    apb_expect(REG_DRAIN, '1, 32'h0000_0828, "DRAIN reset");
    apb_expect(REG_AGE_LIMIT, '1, 32'h0000_0200, "AGE_LIMIT reset");
    apb_expect(REG_SW_STATUS, '1, 32'h0, "SW_STATUS reset");
    apb_expect(REG_MAP_STATUS, '1, 32'h0, "MAP_STATUS reset");
    apb_expect(REG_TIMING0, '1, 32'h1A1A_181A, "TIMING0 reset");
    apb_expect(REG_TIMING1, '1, 32'h0808_4E34, "TIMING1 reset");
    apb_expect(REG_TIMING2, '1, 32'h0808_0820, "TIMING2 reset");
    apb_expect(REG_TIMING3, '1, 32'h0E10_0420, "TIMING3 reset");
    apb_expect(REG_TIMING4, '1, 32'h1717_300C, "TIMING4 reset");
    apb_expect(REG_TIMING5, '1, 32'h0000_1A18, "TIMING5 reset");
    apb_expect(REG_REFRESH, '1, 32'h01D8_1860, "REFRESH reset");
    for (int n = 0; n < MAP_BITS; n++) begin
      apb_expect(REG_MAP_MASK_LO + 12'(8 * n), '1, 32'h0008_0800 << n, "MAP_MASK_LO reset");
      apb_expect(REG_MAP_MASK_HI + 12'(8 * n), '1, 32'h0, "MAP_MASK_HI reset");
    end
    for (int s = 0; s < SUBCH; s++) apb_expect(REG_MRR_DATA + 12'(4 * s), '1, 0, "MRR_DATA reset");
    apb_expect(REG_MARK_THRESHOLD, '1, 32'h0000_0040, "MARK_THRESHOLD reset");
    apb_expect(REG_RFM_CTRL, '1, 32'h0000_0010, "RFM_CTRL reset");
    apb_expect(REG_RAA, '1, 32'h2000_6020, "RAA reset");
    apb_expect(REG_ABO, '1, 32'h0000_0048, "ABO reset");
    apb_expect(REG_TIMING_RFM, '1, 32'h00D0_01D8, "TIMING_RFM reset");
    apb_expect(REG_DFI_UPDATE, '1, 32'h0000_1000, "DFI_UPDATE reset");
    apb_expect(REG_CTRLUPD_INTERVAL, '1, 32'h0006_1A80, "CTRLUPD_INTERVAL reset");
    apb_expect(REG_PHYUPD_RESP, '1, 32'h0000_0200, "PHYUPD_RESP reset");
    apb_expect(REG_SCRUB_INTERVAL, '1, 32'h0000_1000, "SCRUB_INTERVAL reset");
    for (int s = 0; s < SUBCH; s++) apb_expect(REG_MARK + 12'(4 * s), '1, 0, "MARK reset");
    apb_read(12'h034, data, 1);
    apb_write(12'h208, 32'h1, 1);
    apb_read(12'h3FC, data, 1);

    // Host requests wait in init mode
    line = line_addr(0, 5, 17, 3);
    probe_write = write_txn(line, 1, MC_BURST_INCR, 9'h1A5);
    probe_read = read_txn(line, 1, MC_BURST_INCR, 9'h0C3);
    push(0, probe_write);
    push(0, probe_read);
    configure();
    if (dfi_reset_n !== 2'b00) tb_fail("o_dfi_reset_n high before DFI_CTRL set it");
    apb_write(REG_DFI_CTRL, 32'h1);
    repeat (2) @(posedge clk);
    if (dfi_reset_n !== 2'b11) tb_fail("o_dfi_reset_n did not follow DFI_CTRL.dfi_reset_n");
    if (dfi_init_start !== 2'b00) tb_fail("o_dfi_init_start high before init_start");
    apb_write(REG_DFI_CTRL, 32'h3);
    repeat (2) @(posedge clk);
    if (dfi_init_start !== 2'b11) tb_fail("o_dfi_init_start did not follow init_start");
    poll(REG_STATUS, 32'h30, 32'h30, "DFI init complete");
    apb_expect(REG_STATUS, 32'h1, 32'h0, "normal mode before CTRL.normal");

    // Software commands, the refused codes and a busy slot
    apb_write(REG_IRQ_ENABLE, 32'h3);
    apb_write(REG_SW_CMD, 32'h0006_0000, 1);
    apb_write(REG_SW_CMD, 32'h0107_0000, 1);
    init_commands();
    for (int s = 0; s < SUBCH; s++) begin
      sw_command(s, SW_MRW, 8'd2, 8'h00);
      sw_command(s, SW_NOP, 0, 0);
      sw_command(s, SW_MRW, 8'd10, 8'h2D + 8'(s));
      mode_register_read(s, 8'd10, value);
      if (value != 8'h2D + 8'(s)) begin
        tb_fail($sformatf(
                "MRR of MR10 on subchannel %0d returned %02h, written %02h", s, value, 8'h2D + 8'(s)
                ));
      end
      mode_register_read(s, 8'd0, value);
      if (value != 8'h08)
        tb_fail($sformatf("MRR of MR0 on subchannel %0d returned %02h", s, value));
      sw_command(s, SW_REFAB, 0, 0);
    end
    repeat (2) @(posedge clk);
    if (irq) tb_fail("o_irq high with every enabled status bit cleared");
    for (int s = 0; s < SUBCH; s++) begin
      if (cmd_count[s][CMD_MRW] < 4 || cmd_count[s][CMD_MRR] < 2 || cmd_count[s][CMD_MPC] < 2 ||
          cmd_count[s][CMD_PREAB] < 1 || cmd_count[s][CMD_REFAB] < 1) begin
        tb_fail($sformatf(
                "subchannel %0d DFI saw MRW %0d MRR %0d MPC %0d PREab %0d REFab %0d",
                s,
                cmd_count[s][CMD_MRW],
                cmd_count[s][CMD_MRR],
                cmd_count[s][CMD_MPC],
                cmd_count[s][CMD_PREAB],
                cmd_count[s][CMD_REFAB]
                ));
      end
    end
    if (probe_write.addr_done || probe_read.addr_done) tb_fail("host request taken in init mode");

    // Normal mode takes the waiting requests
    enter_normal();
    wait_done(probe_write);
    wait_done(probe_read);
    t = read_txn(line, 1, MC_BURST_WRAP, 9'h0C3);
    t.addr[5] = 1'b1;
    push(0, t);
    push(1, write_txn(line_addr(1, 30, 5, 100), 1));
    push(1, read_txn(line_addr(1, 30, 5, 100), 1));
    wait_idle();

    // Software commands between host commands
    for (int s = 0; s < SUBCH; s++) begin
      sw_command(s, SW_PREAB, 0, 0);
      mode_register_read(s, 8'd10, value);
      if (value != 8'h2D + 8'(s)) tb_fail($sformatf("MRR in normal mode returned %02h", value));
    end

    // Leaving normal mode stops intake
    apb_write(REG_CTRL, ctrl_word(0));
    host_allowed = 0;
    repeat (4) @(posedge clk);
    apb_expect(REG_STATUS, 32'h1, 32'h0, "normal mode after CTRL.normal cleared");
    t = read_txn(line, 1);
    push(0, t);
    repeat (50) @(posedge clk);
    if (t.addr_done) tb_fail("AR taken after normal mode was left");
    enter_normal();
    wait_done(t);
  endtask

  // SHAPES AND ERRORS
  task test_shapes();
    cml_mc_txn t;
    mc_addr_t line;
    int n;
    for (int port = 0; port < SUBCH; port++) begin
      for (int i = 0; i < 24; i++) begin
        line = line_addr(port, spread_bank(i), 40 + i, i * 5);
        push(port, write_txn(line, 1, MC_BURST_INCR, 9'(i), STRB_FULL, 10));
      end
    end
    wait_idle();

    // Every accepted shape, as reads and writes, each read both before and after a write
    for (int port = 0; port < SUBCH; port++) begin
      for (int i = 0; i < 24; i++) begin
        line = line_addr(port, spread_bank(i), 40 + i, i * 5);
        for (int shape = 0; shape < 6; shape++) begin
          t = read_txn(line, 1, MC_BURST_INCR, 9'(i + 32 * shape));
          case (shape)
            0: ;
            1: t.burst = MC_BURST_WRAP;
            2: begin
              t.burst   = MC_BURST_WRAP;
              t.addr[5] = 1'b1;
            end
            3: t.len = 0;
            4: begin
              t.len = 0;
              t.addr[5] = 1'b1;
            end
            default: t.addr[4:0] = 5'(1 + $urandom_range(30));
          endcase
          push(port, t);
          t = read_txn(t.addr, int'(t.len), t.burst, t.id);
          t.is_write = 1;
          fill_beats(t, (shape % 2 == 0) ? STRB_FULL : STRB_RANDOM, 20);
          push(port, t);
        end
        push(port, read_txn(line, 1, MC_BURST_WRAP, 9'h1FF));
      end
    end
    wait_idle();

    // Every rejected kind on both ports, reads and writes, mixed with good requests
    n = 0;
    for (int port = 0; port < SUBCH; port++) begin
      for (int kind = 0; kind < UNSUPPORTED_KINDS + 3; kind++) begin
        for (int write = 0; write < 2; write++) begin
          t = error_txn(port, write, kind, 9'(kind));
          push(port, t);
          n++;
          line = line_addr(port, spread_bank(kind), 40 + kind, kind * 5);
          push(port, random_shape(line, write, 9'(kind)));
        end
      end
    end
    wait_idle();
    if (model.error_bursts < n)
      tb_fail($sformatf("%0d error bursts checked of %0d", model.error_bursts, n));

    // Error reads under R backpressure keep their beat counts and ID order
    u_axi0.r_ready_pct = 30;
    u_axi1.r_ready_pct = 30;
    for (int i = 0; i < 60; i++) begin
      int port;
      port = i % 2;
      if ($urandom_range(2) == 0)
        push(port, error_txn(port, $urandom_range(1), $urandom_range(14), 9'(i % 4)));
      else push(port, random_shape(pool_or_line(port, i), $urandom_range(1), 9'(i % 4)));
    end
    wait_idle();
    u_axi0.r_ready_pct = 100;
    u_axi1.r_ready_pct = 100;
  endtask

  function mc_addr_t pool_or_line(input int port, input int i);
    return line_addr(port, spread_bank(i % 24), 40 + i % 24, (i % 24) * 5);
  endfunction

  // ORDER PER ID
  // Few IDs over rows of the same banks, so that the scheduler reorders across IDs and row
  // conflicts tempt it to reorder within one.
  task test_same_id_order();
    make_pool(0, 96, 4, 8);
    make_pool(1, 96, 4, 8);
    preload(0);
    preload(1);
    wait_idle();
    for (int i = 0; i < 3000; i++) begin
      int port;
      mc_id_t id;
      port = $urandom_range(1);
      id   = ($urandom_range(3) == 0) ? mc_id_t'($urandom_range(3)) : mc_id_t'($urandom());
      if ($urandom_range(9) == 0) issue(port, random_shape(pool_line(port), 1, id), 96);
      else issue(port, random_shape(pool_line(port), 0, id), 96);
      if (i == 1500) begin
        u_axi0.r_ready_pct = 50;
        u_axi1.r_ready_pct = 70;
      end
    end
    wait_idle();
  endtask

  // FORWARDING AND MERGING
  // Reads elsewhere keep the scheduler in read mode, so a write below the drain mark stays
  // queued while the same line is read and written again.
  task test_forward_merge();
    mc_addr_t line;
    mc_addr_t other;
    cml_mc_txn first;
    cml_mc_txn second;
    cml_mc_txn third;
    cml_mc_txn t;
    longint wr_cycle;
    int steps;
    int forwarded;
    make_pool(0, 64, 8, 4);
    make_pool(1, 64, 8, 4);
    preload(0);
    preload(1);
    wait_idle();
    dfi_log_on = 1;
    forwarded = 0;
    steps = 0;
    for (int round = 0; round < 40; round++) begin
      int port;
      port = round % 2;
      line = line_addr(port, 31 - (round % 4), 200 + round, round);
      for (int k = 0; k < 24; k++) push(port, read_txn(pool_line(port), 1, MC_BURST_INCR, 9'(k)));
      repeat (20) @(posedge clk);
      first = write_txn(line, 1, MC_BURST_INCR, 9'h100, STRB_FULL, 10);
      push(port, first);
      wait_done(first);
      t = read_txn(line, 1, (round % 3 == 0) ? MC_BURST_WRAP : MC_BURST_INCR, 9'h101);
      t.addr[5] = (round % 3 == 0);
      push(port, t);
      second = write_txn(line, 1, MC_BURST_INCR, 9'h102, STRB_RANDOM);
      push(port, second);
      third = write_txn(line | 46'h20, 0, MC_BURST_INCR, 9'h102, STRB_WORDS, 20);
      push(port, third);
      push(port, read_txn(line, 1, MC_BURST_INCR, 9'h101));
      wait_idle();
      repeat (200) @(posedge clk);

      // No DRAM read of the line while its first write had not reached DRAM
      wr_cycle = first_command(port, CMD_WR, CMD_WRA, line, first.t_last);
      if (wr_cycle < 0) tb_fail($sformatf("line %012h never written to DRAM", line));
      if (count_commands(port, CMD_RD, CMD_RDA, line, first.t_last, wr_cycle) > 0) begin
        tb_fail($sformatf("RD of line %012h on DFI between its full-line write's B and its WR", line
                ));
      end
      steps++;
      if (t.t_addr < wr_cycle) forwarded++;
      if (third.t_last < wr_cycle && count_commands(
              port, CMD_WR, CMD_WRA, line, first.t_last, cycle_count
          ) != 1) begin
        tb_fail($sformatf(
                "line %012h: three writes queued before its first WR, but %0d WR commands",
                line,
                count_commands(
                    port, CMD_WR, CMD_WRA, line, first.t_last, cycle_count
                )
                ));
      end
    end
    tb_note($sformatf(
            "%0d of %0d reads were taken while their line's write was queued", forwarded, steps));
    if (forwarded == 0) tb_fail("no read met a queued write, so forwarding was not exercised");
    dfi_log_on = 0;

    // Random same-line traffic with R backpressure
    make_pool(0, 8, 2, 2);
    make_pool(1, 8, 2, 2);
    u_axi0.r_ready_pct = 60;
    u_axi1.b_ready_pct = 60;
    for (int i = 0; i < 2000; i++) begin
      int port;
      port = $urandom_range(1);
      issue(port, random_shape(
            pool_line(port), $urandom_range(1), mc_id_t'($urandom_range(7)), 60, 10), 64);
    end
    wait_idle();
    u_axi0.r_ready_pct = 100;
    u_axi1.b_ready_pct = 100;
  endtask

  // PARTIAL WRITES
  task test_partial_writes();
    mc_addr_t  line;
    cml_mc_txn t;
    make_pool(0, 48, 16, 3);
    make_pool(1, 48, 16, 3);
    preload(0, 20);
    preload(1, 20);
    wait_idle();
    start_bound("partial_writes");

    // Partial writes alone, each read back once it has its B
    for (int i = 0; i < 200; i++) begin
      int port;
      port = i % 2;
      line = pool_line(port);
      t = random_shape(line, 1, 9'(i), 0, 15);
      push(port, t);
      wait_done(t);
      push(port, read_txn(line, 1, MC_BURST_INCR, 9'(i)));
    end
    wait_idle();

    // Whole-word overwrite clears poison, a partial one keeps it
    for (int i = 0; i < 32; i++) begin
      int port;
      port = i % 2;
      line = line_addr(port, spread_bank(i), 300 + i, i);
      push(port, write_txn(line, 1, MC_BURST_INCR, 9'h40, STRB_FULL, 60));
      t = write_txn(line, 0, MC_BURST_INCR, 9'h41, STRB_RANDOM);
      t.addr[5] = 1'(i / 2);
      push(port, t);
      push(port, write_txn(line, 0, MC_BURST_INCR, 9'h41, STRB_WORDS));
      push(port, read_txn(line, 1, MC_BURST_INCR, 9'h42));
    end
    wait_idle();

    // Back-to-back partial writes and reads to few lines
    make_pool(0, 6, 3, 2);
    make_pool(1, 6, 3, 2);
    for (int i = 0; i < 1500; i++) begin
      int port;
      port = $urandom_range(1);
      issue(port, random_shape(pool_line(port), $urandom_range(2) != 0, mc_id_t'($urandom()), 10, 10
            ), 48);
    end
    wait_idle();
    stop_bound("partial_writes_longest_read_wait");
  endtask

  // WRITE DRAIN
  // Batches of writes behind a steady read stream. A run of WR commands between reads is a
  // drain, and the queue occupancy is counted from the B handshakes and the WR commands.
  task test_drain_watermarks();
    cml_mc_txn writes[$];
    int starts[$];
    int ends[$];
    int entered;
    int issued;
    bit in_drain;
    int occupancy;
    int last_occupancy;
    int read_after;
    make_pool(0, 256, 16, 8);
    preload(0);
    wait_idle();
    repeat (200) @(posedge clk);
    dfi_log_on = 1;
    dfi_log[0].delete();
    fork
      begin
        for (int i = 0; i < 5000; i++) begin
          issue_read(0, read_txn(pool_line(0), 1, MC_BURST_INCR, 9'(i)), 40);
        end
      end
      begin
        repeat (300) @(posedge clk);
        for (int batch = 0; batch < 6; batch++) begin
          for (int i = 0; i < 44; i++) begin
            cml_mc_txn t;
            t = write_txn(
                line_addr(
                    0, spread_bank(16 + i % 16), 500 + batch * 4 + i / 16, i
                ),
                1,
                MC_BURST_INCR,
                9'h1F0
            );
            writes.push_back(t);
            push(0, t);
          end
          repeat (900) @(posedge clk);
        end
      end
    join
    wait_idle();
    dfi_log_on = 0;

    // Walk the command log
    in_drain = 0;
    issued = 0;
    last_occupancy = 0;
    foreach (dfi_log[0][i]) begin
      dfi_event_t e;
      e = dfi_log[0][i];
      entered = 0;
      foreach (writes[w]) if (writes[w].t_last >= 0 && writes[w].t_last <= e.cycle) entered++;
      if (e.cmd inside {CMD_WR, CMD_WRA}) begin
        occupancy = entered - issued;
        if (!in_drain) starts.push_back(occupancy);
        in_drain = 1;
        issued++;
        last_occupancy = entered - issued;
      end else if (e.cmd inside {CMD_RD, CMD_RDA} && in_drain) begin
        ends.push_back(last_occupancy);
        in_drain = 0;
      end
    end
    foreach (starts[i]) tb_note($sformatf("drain %0d starts at %0d entries", i, starts[i]));
    foreach (ends[i]) tb_note($sformatf("drain %0d ends at %0d entries", i, ends[i]));
    if (starts.size() < 6 || ends.size() < 6) begin
      tb_fail($sformatf(
              "%0d drains started and %0d ended, expected six of each", starts.size(), ends.size()
              ));
    end
    foreach (starts[i]) begin
      if (starts[i] < int'(drain_high) - 2 || starts[i] > int'(drain_high) + 4) begin
        tb_fail($sformatf(
                "drain %0d started at %0d entries, watermark %0d", i, starts[i], drain_high));
      end
    end
    foreach (ends[i]) begin
      if (ends[i] < int'(drain_low) - 3 || ends[i] > int'(drain_low) + 2) begin
        tb_fail($sformatf("drain %0d ended at %0d entries, watermark %0d", i, ends[i], drain_low));
      end
    end
  endtask

  // REFRESH
  // A short tREFI under a read stream that never lets the queue empty. The subchannel model
  // checks the obligation; the testbench counts what was owed at each REFab.
  task test_refresh_postpone();
    longint refs;
    longint owed;
    longint max_owed;
    longint elapsed;
    timing.t_refi = 16'd1000;
    timing.t_rfc  = 10'd120;
    bring_up();
    dfi_log_on = 1;
    for (int s = 0; s < SUBCH; s++) dfi_log[s].delete();
    make_pool(0, 128, 32, 4);
    make_pool(1, 128, 32, 4);
    preload(0);
    preload(1);
    wait_idle();
    for (int i = 0; i < 12000; i++) begin
      issue(i % 2, read_txn(pool_line(i % 2), 1, MC_BURST_INCR, mc_id_t'($urandom())), 64);
    end
    wait_idle();
    for (int s = 0; s < SUBCH; s++) begin
      refs = 0;
      max_owed = 0;
      foreach (dfi_log[s][i]) begin
        if (dfi_log[s][i].cmd == CMD_REFAB) begin
          elapsed = 4 * (dfi_log[s][i].cycle - normal_cycle);
          owed = elapsed / longint'(timing.t_refi) - refs;
          if (owed > max_owed) max_owed = owed;
          refs++;
        end
      end
      tb_note(
          $sformatf(
          "subchannel %0d: %0d REFab, at most %0d owed at a REFab by the DFI log", s, refs, max_owed
          ));
      figure_max($sformatf("refresh_owed_subch%0d", s),
                 real'((s == 0) ? u_dram0.max_owed() : u_dram1.max_owed()), "refreshes",
                 real'(REF_POSTPONE_MAX));
      if (cmd_count[s][CMD_REFAB] < 8) begin
        tb_fail($sformatf("subchannel %0d issued %0d REFab in the test", s, cmd_count[s][CMD_REFAB]
                ));
      end
    end
    dfi_log_on = 0;
  endtask

  // TIMING RULES
  // Non-default values, several not multiples of four, and traffic that meets every rule:
  // row conflicts, bank-group neighbours, four-ACT windows, turnarounds and mode registers.
  task test_timing_rules();
    mc_timing_t t;
    longint min_gap[string];
    t = TIMING_RESET;
    t.cl = 8'd27;
    t.cwl = 8'd25;
    t.t_rcd = 8'd29;
    t.t_rp = 8'd27;
    t.t_ras = 8'd55;
    t.t_rc = 8'd83;
    t.t_rrd_s = 8'd9;
    t.t_rrd_l = 8'd11;
    t.t_faw = 8'd41;
    t.t_ccd_s = 8'd9;
    t.t_ccd_l = 8'd13;
    t.t_ccd_s_wr = 8'd9;
    t.t_ccd_l_wr = 8'd35;
    t.t_wtr_s = 8'd5;
    t.t_wtr_l = 8'd19;
    t.t_rtw = 8'd17;
    t.t_rtp = 8'd13;
    t.t_wr = 8'd51;
    t.t_mrd = 8'd25;
    t.t_mrr = 8'd26;
    t.t_phy_wrlat = 8'd25;
    t.t_rddata_en = 8'd27;
    t.t_refi = 16'd2003;
    t.t_rfc = 10'd301;
    timing = t;
    bring_up();
    dfi_log_on = 1;
    for (int s = 0; s < SUBCH; s++) dfi_log[s].delete();

    // Row conflicts in one bank, neighbours in one group, and spread for the four-ACT window
    make_pool(0, 64, 4, 16);
    make_pool(1, 96, 32, 3);
    preload(0);
    preload(1);
    for (int i = 0; i < 4000; i++) begin
      int port;
      mc_addr_t line;
      port = $urandom_range(1);
      case ($urandom_range(
          3
      ))
        0: line = line_addr(port, $urandom_range(3), $urandom_range(15), $urandom_range(127));
        1: line = line_addr(port, 8 + $urandom_range(3), $urandom_range(3), $urandom_range(127));
        default: line = pool_line(port);
      endcase
      if ($urandom_range(2) == 0) issue(port, write_txn(line, 1), 64);
      else issue(port, read_txn(line, 1, MC_BURST_INCR, mc_id_t'($urandom())), 64);
      if (i % 1000 == 999) begin
        logic [7:0] value;
        wait_idle();
        sw_command(port, SW_PREAB, 0, 0);
        sw_command(port, SW_MRW, 8'd10, 8'(i));
        mode_register_read(port, 8'd10, value);
        if (value != 8'(i)) tb_fail($sformatf("MRR returned %02h, written %02h", value, 8'(i)));
      end
    end
    wait_idle();
    dfi_log_on = 0;

    // How close each same-bank and bank-group rule came to its bound, in nCK
    for (int s = 0; s < SUBCH; s++) begin
      longint last_act[DBANKS];
      longint last_any_act;
      longint last_cas;
      longint last_pre[DBANKS];
      longint now;
      foreach (last_act[b]) last_act[b] = -100000;
      foreach (last_pre[b]) last_pre[b] = -100000;
      last_any_act = -100000;
      last_cas = -100000;
      foreach (dfi_log[s][i]) begin
        dfi_event_t e;
        e   = dfi_log[s][i];
        now = 4 * e.cycle + e.phase;
        case (e.cmd)
          CMD_ACT: begin
            note_gap(min_gap, "tRP", now - last_pre[e.bank]);
            note_gap(min_gap, "tRC", now - last_act[e.bank]);
            note_gap(min_gap, "tRRD", now - last_any_act);
            last_act[e.bank] = now;
            last_any_act = now;
          end
          CMD_RD, CMD_RDA, CMD_WR, CMD_WRA: begin
            note_gap(min_gap, "tRCD", now - last_act[e.bank]);
            note_gap(min_gap, "tCCD", now - last_cas);
            last_cas = now;
          end
          CMD_PRE: begin
            note_gap(min_gap, "tRAS", now - last_act[e.bank]);
            last_pre[e.bank] = now;
          end
          default: ;
        endcase
      end
    end
    foreach (min_gap[name]) tb_note($sformatf("closest %s: %0d nCK", name, min_gap[name]));
    foreach (min_gap[name]) begin
      if (name inside {"tRCD", "tCCD", "tRRD", "tRC"} && min_gap[name] > 200) begin
        tb_fail($sformatf("rule %s never came near its bound", name));
      end
    end
    if (cmd_count[0][CMD_PRE] + cmd_count[1][CMD_PRE] == 0 &&
        cmd_count[0][CMD_RDA] + cmd_count[1][CMD_RDA] == 0) begin
      tb_fail("no row conflict closed a bank");
    end
  endtask

  function void note_gap(ref longint min_gap[string], input string name, input longint gap);
    if (!min_gap.exists(name) || gap < min_gap[name]) min_gap[name] = gap;
  endfunction

  // COMMAND PHASES
  // Odd latencies move column commands off the ACT phase. Each setting runs from a fresh
  // bring-up, because timing fields change only in init mode.
  task run_phase_traffic(input int reads, input int writes);
    make_pool(0, 48, 12, 4);
    make_pool(1, 48, 12, 4);
    for (int i = 0; i < reads + writes; i++) begin
      int port;
      port = i % 2;
      if (i % (reads + writes) < writes || $urandom_range(reads + writes - 1) < writes) begin
        issue(port, write_txn(pool_line(port), 1, MC_BURST_INCR, mc_id_t'($urandom())), 64);
      end else begin
        issue(port, read_txn(pool_line(port), 1, MC_BURST_INCR, mc_id_t'($urandom())), 64);
      end
    end
    wait_idle();
  endtask

  task test_command_phases(input bit phase3_only);
    int unsigned total[PHASES];
    int unsigned two_clock_phase3;
    int rcd_values[$];
    if (phase3_only) rcd_values = '{27, 31, 23};
    else rcd_values = '{25, 26, 27, 29, 30};
    foreach (total[p]) total[p] = 0;
    two_clock_phase3 = 0;
    foreach (rcd_values[k]) begin
      timing = TIMING_RESET;
      timing.t_rcd = 8'(rcd_values[k]);
      timing.t_rp = 8'(rcd_values[k] + (phase3_only ? 0 : k));
      timing.t_rc = timing.t_ras + timing.t_rp;
      timing.t_rrd_s = 8'(9 + k);
      timing.t_ccd_l = 8'(9 + k);
      timing.t_wtr_s = 8'(5 + k);
      bring_up();
      run_phase_traffic(600, 300);
      finish();
      for (int s = 0; s < SUBCH; s++) begin
        for (int c = 0; c < 16; c++) begin
          for (int p = 0; p < PHASES; p++) begin
            total[p] += phase_count[s][c][p];
            if (p == 3 && cmd_two_clocks(dram_cmd_e'(c))) two_clock_phase3 += phase_count[s][c][p];
          end
        end
      end
      tb_note($sformatf(
              "tRCD %0d: commands by phase %0d %0d %0d %0d, two-clock in phase 3 %0d",
              rcd_values[k],
              total[0],
              total[1],
              total[2],
              total[3],
              two_clock_phase3
              ));
    end
    for (int p = 1; p < PHASES; p++) begin
      if (total[p] == 0) tb_fail($sformatf("no command started in phase %0d", p));
    end
    if (two_clock_phase3 == 0) tb_fail("no two-clock command started in phase 3");
    $display("FIGURE two_clock_commands_in_phase3 %0d", two_clock_phase3);
  endtask

  // CHIPKILL
  // Lines reach DRAM, then the model corrupts one device of them; every read must come back
  // corrected with OKAY and RUSER clear.
  task test_chipkill_devices();
    mc_addr_t lines[SUBCH][$];
    for (int device = 0; device < DEVICES; device++) begin
      for (int s = 0; s < SUBCH; s++) begin
        lines[s].delete();
        for (int i = 0; i < 8; i++) begin
          lines[s].push_back(line_addr(s, spread_bank(device * 3 + i), 700 + device, i * 9 + s));
          push(s, write_txn(lines[s][i], 1, MC_BURST_INCR, 9'(device)));
        end
      end
      wait_idle();
      repeat (300) @(posedge clk);
      for (int s = 0; s < SUBCH; s++) begin
        foreach (lines[s][i]) begin
          logic [63:0] pattern;
          // One bit, a whole symbol, or random bits of the device in every word
          case (i % 3)
            0: pattern = 64'd1 << $urandom_range(63);
            1: pattern = '1;
            default: pattern = rand64() | 64'd1;
          endcase
          dram_flip(s, lines[s][i], device, pattern);
        end
      end
      for (int s = 0; s < SUBCH; s++) begin
        foreach (lines[s][i]) begin
          push(s, read_txn(lines[s][i], 1, (i % 2) ? MC_BURST_WRAP : MC_BURST_INCR, 9'(i)));
        end
      end
      wait_idle();
    end

    // A failed device under traffic
    make_pool(0, 64, 16, 4);
    make_pool(1, 64, 16, 4);
    preload(0);
    preload(1);
    wait_idle();
    repeat (300) @(posedge clk);
    dram_fail_device(0, $urandom_range(DEVICES - 1));
    dram_fail_device(1, $urandom_range(DEVICES - 1));
    for (int i = 0; i < 1000; i++) begin
      int port;
      port = $urandom_range(1);
      issue(port, random_shape(pool_line(port), $urandom_range(3) == 0, mc_id_t'($urandom())), 64);
    end
    wait_idle();
  endtask

  // RESET IN TRAFFIC
  task test_reset_in_traffic();
    cml_mc_txn early_read;
    cml_mc_txn early_write;
    mc_addr_t  line;
    for (int round = 0; round < 3; round++) begin
      make_pool(0, 64, 16, 4);
      make_pool(1, 64, 16, 4);
      for (int i = 0; i < 400; i++) begin
        int port;
        port = $urandom_range(1);
        push(port, random_shape(pool_line(port), $urandom_range(1), mc_id_t'($urandom()), 70, 5));
      end
      repeat (200 + $urandom_range(600)) @(posedge clk);

      // Requests offered from reset onward must wait for normal mode
      reset_controller(4 + $urandom_range(8));
      line = line_addr(round % 2, 7, 77, round);
      early_write = write_txn(line, 1, MC_BURST_INCR, 9'h0AA);
      early_read = read_txn(line, 1, MC_BURST_INCR, 9'h0AB);
      u_axi0.offer_in_reset = 1;
      u_axi1.offer_in_reset = 1;
      push(round % 2, early_write);
      push(round % 2, early_read);
      @(negedge clk);
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      @(posedge clk);
      if (s_arready != '0 || s_awready != '0 || s_wready != '0) begin
        tb_fail("ready high in the first cycle after reset");
      end
      u_axi0.offer_in_reset = 0;
      u_axi1.offer_in_reset = 0;
      configure();
      dfi_init();
      init_commands();
      if (early_read.addr_done || early_write.addr_done) tb_fail("request taken in init mode");
      enter_normal();
      wait_idle();
      for (int port = 0; port < SUBCH; port++) begin
        foreach (pool[port][i]) push(port, write_txn(pool[port][i], 1));
        foreach (pool[port][i]) push(port, read_txn(pool[port][i], 1));
      end
      wait_idle();
    end
  endtask

  // DESIGN-REVIEW ROWS
  // A read forwarded from entry k waits behind stalled R while a drain issues k and new writes
  // fill the queue; it must still return k's line.
  task test_mc2_forward_entry_reuse();
    mc_addr_t line;
    cml_mc_txn write_k;
    cml_mc_txn read_k;
    cml_mc_txn fillers[$];
    longint wr_cycle;
    make_pool(0, 32, 8, 4);
    preload(0);
    wait_idle();
    dfi_log_on = 1;
    dfi_log[0].delete();
    u_axi0.r_stall = 1;
    for (int i = 0; i < 24; i++) push(0, read_txn(pool_line(0), 1, MC_BURST_INCR, 9'h10));
    repeat (200) @(posedge clk);
    line = line_addr(0, 21, 900, 77);
    write_k = write_txn(line, 1, MC_BURST_INCR, 9'h20, STRB_FULL, 25);
    push(0, write_k);
    wait_done(write_k);
    read_k = read_txn(line, 1, MC_BURST_WRAP, 9'h10);
    push(0, read_k);
    repeat (20) @(posedge clk);
    if (!read_k.addr_done) tb_fail("forwarded read not taken while R was stalled");
    for (int i = 0; i < 100; i++) begin
      cml_mc_txn t;
      t = write_txn(line_addr(0, i % 32, 901 + i / 32, i), 1, MC_BURST_INCR, 9'h30, STRB_FULL, 5);
      fillers.push_back(t);
      push(0, t);
    end
    repeat (3000) @(posedge clk);
    wr_cycle = first_command(0, CMD_WR, CMD_WRA, line, write_k.t_last);
    if (wr_cycle < 0) tb_fail("the forwarded entry never issued while its read waited");
    if (wr_cycle < read_k.t_addr) tb_fail("the entry issued before the read was taken");
    u_axi0.r_stall = 0;
    wait_idle();
    dfi_log_on = 0;
    foreach (fillers[i]) push(0, read_txn(fillers[i].addr, 1));
    wait_idle();
  endtask

  // Continuous full-line writes with reads behind them; every read stays within the bound.
  task test_mc3_write_stream_read_bound();
    make_pool(0, 256, 32, 8);
    preload(0);
    wait_idle();
    bound_cycles = read_wait_bound();
    bound_on = 1;
    worst_read_wait = 0;
    fork
      begin
        for (int i = 0; i < 6000; i++) begin
          issue(0, write_txn(
                line_addr(
                    0, $urandom_range(31), 1000 + $urandom_range(63), $urandom_range(127)
                ),
                1,
                MC_BURST_INCR,
                9'h55
                ), 200);
        end
      end
      begin
        repeat (500) @(posedge clk);
        for (int i = 0; i < 300; i++) begin
          push(0, read_txn(pool_line(0), 1, MC_BURST_INCR, mc_id_t'($urandom())));
          repeat (20 + $urandom_range(20)) @(posedge clk);
        end
      end
    join
    wait_idle();
    bound_on = 0;
    figure_max("mc3_longest_read_wait", real'(worst_read_wait), "cycles", real'(bound_cycles));
  endtask

  // STREAMING AND RANDOM READ FIGURES
  // Row-hit reads of one open row, measured while AR is always offered.
  task stream_read_busy(input string name);
    longint start;
    make_pool(0, 128, 1, 1);
    for (int i = 0; i < 128; i++) pool[0][i] = line_addr(0, 9, 333, i);
    preload(0);
    wait_idle();
    for (int i = 0; i < 4000; i++) push(0, read_txn(pool[0][i%128], 1, MC_BURST_INCR, mc_id_t'(i)));
    while (u_axi0.r_beats < 400) @(posedge clk);
    measure_start();
    while (u_axi0.ar_queue.size() > 0) @(posedge clk);
    measure_on = 0;
    wait_idle();
    figure_min(name, 100.0 * real'(r_busy[0]) / real'(measure_cycles), "% R busy", 85.0);
  endtask

  task test_random_read_busy();
    make_pool(0, 1024, 32, 32);
    preload(0);
    wait_idle();
    for (int i = 0; i < 5000; i++) push(0, read_txn(pool_line(0), 1, MC_BURST_INCR, mc_id_t'(i)));
    while (u_axi0.r_beats < 400) @(posedge clk);
    measure_start();
    while (u_axi0.ar_queue.size() > 0) @(posedge clk);
    measure_on = 0;
    wait_idle();
    figure_min("random_read_r_busy", 100.0 * real'(r_busy[0]) / real'(measure_cycles), "% R busy",
               70.0);
  endtask

  task test_mixed_bus_busy();
    make_pool(0, 1024, 32, 32);
    make_pool(1, 1024, 32, 32);
    preload(0);
    preload(1);
    wait_idle();
    for (int i = 0; i < 6000; i++) begin
      for (int port = 0; port < SUBCH; port++) begin
        if ($urandom_range(2) == 0) push(port, write_txn(pool_line(port), 1));
        else push(port, read_txn(pool_line(port), 1, MC_BURST_INCR, mc_id_t'($urandom())));
      end
    end
    while (u_axi0.r_beats < 400) @(posedge clk);
    measure_start();
    while (u_axi0.ar_queue.size() > 200 && u_axi1.ar_queue.size() > 200) @(posedge clk);
    measure_on = 0;
    wait_idle();
    for (int s = 0; s < SUBCH; s++) begin
      figure_min($sformatf("mixed_data_bus_busy_subch%0d", s),
                 100.0 * real'(bus_phases[s]) / real'(4 * measure_cycles), "% busy", 60.0);
    end
  endtask

  // Idle reads of closed banks, with refresh off so that no REFab sits in the way
  task test_idle_read_latency();
    longint worst_act;
    longint worst_return;
    refresh_enable = 0;
    bring_up();
    worst_act = 0;
    worst_return = 0;
    for (int i = 0; i < 16; i++) begin
      cml_mc_txn t;
      mc_addr_t line;
      longint act_cycle;
      int port;
      port = i % 2;
      line = line_addr(port, spread_bank(i), 60 + i, i);
      push(port, write_txn(line, 1));
      wait_idle();
      repeat (200) @(posedge clk);
      sw_command(port, SW_PREAB, 0, 0);
      repeat (40) @(posedge clk);
      dfi_log_on = 1;
      dfi_log[port].delete();
      t = read_txn(line, 1, MC_BURST_INCR, 9'(i));
      push(port, t);
      wait_done(t);
      dfi_log_on = 0;
      act_cycle  = -1;
      foreach (dfi_log[port][k]) begin
        if (dfi_log[port][k].cmd == CMD_ACT && act_cycle < 0) act_cycle = dfi_log[port][k].cycle;
      end
      if (act_cycle < 0) tb_fail("idle read of a closed bank without an ACT");
      if (act_cycle - t.t_addr > worst_act) worst_act = act_cycle - t.t_addr;
      if (t.t_first - last_rddata_valid[port] > worst_return) begin
        worst_return = t.t_first - last_rddata_valid[port];
      end
      tb_note($sformatf(
              "read %0d: AR %0d ACT %0d last valid phase %0d first R %0d",
              i,
              t.t_addr,
              act_cycle,
              last_rddata_valid[port],
              t.t_first
              ));
    end
    figure_max("idle_read_ar_to_act", real'(worst_act), "cycles", 3.0);
    figure_max("idle_read_data_to_r", real'(worst_return), "cycles", 3.0);
  endtask

  // The longest read wait while writes force drains, against the bound
  task test_drain_read_wait();
    make_pool(0, 512, 32, 16);
    make_pool(1, 512, 32, 16);
    preload(0);
    preload(1);
    wait_idle();
    bound_cycles = read_wait_bound();
    bound_on = 1;
    worst_read_wait = 0;
    for (int i = 0; i < 8000; i++) begin
      int port;
      port = i % 2;
      if ((i / 200) % 2 == 0 || $urandom_range(3) == 0) begin
        issue(port, write_txn(pool_line(port), 1), 128);
      end else begin
        issue(port, read_txn(pool_line(port), 1, MC_BURST_INCR, mc_id_t'($urandom())), 128);
      end
    end
    wait_idle();
    bound_on = 0;
    figure_max("drain_longest_read_wait", real'(worst_read_wait), "cycles", real'(bound_cycles));
  endtask

  // RANDOM MIXED TRAFFIC
  task test_random_mixed();
    make_pool(0, 160, 20, 8);
    make_pool(1, 160, 20, 8);
    preload(0, 10);
    preload(1, 10);
    wait_idle();
    u_axi0.ar_gap_pct = 10;
    u_axi1.aw_gap_pct = 10;
    u_axi0.w_gap_pct = 15;
    u_axi1.w_early = 1;
    for (int i = 0; i < 8000; i++) begin
      int port;
      int pick_kind;
      cml_mc_txn t;
      port = $urandom_range(1);
      pick_kind = $urandom_range(99);
      if (pick_kind < 3)
        t = error_txn(port, $urandom_range(1), $urandom_range(14), mc_id_t'($urandom()));
      else t = random_shape(pool_line(port), pick_kind < 40, mc_id_t'($urandom_range(31)), 70, 5);
      issue(port, t, 96);
      if (i % 2000 == 1000) begin
        u_axi0.r_ready_pct = 40 + $urandom_range(60);
        u_axi1.r_ready_pct = 40 + $urandom_range(60);
        u_axi0.b_ready_pct = 40 + $urandom_range(60);
        u_axi1.b_ready_pct = 40 + $urandom_range(60);
      end
    end
    wait_idle();
    for (int port = 0; port < SUBCH; port++) begin
      foreach (pool[port][i]) push(port, read_txn(pool[port][i], 1));
    end
    wait_idle();
  endtask

  `include "cml_mc_tb_tests_queue.svh"
  `include "cml_mc_tb_tests_ras.svh"
  `include "cml_mc_tb_tests_close.svh"
  `include "cml_mc_tb_tests_age.svh"
  `include "cml_mc_tb_tests_review.svh"
  `include "cml_mc_tb_tests_merge.svh"
  `include "cml_mc_tb_tests_merge_random.svh"
  `include "cml_mc_tb_tests_merge_break.svh"
  `include "cml_mc_tb_tests_merge_gap.svh"

  // DISPATCH
  task run_test(input string name);
    if (name inside {"rfm_hammer", "backoff_drain", "mc9_update_limits", "dfi_updates"}) begin
      ras_config = 1;
    end
    if (name == "rfm_hammer") begin
      raaimt = 16;
      raammt = 40;
      raa_ref_dec = 16;
    end
    if (name == "backoff_drain") prac_enable = 1;
    if (name != "init_sequence") begin
      if (name == "mc5_stream_max_phy_latency") phy_latency = 64;
      if (!(name inside {"refresh_postpone", "timing_rules", "command_phases",
                         "mc4_phase3_two_clock", "idle_read_latency", "mc9_update_limits",
                         "refresh_after_rda", "sw_preab_after_rda", "sw_command_dram_reset",
                         "age_forward_merge", "age_random", "long_timing_random",
                         "forward_merge_behind_hits", "phy_update_in_dram_reset",
                         "reads_across_dram_reset", "age_ar_hold"}) && name.substr(0, 5) != "merge_") begin
        bring_up();
      end
    end
    case (name)
      "init_sequence": test_init_sequence();
      "shapes_and_errors": test_shapes();
      "same_id_order": test_same_id_order();
      "forward_merge": test_forward_merge();
      "partial_writes": test_partial_writes();
      "drain_watermarks": test_drain_watermarks();
      "refresh_postpone": test_refresh_postpone();
      "timing_rules": test_timing_rules();
      "command_phases": test_command_phases(0);
      "chipkill_devices": test_chipkill_devices();
      "reset_in_traffic": test_reset_in_traffic();
      "mc2_forward_entry_reuse": test_mc2_forward_entry_reuse();
      "mc3_write_stream_read_bound": test_mc3_write_stream_read_bound();
      "mc4_phase3_two_clock": test_command_phases(1);
      "mc5_stream_max_phy_latency": stream_read_busy("stream_read_r_busy_phy64");
      "idle_read_latency": test_idle_read_latency();
      "stream_read_busy": stream_read_busy("stream_read_r_busy");
      "random_read_busy": test_random_read_busy();
      "mixed_bus_busy": test_mixed_bus_busy();
      "drain_read_wait": test_drain_read_wait();
      "random_mixed": test_random_mixed();
      "partial_read_waits_merge": test_partial_read_waits_merge();
      "partial_read_merge_full_queue": test_partial_read_merge_full_queue();
      "forward_newest_entry": test_forward_newest_entry();
      "same_id_line_reorder": test_same_id_line_reorder();
      "chipkill_failed_device": test_chipkill_failed_device();
      "mc8_marked_plus_one": test_mc8_marked_plus_one();
      "two_device_rate": test_two_device_rate();
      "poison_roundtrip": test_poison_roundtrip();
      "mc6_poison_rate": test_mc6_poison_rate();
      "scrub_patrol": test_scrub_patrol();
      "mc1_scrub_write_race": test_mc1_scrub_write_race();
      "mc10_scrub_rmw": test_mc10_scrub_rmw();
      "rfm_hammer": test_rfm_hammer();
      "backoff_drain": test_backoff_drain();
      "mc9_update_limits": test_mc9_update_limits();
      "dfi_updates": test_dfi_updates();
      "mark_mid_traffic": test_mark_mid_traffic();
      "error_logs": test_error_logs();
      "refresh_after_rda": test_refresh_after_rda();
      "sw_preab_after_rda": test_sw_preab_after_rda();
      "phy_update_after_wra": test_phy_update_after_wra();
      "sw_command_dram_reset": test_sw_command_dram_reset();
      "age_forward_merge": test_age_forward_merge();
      "age_random": test_age_random();
      "long_timing_random": test_long_timing_random();
      "forward_merge_behind_hits": test_forward_merge_behind_hits();
      "phy_update_in_dram_reset": test_phy_update_in_dram_reset();
      "reads_across_dram_reset": test_reads_across_dram_reset();
      "age_ar_hold": test_age_ar_hold();
      default: begin
        bit handled;
        run_merge_directed(name, handled);
        if (!handled) run_merge_random(name, handled);
        if (!handled) run_merge_break(name, handled);
        if (!handled) run_merge_gap(name, handled);
        if (!handled) tb_fail($sformatf("unknown test %s", name));
      end
    endcase
  endtask
endclass
