// Unit testbench of the subchannel scheduler against a queue model and a DRAM timing checker.
module cml_mc_sched_tb;
  import cml_mc_pkg::*;

  localparam int unsigned WATCHDOG = 700000;
  localparam int unsigned WAIT_LIMIT = 6000;  // cycles any queued request may wait
  localparam int unsigned RD_HOST_MAX = RDQ_HOST_ENTRIES;
  // The checker adds TIME_BASE to every time, so that sums with the unsigned
  // timing fields never see a negative time.
  localparam longint TIME_BASE = 1000000;
  localparam longint NEVER = 0;
  localparam int unsigned WR_AGE_LIMIT = 1000;  // write queue model's own age limit

  // CLOCK, RESET, WATCHDOG
  logic clk = 1'b0;
  logic rst_n;
  int   cycle = 0;

  always #5 clk = !clk;

  function automatic void fail(input string reason);
    $display("FAIL cml_mc_sched_tb: %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endfunction

  // DUT
  mc_cfg_t                  cfg;
  logic                     dfi_ready;
  logic                     dfi_reset_n;
  logic                     sw_cmd_valid;
  sw_cmd_t                  sw_cmd;
  logic                     sw_cmd_done;
  q_pick_t                  rdq_pick;
  logic        [DBANKS-1:0] rdq_hit_pending;
  logic                     rdq_host_waiting;
  logic                     rdq_over_age;
  q_issue_t                 rdq_issue;
  ret_idx_t                 issue_slot;
  q_pick_t                  wrq_pick;
  logic        [DBANKS-1:0] wrq_hit_pending;
  logic        [   WRQ_W:0] wrq_count;
  q_issue_t                 wrq_issue;
  bank_event_t              bank_event;
  logic        [DBANKS-1:0] open_valid;
  row_t        [DBANKS-1:0] open_row;
  logic        [DBANKS-1:0] can_act;
  logic        [DBANKS-1:0] can_pre;
  logic        [DBANKS-1:0] can_rd;
  logic        [DBANKS-1:0] can_wr;
  logic                     write_mode;
  logic                     slot_free;
  logic                     ret_free;
  logic                     alert;
  logic                     upd_req;
  logic                     upd_grant;
  logic                     refresh_gap;
  logic                     rfm_event;
  logic                     rfm_forced_event;
  logic                     backoff_event;
  dram_cmd_t                cmd;

  cml_mc_sched u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_dfi_ready       (dfi_ready),
      .i_dfi_reset_n     (dfi_reset_n),
      .i_sw_cmd_valid    (sw_cmd_valid),
      .i_sw_cmd          (sw_cmd),
      .o_sw_cmd_done     (sw_cmd_done),
      .i_rdq_pick        (rdq_pick),
      .i_rdq_hit_pending (rdq_hit_pending),
      .i_rdq_host_waiting(rdq_host_waiting),
      .i_rdq_over_age    (rdq_over_age),
      .o_rdq_issue       (rdq_issue),
      .o_issue_slot      (issue_slot),
      .i_wrq_pick        (wrq_pick),
      .i_wrq_hit_pending (wrq_hit_pending),
      .i_wrq_count       (wrq_count),
      .o_wrq_issue       (wrq_issue),
      .o_bank_event      (bank_event),
      .o_open_valid      (open_valid),
      .o_open_row        (open_row),
      .o_can_act         (can_act),
      .o_can_pre         (can_pre),
      .o_can_rd          (can_rd),
      .o_can_wr          (can_wr),
      .o_write_mode      (write_mode),
      .o_slot_free       (slot_free),
      .i_ret_free        (ret_free),
      .i_alert           (alert),
      .i_upd_req         (upd_req),
      .o_upd_grant       (upd_grant),
      .o_refresh_gap     (refresh_gap),
      .o_rfm_event       (rfm_event),
      .o_rfm_forced_event(rfm_forced_event),
      .o_backoff_event   (backoff_event),
      .o_cmd             (cmd)
  );

  // QUEUE MODEL
  // Entries as the queues hold them. The picks follow the queue rules: only
  // commands whose ready flag is high, an entry at the age limit first, then
  // row hits, then the oldest.
  typedef struct {
    bit         valid;
    dram_addr_t addr;
    bit         kept;
    bit         no_dram;
    rd_tag_t    tag;
    int         born;
    longint     seq;
  } rd_entry_t;

  typedef struct {
    bit         valid;
    dram_addr_t addr;
    bit         rmw_wait;      // partial write waiting for its read
    int         rmw_ready_at;
    int         born;
    longint     seq;
  } wr_entry_t;

  rd_entry_t rdq           [RDQ_ENTRIES];
  wr_entry_t wrq           [WRQ_ENTRIES];
  longint    next_seq = 0;
  int        rd_pick_index;
  int        wr_pick_index;

  function automatic bit row_hit(input dram_addr_t addr);
    return open_valid[addr.bank] && open_row[addr.bank] == addr.row;
  endfunction

  always_comb begin
    int best_class;
    int best_index;
    int hits;
    need_e need;
    bit ready;
    int class_value;
    bit over;
    longint best_seq;

    // read queue
    rdq_hit_pending  = '0;
    rdq_host_waiting = 1'b0;
    rdq_over_age     = 1'b0;
    for (int i = 0; i < RDQ_ENTRIES; i++) begin
      if (rdq[i].valid && !rdq[i].no_dram && row_hit(rdq[i].addr)) begin
        rdq_hit_pending[rdq[i].addr.bank] = 1'b1;
      end
      if (rdq[i].valid && !rdq[i].kept) rdq_host_waiting = 1'b1;
      if (rdq[i].valid && cycle - rdq[i].born >= int'(cfg.age_limit)) rdq_over_age = 1'b1;
    end

    best_class = 0;
    best_index = -1;
    best_seq   = 0;
    rdq_pick   = '0;
    for (int i = 0; i < RDQ_ENTRIES; i++) begin
      if (!rdq[i].valid) continue;
      if (write_mode && !rdq[i].kept) continue;
      if (!rdq[i].kept && !slot_free) continue;
      over = !rdq[i].kept && (cycle - rdq[i].born >= int'(cfg.age_limit));
      if (rdq[i].no_dram) begin
        need  = NEED_CAS;
        ready = 1'b1;
      end else if (row_hit(rdq[i].addr)) begin
        need  = NEED_CAS;
        ready = can_rd[rdq[i].addr.bank];
      end else if (open_valid[rdq[i].addr.bank]) begin
        need  = NEED_PRE;
        ready = can_pre[rdq[i].addr.bank] && (over || !rdq_hit_pending[rdq[i].addr.bank]);
      end else begin
        need  = NEED_ACT;
        ready = can_act[rdq[i].addr.bank];
      end
      if (!ready) continue;
      class_value = over ? 3 : (need == NEED_CAS ? 2 : 1);
      if (class_value > best_class || (class_value == best_class && rdq[i].seq < best_seq)) begin
        best_class        = class_value;
        best_index        = i;
        best_seq          = rdq[i].seq;
        rdq_pick          = '0;
        rdq_pick.valid    = 1'b1;
        rdq_pick.entry    = WRQ_W'(i);
        rdq_pick.need     = need;
        rdq_pick.addr     = rdq[i].addr;
        rdq_pick.no_dram  = rdq[i].no_dram;
        rdq_pick.kept     = rdq[i].kept;
        rdq_pick.over_age = over;
        rdq_pick.tag      = rdq[i].tag;
      end
    end
    if (best_index >= 0 && rdq_pick.need == NEED_CAS && !rdq_pick.no_dram) begin
      hits = 0;
      for (int i = 0; i < RDQ_ENTRIES; i++) begin
        if (rdq[i].valid && !rdq[i].no_dram && rdq[i].addr.bank == rdq_pick.addr.bank &&
            rdq[i].addr.row == rdq_pick.addr.row) begin
          hits++;
        end
      end
      rdq_pick.last_hit = (hits == 1);
    end
    rd_pick_index   = best_index;

    // write queue, which offers picks in either mode
    wrq_hit_pending = '0;
    wrq_count       = '0;
    for (int i = 0; i < WRQ_ENTRIES; i++) begin
      if (wrq[i].valid) begin
        wrq_count = wrq_count + 1'b1;
        if (row_hit(wrq[i].addr)) wrq_hit_pending[wrq[i].addr.bank] = 1'b1;
      end
    end

    best_class = 0;
    best_index = -1;
    best_seq   = 0;
    wrq_pick   = '0;
    for (int i = 0; i < WRQ_ENTRIES; i++) begin
      if (!wrq[i].valid || wrq[i].rmw_wait) continue;
      over = (cycle - wrq[i].born >= int'(WR_AGE_LIMIT));
      if (row_hit(wrq[i].addr)) begin
        need  = NEED_CAS;
        ready = can_wr[wrq[i].addr.bank];
      end else if (open_valid[wrq[i].addr.bank]) begin
        need  = NEED_PRE;
        ready = can_pre[wrq[i].addr.bank] && (over || !wrq_hit_pending[wrq[i].addr.bank]);
      end else begin
        need  = NEED_ACT;
        ready = can_act[wrq[i].addr.bank];
      end
      if (!ready) continue;
      class_value = over ? 3 : (need == NEED_CAS ? 2 : 1);
      if (class_value > best_class || (class_value == best_class && wrq[i].seq < best_seq)) begin
        best_class     = class_value;
        best_index     = i;
        best_seq       = wrq[i].seq;
        wrq_pick       = '0;
        wrq_pick.valid = 1'b1;
        wrq_pick.entry = WRQ_W'(i);
        wrq_pick.need  = need;
        wrq_pick.addr  = wrq[i].addr;
      end
    end
    if (best_index >= 0 && wrq_pick.need == NEED_CAS) begin
      hits = 0;
      for (int i = 0; i < WRQ_ENTRIES; i++) begin
        if (wrq[i].valid && wrq[i].addr.bank == wrq_pick.addr.bank &&
            wrq[i].addr.row == wrq_pick.addr.row) begin
          hits++;
        end
      end
      wrq_pick.last_hit = (hits == 1);
    end
    wr_pick_index = best_index;
  end

  function automatic int rd_host_count();
    int count = 0;
    for (int i = 0; i < RDQ_ENTRIES; i++) if (rdq[i].valid && !rdq[i].kept) count++;
    return count;
  endfunction

  function automatic int wr_entry_count();
    int count = 0;
    for (int i = 0; i < WRQ_ENTRIES; i++) if (wrq[i].valid) count++;
    return count;
  endfunction

  function automatic bit kept_busy();
    for (int i = 0; i < RDQ_ENTRIES; i++) if (rdq[i].valid && rdq[i].kept) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int free_rd_slot();
    for (int i = 0; i < RDQ_ENTRIES; i++) if (!rdq[i].valid) return i;
    return -1;
  endfunction

  function automatic int free_wr_slot();
    for (int i = 0; i < WRQ_ENTRIES; i++) if (!wrq[i].valid) return i;
    return -1;
  endfunction

  // TRAFFIC
  int rd_rate = 0;  // per mille per cycle
  int wr_rate = 0;
  int rmw_rate = 0;
  int fwd_rate = 0;
  int bank_span = DBANKS;
  int row_span = 3;
  int ret_delay_max = 20;

  function automatic dram_addr_t random_addr();
    dram_addr_t addr;
    addr.bank = dbank_t'($urandom_range(bank_span - 1));
    addr.row  = row_t'($urandom_range(row_span - 1) * 16'h0101 + 16'h10);
    addr.col  = col_t'($urandom);
    return addr;
  endfunction

  function automatic bit push_read(input dram_addr_t addr, input bit no_dram);
    int i;
    if (rd_host_count() >= int'(RD_HOST_MAX)) return 1'b0;
    i = free_rd_slot();
    if (i < 0) return 1'b0;
    rdq[i] = '{
        valid: 1'b1,
        addr: addr,
        kept: 1'b0,
        no_dram: no_dram,
        tag: '0,
        born: cycle,
        seq: next_seq
    };
    next_seq++;
    return 1'b1;
  endfunction

  function automatic bit push_write(input dram_addr_t addr, input bit partial);
    int i;
    int r;
    i = free_wr_slot();
    if (i < 0) return 1'b0;
    if (partial) begin
      if (kept_busy()) return 1'b0;
      r = free_rd_slot();
      if (r < 0) return 1'b0;
      rdq[r] = '{
          valid: 1'b1,
          addr: addr,
          kept: 1'b1,
          no_dram: 1'b0,
          tag: '{kind: RD_RMW, index: WRQ_W'(i)},
          born: cycle,
          seq: next_seq
      };
      next_seq++;
    end
    wrq[i] = '{
        valid: 1'b1,
        addr: addr,
        rmw_wait: partial,
        rmw_ready_at: 0,
        born: cycle,
        seq: next_seq
    };
    next_seq++;
    return 1'b1;
  endfunction

  // RETURN LINES
  int lines_used = 0;
  int next_line = 0;
  int line_free_at[$];

  // TIMING CHECKER
  // Times are in nCK from the first clock of cycle 0, commands at their first
  // CA clock. The rules are those of the timing table.
  mc_timing_t tm;
  bit bank_open[DBANKS];
  row_t bank_row[DBANKS];
  longint t_act[DBANKS];
  longint t_rd[DBANKS];
  longint t_wr[DBANKS];
  longint t_idle[DBANKS];  // precharge complete, ACT and REF allowed
  longint t_auto_pre[DBANKS];  // precharge point of the last RDA or WRA
  longint t_act_group[BANK_GROUPS];
  longint t_rd_group[BANK_GROUPS];
  longint t_wr_group[BANK_GROUPS];
  longint t_act_window[4];  // last four ACTs, newest first
  longint t_hold = NEVER;  // tRFC, tRFMab, tMRD, tMRR
  longint t_rfmsb_end[DBANKS];  // no ACT before, after an RFMsb of the bank's BA
  int raa[DBANKS];  // rolling accumulated ACT count per bank
  int raa_before[DBANKS];  // the same before the last command
  longint t_ca_free = 0;
  longint t_data_start[4];
  longint t_data_end[4];

  function automatic void checker_reset();
    for (int b = 0; b < DBANKS; b++) begin
      t_rfmsb_end[b] = NEVER;
      raa[b]         = 0;
      bank_open[b]   = 1'b0;
      bank_row[b]    = '0;
      t_act[b]       = NEVER;
      t_rd[b]        = NEVER;
      t_wr[b]        = NEVER;
      t_idle[b]      = NEVER;
      t_auto_pre[b]  = NEVER;
    end
    for (int g = 0; g < BANK_GROUPS; g++) begin
      t_act_group[g] = NEVER;
      t_rd_group[g]  = NEVER;
      t_wr_group[g]  = NEVER;
    end
    for (int i = 0; i < 4; i++) begin
      t_act_window[i] = NEVER;
      t_data_start[i] = NEVER;
      t_data_end[i]   = NEVER;
    end
    t_hold    = NEVER;
    t_ca_free = NEVER;
  endfunction

  function automatic void rule(input bit holds, input string name, input longint t);
    if (!holds) fail($sformatf("%s broken at nCK %0d", name, t - TIME_BASE));
  endfunction

  function automatic void data_burst(input longint start, input string name);
    for (int i = 0; i < 4; i++) begin
      rule(start >= t_data_end[i] || start + BURST_NCK <= t_data_start[i], {
           name, " data bus overlap"}, start);
    end
    for (int i = 3; i > 0; i--) begin
      t_data_start[i] = t_data_start[i-1];
      t_data_end[i]   = t_data_end[i-1];
    end
    t_data_start[0] = start;
    t_data_end[0]   = start + BURST_NCK;
  endfunction

  function automatic longint later(input longint a, input longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic void close_rules(input int b, input longint t, input string name);
    rule(t >= t_act[b] + tm.t_ras, {name, " tRAS"}, t);
    rule(t >= t_rd[b] + tm.t_rtp, {name, " tRTP"}, t);
    rule(t >= t_wr[b] + tm.cwl + BURST_NCK + tm.t_wr, {name, " tWR"}, t);
  endfunction

  function automatic void check_command(input dram_cmd_t command, input longint t);
    int b;
    int g;
    bit two;
    raa_before = raa;
    b = int'(command.addr.bank);
    g = int'(bank_group(command.addr.bank));
    two = cmd_two_clocks(command.cmd);
    rule(t >= t_ca_free, "command on the second clock of a two-clock command (MC4)", t);
    t_ca_free = t + (two ? 2 : 1);
    rule(t >= t_hold, "tRFC, tMRD or tMRR", t);
    if (command.cmd == CMD_NOP) return;

    unique case (command.cmd)
      CMD_ACT: begin
        rule(!bank_open[b], "ACT to an open bank", t);
        rule(t >= t_rfmsb_end[b], "tRFMsb before ACT", t);
        if (cfg.rfm_enable) rule(raa[b] < int'(cfg.raammt), "ACT to a bank at RAAMMT", t);
        if (raa[b] < 1023) raa[b]++;
        rule(t >= t_idle[b], "tRP or auto-precharge before ACT", t);
        rule(t >= t_act[b] + tm.t_rc, "tRC", t);
        for (int h = 0; h < BANK_GROUPS; h++) begin
          if (h == g) rule(t >= t_act_group[h] + tm.t_rrd_l, "tRRD_L", t);
          else rule(t >= t_act_group[h] + tm.t_rrd_s, "tRRD_S", t);
        end
        rule(t >= t_act_window[3] + tm.t_faw, "tFAW", t);
        for (int i = 3; i > 0; i--) t_act_window[i] = t_act_window[i-1];
        t_act_window[0] = t;
        t_act_group[g]  = t;
        t_act[b]        = t;
        t_rd[b]         = NEVER;
        t_wr[b]         = NEVER;
        bank_open[b]    = 1'b1;
        bank_row[b]     = command.addr.row;
      end
      CMD_RD, CMD_RDA: begin
        rule(bank_open[b], "read of a closed bank", t);
        rule(bank_row[b] == command.addr.row, "read of a row that is not open", t);
        rule(t >= t_act[b] + tm.t_rcd, "tRCD before RD", t);
        for (int h = 0; h < BANK_GROUPS; h++) begin
          if (h == g) begin
            rule(t >= t_rd_group[h] + tm.t_ccd_l, "tCCD_L", t);
            rule(t >= t_wr_group[h] + tm.cwl + BURST_NCK + tm.t_wtr_l, "tWTR_L", t);
          end else begin
            rule(t >= t_rd_group[h] + tm.t_ccd_s, "tCCD_S", t);
            rule(t >= t_wr_group[h] + tm.cwl + BURST_NCK + tm.t_wtr_s, "tWTR_S", t);
          end
        end
        data_burst(t + tm.cl, "RD");
        t_rd_group[g] = t;
        t_rd[b]       = t;
        if (command.cmd == CMD_RDA) begin
          bank_open[b]  = 1'b0;
          t_auto_pre[b] = later(t + tm.t_rtp, t_act[b] + tm.t_ras);
          t_idle[b]     = t_auto_pre[b] + tm.t_rp;
        end
      end
      CMD_WR, CMD_WRA: begin
        rule(bank_open[b], "write to a closed bank", t);
        rule(bank_row[b] == command.addr.row, "write to a row that is not open", t);
        rule(t >= t_act[b] + tm.t_rcd, "tRCD before WR", t);
        for (int h = 0; h < BANK_GROUPS; h++) begin
          if (h == g) rule(t >= t_wr_group[h] + tm.t_ccd_l_wr, "tCCD_L_WR", t);
          else rule(t >= t_wr_group[h] + tm.t_ccd_s_wr, "tCCD_S_WR", t);
          rule(t >= t_rd_group[h] + tm.t_rtw, "tRTW", t);
        end
        data_burst(t + tm.cwl, "WR");
        t_wr_group[g] = t;
        t_wr[b]       = t;
        if (command.cmd == CMD_WRA) begin
          bank_open[b]  = 1'b0;
          t_auto_pre[b] = later(t + tm.cwl + BURST_NCK + tm.t_wr, t_act[b] + tm.t_ras);
          t_idle[b]     = t_auto_pre[b] + tm.t_rp;
        end
      end
      CMD_PRE: begin
        rule(bank_open[b], "PRE of a closed bank", t);
        close_rules(b, t, "PRE");
        bank_open[b] = 1'b0;
        t_idle[b]    = t + tm.t_rp;
      end
      CMD_PREAB: begin
        // a bank closed by RDA or WRA is still open until its precharge point
        for (int c = 0; c < DBANKS; c++) begin
          if (bank_open[c]) close_rules(c, t, "PREAB");
          rule(t >= t_auto_pre[c], "PREAB before the auto-precharge of a bank", t);
          bank_open[c] = 1'b0;
          if (t + tm.t_rp > t_idle[c]) t_idle[c] = t + tm.t_rp;
        end
      end
      CMD_REFAB, CMD_MRW, CMD_MRR, CMD_MPC: begin
        for (int c = 0; c < DBANKS; c++) begin
          rule(!bank_open[c], "REFAB, MRW, MRR or MPC with a bank open", t);
          rule(t >= t_idle[c], "tRP before REFAB, MRW, MRR or MPC", t);
        end
        unique case (command.cmd)
          CMD_REFAB: t_hold = t + tm.t_rfc;
          CMD_MRR:   t_hold = t + tm.t_mrr;
          default:   t_hold = t + tm.t_mrd;
        endcase
        if (command.cmd == CMD_REFAB) begin
          for (int c = 0; c < DBANKS; c++) raa[c] = later(raa[c] - int'(cfg.raa_ref_dec), 0);
        end
      end
      CMD_RFMAB: begin
        for (int c = 0; c < DBANKS; c++) begin
          rule(!bank_open[c], "RFMab with a bank open", t);
          rule(t >= t_idle[c], "tRP before RFMab", t);
          raa[c] = later(raa[c] - int'(cfg.raaimt), 0);
        end
        t_hold = t + tm.t_rfmab;
      end
      CMD_RFMSB: begin
        for (int c = b % 4; c < DBANKS; c += 4) begin
          rule(!bank_open[c], "RFMsb with a bank of its BA open", t);
          rule(t >= t_idle[c], "tRP before RFMsb", t);
          rule(t >= t_rfmsb_end[c], "RFMsb within tRFMsb of the last one", t);
          raa[c] = later(raa[c] - int'(cfg.raaimt), 0);
          t_rfmsb_end[c] = t + tm.t_rfmsb;
        end
      end
      default: fail($sformatf("unexpected command %s", command.cmd.name()));
    endcase
  endfunction

  // REFRESH OBLIGATION
  longint refresh_start = -1;  // nCK of the first tREFI interval
  longint refresh_ticks = 0;
  longint refreshes = 0;
  int owed_end[$];  // owed count at the end of each recent cycle
  int extra_pull_in = 0;  // software REFab allowed past the pull-in limit

  function automatic longint ticks_before(input longint t);
    if (refresh_start < 0 || t < refresh_start) return 0;
    return (t - refresh_start) / longint'(tm.t_refi);
  endfunction

  // EXPECTED MODE
  bit exp_drain = 1'b0;
  bit exp_write = 1'b0;

  // EVENT COUNTS
  int phase_seen[PHASES];
  int two_clock_phase3 = 0;
  int after_reserve = 0;
  int drain_enter = 0;
  int drain_exit_low = 0;
  int drain_exit_age = 0;
  int rmw_in_write = 0;
  int auto_pre = 0;
  int ref_postponed = 0;
  int ref_pulled = 0;
  int hw_refreshes = 0;
  int sw_done_count = 0;
  int idle_closes = 0;
  int reads_done = 0;
  int writes_done = 0;
  int longest_read_wait = 0;

  // REFRESH MANAGEMENT
  int rfm_issued = 0;
  int rfm_forced = 0;
  int rfm_pulses = 0;
  int rfm_forced_pulses = 0;
  int rfm_closes = 0;
  int rfmab_count = 0;
  int rfmsb_count = 0;

  function automatic bit rfm_close_ok(input dbank_t bank);
    if (!cfg.rfm_enable || cfg.rfm_all) return 1'b0;
    for (int c = int'(bank) % 4; c < DBANKS; c += 4) begin
      if (raa[c] >= int'(cfg.raammt)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // BACK-OFF MODEL
  // Cycle a is the first cycle of the alert on the DFI, one before the
  // scheduler sees it. RFMab commands count from the cycle after a.
  bit     abo_active = 1'b0;
  int     abo_need = 0;
  int     abo_seen = 0;
  longint abo_a = 0;
  longint abo_deadline = 0;
  int     abo_edges = 0;
  int     abo_pulses = 0;
  int     abo_done = 0;
  int     abo_longest = 0;
  bit     alert_request = 1'b0;
  int     alert_release_at = -1;
  bit     alert_seen_r = 1'b0;
  int     alert_rate = 0;  // per mille per cycle
  // The specification keeps a refresh at the limit only when alerts are at
  // least one tRFMab apart, so the DRAM model raises none sooner.
  int     alert_quiet_until = 0;

  function automatic void check_rfm(input dram_cmd_t command, input longint t);
    bit covered_imt;
    bit covered_mmt;
    covered_imt = 1'b0;
    covered_mmt = 1'b0;
    for (int c = 0; c < DBANKS; c++) begin
      if (command.cmd == CMD_RFMAB || c % 4 == int'(command.addr.bank) % 4) begin
        if (raa_before[c] >= int'(cfg.raaimt)) covered_imt = 1'b1;
        if (raa_before[c] >= int'(cfg.raammt)) covered_mmt = 1'b1;
      end
    end
    if (command.cmd == CMD_RFMSB) begin
      rfmsb_count++;
      if (!cfg.rfm_enable || cfg.rfm_all) fail("RFMsb without refresh management by RFMsb");
      if (!covered_imt) fail("RFMsb with no bank of its BA at RAAIMT");
    end else begin
      rfmab_count++;
      if (!(abo_active && abo_seen < abo_need) &&
          !(cfg.rfm_enable && cfg.rfm_all && covered_imt)) begin
        fail("RFMab with no bank at RAAIMT and no back-off owed");
      end
    end
    rfm_issued++;
    if (rfm_forced_event) begin
      rfm_forced++;
      if (!covered_mmt) fail("forced RFM with no bank it covers at RAAMMT");
    end
  endfunction

  // UPDATE MODEL
  int upd_rate = 0;  // per mille per idle cycle
  int upd_min = 4;
  int upd_max = 60;
  bit upd_prev = 1'b0;
  bit grant_prev = 1'b0;
  int upd_rise = 0;
  int upd_hold_until = -1;
  int upd_grants = 0;
  int upd_longest = 0;
  int upd_bound = 0;
  int upd_owed_max = -100;
  int gap_until = -1;  // last cycle of the refresh gap

  // Longest grant wait of the specification, in cycles
  function automatic int grant_bound();
    int wait_first;
    int hold;
    int rfms;
    wait_first = int'(later(later(tm.t_rfc, tm.t_rfmab), later(tm.t_mrd, tm.t_mrr)));
    wait_first = int'(later(wait_first, tm.cwl + BURST_NCK + tm.t_wr + tm.t_rp));
    wait_first = int'(later(wait_first, tm.t_ras + tm.t_rp));
    hold = int'(later(tm.t_rfc, tm.t_rfmab));
    rfms = cfg.prac_enable ? int'(cfg.abo_rfms == 0 ? 1 : cfg.abo_rfms) : 0;
    return 10 + rfms + (wait_first + 3) / 4 + (1 + rfms) * ((hold + 3) / 4);
  endfunction

  bit trace;

  // STEP CHECKS
  // At each rising edge: the decision of this cycle is checked against the
  // picks, the command decided in the last cycle against the timing table.
  typedef struct {
    bit         queue;      // issued from a queue
    bit         none;       // a no_dram read, no DRAM command
    dram_cmd_e  cmd;
    dram_addr_t addr;
    rd_tag_t    tag;
    bit         host_read;
  } expect_t;

  expect_t                  expect_r;
  bank_event_t              event_r;
  bit                       reset_event_r = 1'b0;
  bit                       last_reserve = 1'b0;
  bit                       host_ok_r = 1'b0;
  bit                       waiting_r            [$];
  logic        [DBANKS-1:0] hit_pending_r;
  sw_cmd_t                  sw_cmd_r;
  bit                       sw_valid_r = 1'b0;
  bit                       dfi_ready_r = 1'b0;
  bit                       dfi_reset_r = 1'b0;
  bit                       adaptive_r = 1'b0;

  always @(posedge clk) begin
    expect_t  expect_now;
    longint   t;
    int       owed;
    longint   ticks;
    bit       ret_free_now;
    q_issue_t rd_issue_now;
    q_issue_t wr_issue_now;
    bit       write_mode_now;
    bit       dram_ready;

    dram_ready = dfi_ready && dfi_reset_n;
    if (!rst_n) begin
      expect_r   = '{queue: 1'b0, none: 1'b1, cmd: CMD_NONE, addr: '0, tag: '0, host_read: 1'b0};
      event_r    = '0;
      reset_event_r = 1'b0;
      host_ok_r  = 1'b0;
      sw_valid_r = 1'b0;
      dfi_reset_r = 1'b0;
      ret_free <= 1'b0;
    end else begin
      // COMMAND OF THE LAST CYCLE
      t = longint'(cycle - 1) * PHASES + longint'(cmd.phase);
      if (cmd.cmd != CMD_NONE) begin
        if (trace) begin
          $display("%0d: %s bank %0d row %h phase %0d nCK %0d", cycle - 1, cmd.cmd.name(),
                   cmd.addr.bank, cmd.addr.row, cmd.phase, t);
        end
        phase_seen[cmd.phase]++;
        if (last_reserve) after_reserve++;
        if (!dfi_reset_r) fail($sformatf("%s driven while dfi_reset_n is low", cmd.cmd.name()));
        check_command(cmd, t + TIME_BASE);
      end
      last_reserve = (cmd.cmd != CMD_NONE) && cmd_two_clocks(cmd.cmd) && cmd.phase == 2'd3;
      if (last_reserve) two_clock_phase3++;

      if (event_r.act != (cmd.cmd == CMD_ACT) ||
          event_r.pre != (cmd.cmd inside {CMD_PRE, CMD_RDA, CMD_WRA, CMD_PREAB} || reset_event_r) ||
          event_r.all != (cmd.cmd == CMD_PREAB || reset_event_r)) begin
        fail($sformatf("bank event does not match %s", cmd.cmd.name()));
      end
      if ((event_r.act || (event_r.pre && !event_r.all)) && event_r.bank != cmd.addr.bank) begin
        fail("bank event on another bank");
      end

      // DRAM reset closes every bank
      if (reset_event_r) begin
        for (int b = 0; b < DBANKS; b++) begin
          bank_open[b]  = 1'b0;
          t_auto_pre[b] = NEVER;
        end
      end
      for (int b = 0; b < DBANKS; b++) begin
        if (open_valid[b] != bank_open[b]) fail($sformatf("open flag of bank %0d", b));
        if (bank_open[b] && open_row[b] != bank_row[b]) fail($sformatf("open row of bank %0d", b));
      end

      if (expect_r.queue) begin
        if (expect_r.none) begin
          if (cmd.cmd != CMD_NONE) fail("command placed for a read that needs no DRAM");
        end else begin
          if (cmd.cmd != expect_r.cmd) begin
            fail($sformatf("queue command %s placed as %s", expect_r.cmd.name(), cmd.cmd.name()));
          end
          if (cmd.addr.bank != expect_r.addr.bank ||
              (cmd.cmd != CMD_PRE && cmd.addr.row != expect_r.addr.row) ||
              (cmd.cmd inside {CMD_RD, CMD_RDA, CMD_WR, CMD_WRA} &&
               cmd.addr.col != expect_r.addr.col)) begin
            fail("queue command with another address");
          end
          if (cmd.cmd inside {CMD_RD, CMD_RDA} && cmd.tag != expect_r.tag) fail("read tag");
        end
      end else if (cmd.cmd != CMD_NONE) begin
        if (sw_cmd_done) begin
          if (!sw_valid_r) fail("software done without a command");
          if (cmd.cmd != (sw_cmd_r.cmd inside {CMD_MRW, CMD_MRR, CMD_MPC, CMD_PREAB, CMD_REFAB} ?
                          sw_cmd_r.cmd : CMD_NOP)) begin
            fail($sformatf("software %s placed as %s", sw_cmd_r.cmd.name(), cmd.cmd.name()));
          end
          if (cmd.cmd inside {CMD_MRW, CMD_MRR} && cmd.mr_addr != sw_cmd_r.mr_addr)
            fail("MR address");
          if (cmd.cmd inside {CMD_MRW, CMD_MPC} && cmd.op != sw_cmd_r.op)
            fail("MRW or MPC operand");
          if (cmd.cmd == CMD_MRR && cmd.tag.kind != RD_MRR) fail("MRR tag");
          sw_done_count++;
        end else if (cmd.cmd == CMD_PRE && rfm_close_ok(cmd.addr.bank)) begin
          rfm_closes++;
        end else if (cmd.cmd == CMD_PRE) begin
          if (!adaptive_r) fail("idle precharge with the open page policy");
          if (hit_pending_r[cmd.addr.bank]) fail("idle precharge of a bank with a queued hit");
          idle_closes++;
        end else if (cmd.cmd inside {CMD_RFMAB, CMD_RFMSB}) begin
          check_rfm(cmd, t);
        end else if (!(cmd.cmd inside {CMD_PREAB, CMD_REFAB})) begin
          fail($sformatf("%s placed with no queue issue and no software command", cmd.cmd.name()));
        end
      end else if (sw_cmd_done) begin
        if (!(sw_cmd_r.cmd == CMD_NOP && !dfi_ready_r)) fail("software done without a command");
        sw_done_count++;
      end

      // REFRESH
      if (cmd.cmd == CMD_REFAB) begin
        ticks = ticks_before(t);
        owed  = int'(ticks - refreshes);
        if (!sw_cmd_done && refresh_start >= 0) begin
          hw_refreshes++;
          if (owed >= int'(REF_POSTPONE_MAX)) ref_postponed++;
          else begin
            ref_pulled++;
            // an update request lets a refresh go at one below the limit
            if (waiting_r.size() >= 2 && waiting_r[$-1] && owed_end.size() >= 1 &&
                owed_end[$] < int'(REF_POSTPONE_MAX) &&
                !(upd_prev && owed_end[$] >= int'(REF_POSTPONE_MAX) - 1)) begin
              fail("refresh pulled in while reads wait");
            end
          end
        end
        refreshes++;
        if (refresh_start >= 0 &&
            ticks - refreshes < -longint'(REF_POSTPONE_MAX) - longint'(extra_pull_in)) begin
          fail("more than four refreshes pulled in");
        end
      end
      if (refresh_start >= 0) begin
        // every tick in the last cycle, against refreshes placed before it
        for (
            longint k = ticks_before(longint'(cycle - 1) * PHASES - 1) + 1;
            k <= ticks_before(longint'(cycle) * PHASES - 1);
            k++
        ) begin
          longint tick_time;
          longint done;
          tick_time = refresh_start + k * longint'(tm.t_refi);
          done = refreshes - ((cmd.cmd == CMD_REFAB && t >= tick_time) ? 1 : 0);
          if (k - done > longint'(REF_POSTPONE_MAX)) begin
            fail($sformatf("refresh owed %0d at nCK %0d", k - done, tick_time));
          end
        end
        owed_end.push_back(int'(ticks_before(longint'(cycle) * PHASES - 1) - refreshes));
      end else begin
        owed_end.push_back(0);
      end
      if (owed_end.size() > 4) void'(owed_end.pop_front());
      if (cfg.refresh_enable && cfg.normal_mode && dram_ready && refresh_start < 0) begin
        refresh_start = longint'(cycle) * PHASES;
      end
      if (!(cfg.refresh_enable && dram_ready)) begin
        refresh_start = -1;
        refreshes     = 0;
      end

      // REFRESH MANAGEMENT EVENTS
      if (rfm_event != (cmd.cmd inside {CMD_RFMAB, CMD_RFMSB})) fail("RFM event pulse");
      rfm_pulses += int'(rfm_event);
      rfm_forced_pulses += int'(rfm_forced_event);
      abo_pulses += int'(backoff_event);

      // REFRESH GAP
      if (refresh_gap != (cycle - 1 <= gap_until)) begin
        fail($sformatf("refresh gap %0d, expected %0d", refresh_gap, cycle - 1 <= gap_until));
      end
      if (cmd.cmd == CMD_REFAB)
        gap_until = cycle - 1 + (int'(cmd.phase) + int'(tm.t_rfc) + 3) / 4 - 1;
      if (cmd.cmd == CMD_RFMAB) begin
        gap_until = cycle - 1 + (int'(cmd.phase) + int'(tm.t_rfmab) + 3) / 4 - 1;
      end

      // UPDATE WINDOW
      if (upd_grant) begin
        if (!upd_prev) fail("update grant without a request in the cycle before");
        if (cmd.cmd != CMD_NONE)
          fail($sformatf("%s placed during an update window", cmd.cmd.name()));
        for (int b = 0; b < DBANKS; b++) begin
          if (bank_open[b]) fail("bank open during an update window");
          if (t_auto_pre[b] > longint'(cycle - 1) * PHASES + TIME_BASE) begin
            fail($sformatf("bank %0d waits for its auto-precharge during an update window", b));
          end
        end
        if (abo_active) abo_deadline++;
      end
      if (upd_grant && !grant_prev) begin
        int owed_now;
        int waited;
        waited   = cycle - 1 - upd_rise;
        owed_now = int'(ticks_before(longint'(cycle) * PHASES - 1) - refreshes);
        upd_grants++;
        if (waited > upd_longest) upd_longest = waited;
        if (owed_now > upd_owed_max) upd_owed_max = owed_now;
        if (refresh_start >= 0 && owed_now > int'(REF_POSTPONE_MAX) - 1) begin
          fail($sformatf("update granted with %0d refreshes owed", owed_now));
        end
        if (abo_active) fail("update granted with back-off RFMs owed");
        upd_bound = grant_bound();
        if (waited > upd_bound) begin
          fail($sformatf("update granted after %0d cycles, bound %0d", waited, upd_bound));
        end
      end
      if (upd_req && !upd_prev) upd_rise = cycle - 1;
      upd_prev   = upd_req;
      grant_prev = upd_grant;

      // BACK-OFF
      if (abo_active) begin
        if (cmd.cmd == CMD_RFMAB && cycle - 1 > abo_a + 1) begin
          abo_seen++;
          if (abo_seen == abo_need) begin
            abo_active = 1'b0;
            abo_done++;
            if (int'(cycle - 1 - abo_a) > abo_longest) abo_longest = int'(cycle - 1 - abo_a);
            alert_release_at  = cycle + $urandom_range(1, 4);
            alert_quiet_until = alert_release_at + (int'(tm.t_rfmab) + 3) / 4 + 8;
          end
        end
        if (abo_active && cycle - 1 > abo_deadline) begin
          fail($sformatf(
               "%0d of %0d back-off RFMab by the deadline, alert at cycle %0d",
               abo_seen,
               abo_need,
               abo_a
               ));
        end
        if (abo_active && cmd.cmd == CMD_ACT && cycle - 1 > abo_a + longint'(cfg.abo_window)) begin
          fail("ACT after the back-off deadline with RFMab owed");
        end
      end
      // A hold that a command up to cycle a + 2 started moves the deadline,
      // because the scheduler sees the alert only in cycle a + 1.
      if (abo_active && cycle - 1 == abo_a + 2) begin
        longint hold_left;
        hold_left = t_hold - TIME_BASE - (abo_a + 3) * PHASES;
        if (hold_left > 0) abo_deadline += (hold_left + 3) / 4;
      end
      if (alert && !alert_seen_r && cfg.prac_enable) begin
        abo_edges++;
        abo_active   = 1'b1;
        abo_need     = (cfg.abo_rfms == 0) ? 1 : int'(cfg.abo_rfms);
        abo_seen     = 0;
        abo_a        = cycle - 2;
        abo_deadline = abo_a + longint'(cfg.abo_window);
      end
      alert_seen_r = alert;

      // MODE
      if (write_mode != exp_write)
        fail($sformatf("write mode %0d, expected %0d", write_mode, exp_write));
      if (!dram_ready) exp_drain = 1'b0;
      else if (exp_drain) begin
        if (rdq_over_age) begin
          exp_drain = 1'b0;
          drain_exit_age++;
        end else if (wrq_count <= (WRQ_W + 1)'(cfg.drain_low)) begin
          exp_drain = 1'b0;
          drain_exit_low++;
        end
      end else if (wrq_count >= (WRQ_W + 1)'(cfg.drain_high) && !rdq_over_age) begin
        exp_drain = 1'b1;
        drain_enter++;
      end
      exp_write  = exp_drain || (dram_ready && !rdq_host_waiting && wrq_count != '0);

      // DECISION OF THIS CYCLE
      expect_now = '{queue: 1'b0, none: 1'b0, cmd: CMD_NONE, addr: '0, tag: '0, host_read: 1'b0};
      if (rdq_issue.valid && wrq_issue.valid) fail("both queues issued");
      if ((rdq_issue.valid || wrq_issue.valid) && !(host_ok_r && dfi_reset_n)) begin
        fail("queue command before the DFI is ready");
      end
      if (rdq_issue.valid) begin
        if (!rdq_pick.valid || rdq_issue.entry != rdq_pick.entry || rdq_issue.need != rdq_pick.need) begin
          fail("read queue issue differs from its pick");
        end
        if (write_mode && !rdq_pick.kept) fail("host read in write mode");
        expect_now.queue = 1'b1;
        expect_now.addr = rdq_pick.addr;
        expect_now.host_read = !rdq_pick.kept && rdq_pick.need == NEED_CAS;
        if (rdq_pick.no_dram) expect_now.none = 1'b1;
        else begin
          unique case (rdq_pick.need)
            NEED_ACT: expect_now.cmd = CMD_ACT;
            NEED_PRE: expect_now.cmd = CMD_PRE;
            default: begin
              expect_now.cmd = (cfg.adaptive_page && rdq_pick.last_hit &&
                                !wrq_hit_pending[rdq_pick.addr.bank]) ? CMD_RDA : CMD_RD;
            end
          endcase
        end
        expect_now.tag = rdq_pick.kept ? rdq_pick.tag : '{
            kind: RD_HOST,
            index: WRQ_W'(next_line)
        };
        if (expect_now.host_read) begin
          if (issue_slot != ret_idx_t'(next_line)) fail("return line out of ring order");
          if (lines_used >= int'(RET_LINES)) fail("host read with no free return line");
        end
      end
      if (wrq_issue.valid) begin
        if (!write_mode) fail("write queue command in read mode");
        if (!wrq_pick.valid || wrq_issue.entry != wrq_pick.entry || wrq_issue.need != wrq_pick.need) begin
          fail("write queue issue differs from its pick");
        end
        expect_now.queue = 1'b1;
        expect_now.addr  = wrq_pick.addr;
        unique case (wrq_pick.need)
          NEED_ACT: expect_now.cmd = CMD_ACT;
          NEED_PRE: expect_now.cmd = CMD_PRE;
          default: begin
            expect_now.cmd = (cfg.adaptive_page && wrq_pick.last_hit &&
                              !rdq_hit_pending[wrq_pick.addr.bank]) ? CMD_WRA : CMD_WR;
          end
        endcase
      end
      if (slot_free != (lines_used < int'(RET_LINES))) fail("slot free flag");
      expect_r      = expect_now;
      event_r       = bank_event;
      reset_event_r = !dfi_reset_n;
      hit_pending_r = rdq_hit_pending | wrq_hit_pending;
      adaptive_r    = cfg.adaptive_page;
      host_ok_r     = dram_ready;
      sw_cmd_r      = sw_cmd;
      sw_valid_r    = sw_cmd_valid && !sw_cmd_done;
      dfi_ready_r   = dram_ready;
      // the DFI unit drives dfi_reset_n one cycle late
      dfi_reset_r   = dfi_reset_n;
      waiting_r.push_back(rdq_host_waiting);
      if (waiting_r.size() > 4) void'(waiting_r.pop_front());
      ret_free_now   = ret_free;

      // MODEL UPDATE AFTER THE EDGE
      rd_issue_now   = rdq_issue;
      wr_issue_now   = wrq_issue;
      write_mode_now = write_mode;
      #1;
      if (ret_free_now) lines_used--;
      if (rd_issue_now.valid && rd_issue_now.need == NEED_CAS) begin
        int i;
        i = int'(rd_issue_now.entry);
        if (rdq[i].kept) begin
          if (write_mode_now) rmw_in_write++;
          wrq[int'(rdq[i].tag.index)].rmw_ready_at = cycle + 20 + $urandom_range(10);
        end else begin
          if (cycle - rdq[i].born > longest_read_wait) longest_read_wait = cycle - rdq[i].born;
          lines_used++;
          line_free_at.push_back(cycle + 4 + $urandom_range(ret_delay_max));
          next_line = (next_line + 1) % RET_LINES;
          reads_done++;
        end
        if (expect_r.cmd == CMD_RDA) auto_pre++;
        rdq[i].valid = 1'b0;
      end
      if (wr_issue_now.valid && wr_issue_now.need == NEED_CAS) begin
        if (expect_r.cmd == CMD_WRA) auto_pre++;
        wrq[int'(wr_issue_now.entry)].valid = 1'b0;
        writes_done++;
      end
      for (int i = 0; i < WRQ_ENTRIES; i++) begin
        if (wrq[i].valid && wrq[i].rmw_wait && wrq[i].rmw_ready_at != 0 &&
            cycle >= wrq[i].rmw_ready_at) begin
          wrq[i].rmw_wait = 1'b0;
        end
        if (wrq[i].valid && cycle - wrq[i].born > int'(WAIT_LIMIT)) fail("write waited too long");
      end
      for (int i = 0; i < RDQ_ENTRIES; i++) begin
        if (rdq[i].valid && cycle - rdq[i].born > int'(WAIT_LIMIT)) fail("read waited too long");
      end

      ret_free <= 1'b0;
      if (line_free_at.size() > 0 && line_free_at[0] <= cycle) begin
        void'(line_free_at.pop_front());
        ret_free <= 1'b1;
      end

      if (rd_rate > 0 && $urandom_range(999) < rd_rate) begin
        void'(push_read(random_addr(), $urandom_range(999) < fwd_rate));
      end
      if (wr_rate > 0 && $urandom_range(999) < wr_rate) begin
        void'(push_write(random_addr(), $urandom_range(999) < rmw_rate));
      end
    end
    cycle++;
    if (cycle > WATCHDOG) fail("watchdog expired");
  end

  // ALERT AND UPDATE DRIVERS
  // The alert rises on request or at random and falls a few cycles after the
  // last RFMab that the back-off needs, as the DRAM would do. An update request
  // is held for a random window once granted.
  bit upd_request = 1'b0;

  always @(negedge clk) begin
    if (!rst_n) begin
      alert   = 1'b0;
      upd_req = 1'b0;
    end else begin
      if (!alert && cycle >= alert_quiet_until &&
          (alert_request || (alert_rate > 0 && !abo_active && $urandom_range(
              999
          ) < alert_rate))) begin
        alert = 1'b1;
        alert_request = 1'b0;
      end else if (alert && alert_release_at >= 0 && cycle >= alert_release_at) begin
        alert = 1'b0;
        alert_release_at = -1;
      end
      if (!upd_req) begin
        if (upd_request || (upd_rate > 0 && $urandom_range(999) < upd_rate)) begin
          upd_req = 1'b1;
          upd_request = 1'b0;
        end
      end else if (upd_grant && upd_hold_until < 0) begin
        upd_hold_until = cycle + $urandom_range(upd_min, upd_max);
      end else if (upd_hold_until >= 0 && cycle >= upd_hold_until) begin
        upd_req = 1'b0;
        upd_hold_until = -1;
      end
    end
  end

  // TASKS
  // Tasks change inputs at the falling edge only, away from the sampling edge.
  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic settle(input string phase, input int limit);
    int start;
    start   = cycle;
    rd_rate = 0;
    wr_rate = 0;
    while (rd_host_count() != 0 || wr_entry_count() != 0 || kept_busy()) begin
      @(negedge clk);
      if (cycle - start > limit) fail($sformatf("%s: queues did not empty", phase));
    end
  endtask

  task automatic software(input dram_cmd_e command, input logic [7:0] mr_addr, input logic [7:0] op,
                          input int limit);
    int start;
    int done_before;
    @(negedge clk);
    sw_cmd_valid = 1'b1;
    sw_cmd       = '{cmd: command, mr_addr: mr_addr, op: op};
    done_before  = sw_done_count;
    start        = cycle;
    while (!sw_cmd_done) begin
      @(negedge clk);
      if (cycle - start > limit) fail($sformatf("software %s not done", command.name()));
    end
    sw_cmd_valid = 1'b0;
    @(posedge clk);
    #2;
    if (sw_done_count != done_before + 1) fail("software command counted twice or not at all");
  endtask

  task automatic default_config();
    cfg                = '0;
    cfg.timing         = TIMING_RESET;
    cfg.drain_high     = DRAIN_HIGH_RESET;
    cfg.drain_low      = DRAIN_LOW_RESET;
    cfg.age_limit      = AGE_LIMIT_RESET;
    cfg.adaptive_page  = 1'b1;
    cfg.refresh_enable = 1'b0;
    cfg.normal_mode    = 1'b0;
    cfg.raaimt         = RAAIMT_RESET;
    cfg.raammt         = RAAMMT_RESET;
    cfg.raa_ref_dec    = RAA_REF_DEC_RESET;
    cfg.abo_rfms       = ABO_RFMS_RESET;
    cfg.abo_window     = ABO_WINDOW_RESET;
    tm                 = cfg.timing;
  endtask

  // Odd values around the defaults. tRTW stays clear of the read burst on the
  // bus, which the scheduler enforces whatever the register says.
  task automatic odd_timing();
    mc_timing_t value;
    value            = TIMING_RESET;
    value.t_rcd      = 8'(21 + 2 * $urandom_range(4));
    value.t_rp       = 8'(21 + 2 * $urandom_range(4));
    value.t_ras      = 8'(33 + 2 * $urandom_range(10));
    value.t_rc       = value.t_ras + value.t_rp + 8'($urandom_range(3));
    value.t_rrd_s    = 8'(5 + 2 * $urandom_range(2));
    value.t_rrd_l    = value.t_rrd_s + 8'($urandom_range(5));
    value.t_faw      = 8'(27 + 2 * $urandom_range(6));
    value.t_ccd_s    = 8'(5 + $urandom_range(5));
    value.t_ccd_l    = 8'(9 + 2 * $urandom_range(3));
    value.t_ccd_s_wr = 8'(7 + $urandom_range(4));
    value.t_ccd_l_wr = 8'(17 + 2 * $urandom_range(8));
    value.t_wtr_s    = 8'(3 + 2 * $urandom_range(1));
    value.t_wtr_l    = 8'(11 + 2 * $urandom_range(3));
    value.t_rtw      = 8'(3 + $urandom_range(15));
    value.t_rtp      = 8'(9 + 2 * $urandom_range(3));
    value.t_wr       = 8'(31 + 2 * $urandom_range(10));
    value.t_rfc      = 10'(201 + 2 * $urandom_range(40));
    value.t_refi     = 16'(2001 + 2 * $urandom_range(200));
    value.t_mrd      = 8'(13 + 2 * $urandom_range(6));
    value.t_mrr      = 8'(9 + 2 * $urandom_range(6));
    value.cl         = 8'(23 + 2 * $urandom_range(2));
    value.cwl        = value.cl - 8'(2 + $urandom_range(2));
    @(negedge clk);
    cfg.timing = value;
    tm         = value;
    $display("odd timing: tRCD %0d tRP %0d tRAS %0d tRC %0d tRRD %0d/%0d tFAW %0d tCCD %0d/%0d",
             value.t_rcd, value.t_rp, value.t_ras, value.t_rc, value.t_rrd_s, value.t_rrd_l,
             value.t_faw, value.t_ccd_s, value.t_ccd_l);
  endtask

  task automatic traffic(input string name, input int cycles, input int reads, input int writes,
                         input int rmw, input int fwd);
    int reads_before;
    int writes_before;
    reads_before  = reads_done;
    writes_before = writes_done;
    @(negedge clk);
    rd_rate  = reads;
    wr_rate  = writes;
    rmw_rate = rmw;
    fwd_rate = fwd;
    wait_cycles(cycles);
    settle(name, 20000);
    $display("%s: %0d reads, %0d writes", name, reads_done - reads_before,
             writes_done - writes_before);
    if (reads > 0 && reads_done == reads_before) fail({name, ": no read issued"});
    if (writes > 0 && writes_done == writes_before) fail({name, ": no write issued"});
  endtask

  // INIT MODE AND SOFTWARE COMMANDS
  task automatic check_init_mode();
    int reads_before;
    // NOP goes without the DFI, the rest wait for it
    software(CMD_NOP, 8'h00, 8'h00, 5);
    reads_before = reads_done;
    @(negedge clk);
    void'(push_read('{bank: 5'd3, row: 16'h0042, col: 7'd1}, 1'b0));
    sw_cmd_valid = 1'b1;
    sw_cmd       = '{cmd: CMD_MRW, mr_addr: 8'h0d, op: 8'h21};
    wait_cycles(30);
    if (sw_done_count != 1) fail("MRW placed before the DFI was ready");
    if (reads_done != reads_before || open_valid != '0)
      fail("read served before the DFI was ready");
    @(negedge clk);
    sw_cmd_valid = 1'b0;
    dfi_ready    = 1'b1;

    // the queues are served in init mode too, between software commands
    software(CMD_MRW, 8'h0d, 8'h21, 40);
    software(CMD_MRW, 8'h02, 8'h07, 40);
    software(CMD_MPC, 8'h00, 8'h05, 40);
    software(CMD_MRR, 8'h19, 8'h00, 40);
    software(CMD_MRR, 8'h1a, 8'h00, 40);
    software(CMD_PREAB, 8'h00, 8'h00, 40);
    software(CMD_REFAB, 8'h00, 8'h00, 40);
    software(CMD_REFAB, 8'h00, 8'h00, 200);
    software(CMD_NOP, 8'h00, 8'h00, 200);
    software(CMD_MRW, 8'h0e, 8'h01, 200);
    wait_cycles(20);
    if (reads_done != reads_before + 1) fail("queued read not served in init mode");

    @(negedge clk);
    cfg.normal_mode = 1'b1;
    settle("first read after init", 200);

    // software commands in normal mode with banks open
    void'(push_read('{bank: 5'd1, row: 16'h0101, col: 7'd1}, 1'b0));
    void'(push_read('{bank: 5'd1, row: 16'h0101, col: 7'd2}, 1'b0));
    void'(push_read('{bank: 5'd9, row: 16'h0202, col: 7'd3}, 1'b0));
    void'(push_read('{bank: 5'd9, row: 16'h0202, col: 7'd4}, 1'b0));
    @(negedge clk);
    cfg.adaptive_page = 1'b0;
    settle("open banks", 200);
    if (open_valid == '0) fail("no bank left open with the open page policy");
    software(CMD_MRW, 8'h0d, 8'h22, 200);
    if (open_valid != '0) fail("MRW with banks open");
    @(negedge clk);
    cfg.adaptive_page = 1'b1;
    $display("init mode: %0d software commands done", sw_done_count);
  endtask

  // SOFTWARE COMMAND IN DRAM RESET
  // Init mode, DFI init complete, dfi_reset_n cleared. An MRW written then and
  // a queued read must wait with the slot busy until dfi_reset_n is set again.
  task automatic check_dram_reset();
    int reads_before;
    int done_before;
    int start;
    settle("DRAM reset", 2000);
    @(negedge clk);
    cfg.normal_mode = 1'b0;
    dfi_reset_n     = 1'b0;
    wait_cycles(4);
    reads_before = reads_done;
    done_before  = sw_done_count;
    void'(push_read('{bank: 5'd12, row: 16'h0461, col: 7'd2}, 1'b0));
    sw_cmd_valid = 1'b1;
    sw_cmd       = '{cmd: CMD_MRW, mr_addr: 8'h21, op: 8'h5a};
    for (int i = 0; i < 40; i++) begin
      @(negedge clk);
      if (sw_cmd_done || sw_done_count != done_before) fail("MRW placed while dfi_reset_n was low");
    end
    if (reads_done != reads_before) fail("read served while dfi_reset_n was low");
    dfi_reset_n = 1'b1;
    start       = cycle;
    while (!sw_cmd_done) begin
      @(negedge clk);
      if (cycle - start > 40) fail("MRW not placed after dfi_reset_n was set");
    end
    sw_cmd_valid = 1'b0;
    $display("DRAM reset: MRW and read held for 40 cycles, MRW on the DFI %0d cycles after the set",
             cycle - 1 - start);
    settle("after DRAM reset", 200);
    if (reads_done != reads_before + 1) fail("read not served after dfi_reset_n was set");
    @(negedge clk);
    cfg.normal_mode = 1'b1;
  endtask

  // BANKS OVER A DRAM RESET
  // Bank 9 is left open by the open page policy, then dfi_reset_n is cleared.
  // An update requested then must be granted with no PREAB, and reads to the
  // old row must wait and then open it again with an ACT.
  task automatic check_reset_closes_banks();
    int reads_before;
    int start;
    settle("banks over a DRAM reset", 2000);
    @(negedge clk);
    cfg.adaptive_page = 1'b0;
    void'(push_read('{bank: 5'd9, row: 16'h0050, col: 7'd1}, 1'b0));
    settle("bank 9 opened", 200);
    wait_cycles(20);
    if (!bank_open[9]) fail("bank 9 not left open by the open page policy");

    @(negedge clk);
    cfg.normal_mode = 1'b0;
    dfi_reset_n     = 1'b0;
    reads_before    = reads_done;
    for (int i = 0; i < 6; i++) begin
      void'(push_read('{bank: 5'd9, row: 16'h0050, col: 7'(2 + i)}, 1'b0));
    end
    wait_cycles(4);
    upd_min     = 10;
    upd_max     = 20;
    upd_request = 1'b1;
    start       = cycle;
    while (!upd_grant) begin
      @(negedge clk);
      if (cycle - start > 200) fail("update requested in DRAM reset with a bank open not granted");
    end
    $display("DRAM reset: update granted %0d cycles after the request", cycle - start);
    for (int i = 0; i < 100 && upd_req; i++) @(negedge clk);
    if (upd_req) fail("update window in DRAM reset not ended");
    wait_cycles(20);
    if (reads_done != reads_before) fail("read served while dfi_reset_n was low");

    dfi_reset_n = 1'b1;
    settle("reads over a DRAM reset", 500);
    if (reads_done != reads_before + 6) fail("reads queued over a DRAM reset not served");
    @(negedge clk);
    cfg.normal_mode   = 1'b1;
    cfg.adaptive_page = 1'b1;
    upd_min           = 4;
    upd_max           = 60;
  endtask

  // AUTO-PRECHARGE BEFORE A PREAB OR AN UPDATE WINDOW
  // A bank closed by RDA or WRA is open until its precharge point. A software
  // PREAB, the PREAB of a refresh and an update grant that fall due within tRAS
  // of the ACT or within write recovery must wait for that point, which the
  // checker holds.
  function automatic bit command_seen(input dram_cmd_e command, input dbank_t bank);
    if (cmd.cmd != command) return 1'b0;
    if (!(command inside {CMD_ACT, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA, CMD_PRE})) return 1'b1;
    return cmd.addr.bank == bank;
  endfunction

  task automatic wait_command(input dram_cmd_e command, input dbank_t bank, input int limit,
                              output longint nck);
    int start;
    bit seen;
    start = cycle;
    seen  = 1'b0;
    while (!seen) begin
      @(negedge clk);
      if (cycle - start > limit) fail($sformatf("no %s to bank %0d", command.name(), bank));
      seen = command_seen(command, bank);
    end
    nck = longint'(cycle - 1) * PHASES + longint'(cmd.phase);
  endtask

  task automatic check_auto_precharge();
    longint t_open;
    longint t_close;
    longint point;
    longint t_due;
    longint t_done;
    longint tick;
    int     dummy;
    int     start;

    // software PREAB right after an RDA
    settle("auto-precharge", 2000);
    wait_cycles(60);
    @(negedge clk);
    void'(push_read('{bank: 5'd6, row: 16'h0510, col: 7'd3}, 1'b0));
    wait_command(CMD_ACT, 5'd6, 20, t_open);
    wait_command(CMD_RDA, 5'd6, 40, t_close);
    point        = later(t_close + tm.t_rtp, t_open + tm.t_ras);
    t_due        = longint'(cycle) * PHASES;
    sw_cmd_valid = 1'b1;
    sw_cmd       = '{cmd: CMD_PREAB, mr_addr: '0, op: '0};
    wait_command(CMD_PREAB, '0, 60, t_done);
    sw_cmd_valid = 1'b0;
    $display("software PREAB: due at ACT + %0d nCK, placed at ACT + %0d, precharge point ACT + %0d",
             t_due - t_open, t_done - t_open, point - t_open);
    if (t_due >= point) fail("software PREAB case not built");

    // refresh PREAB right after an RDA, with another bank open. A write entry
    // that never completes keeps bank 9 open and out of the idle precharge.
    settle("auto-precharge", 2000);
    @(negedge clk);
    dummy = free_wr_slot();
    wrq[dummy] = '{
        valid: 1'b1,
        addr: '{bank: 5'd9, row: 16'h0620, col: 7'd1},
        rmw_wait: 1'b1,
        rmw_ready_at: 0,
        born: cycle,
        seq: next_seq
    };
    next_seq++;
    void'(push_read('{bank: 5'd9, row: 16'h0620, col: 7'd2}, 1'b0));
    wait_command(CMD_RD, 5'd9, 40, t_done);
    cfg.refresh_enable = 1'b1;
    wait_cycles(3);
    if (refresh_start < 0) fail("refresh clock not started");
    tick = refresh_start + (ticks_before(longint'(cycle) * PHASES) + 1) * longint'(tm.t_refi);
    while (longint'(cycle + 1) * PHASES < tick) @(negedge clk);
    void'(push_read('{bank: 5'd14, row: 16'h0730, col: 7'd4}, 1'b0));
    wait_command(CMD_ACT, 5'd14, 20, t_open);
    wait_command(CMD_RDA, 5'd14, 40, t_close);
    point = later(t_close + tm.t_rtp, t_open + tm.t_ras);
    wait_command(CMD_PREAB, '0, 60, t_done);
    wait_command(CMD_REFAB, '0, 60, t_due);
    $display("refresh PREAB: tick at ACT + %0d nCK, placed at ACT + %0d, precharge point ACT + %0d",
             tick - t_open, t_done - t_open, point - t_open);
    if (tick >= point || t_done < t_close) fail("refresh PREAB case not built");
    @(negedge clk);
    cfg.refresh_enable = 1'b0;
    wrq[dummy].valid   = 1'b0;

    // PHY update request right after a WRA
    settle("auto-precharge", 2000);
    wait_cycles(60);
    @(negedge clk);
    void'(push_write('{bank: 5'd21, row: 16'h0840, col: 7'd5}, 1'b0));
    wait_command(CMD_ACT, 5'd21, 200, t_open);
    wait_command(CMD_WRA, 5'd21, 40, t_close);
    point       = later(t_close + tm.cwl + BURST_NCK + tm.t_wr, t_open + tm.t_ras);
    t_due       = longint'(cycle) * PHASES;
    upd_min     = 4;
    upd_max     = 8;
    upd_request = 1'b1;
    start       = cycle;
    while (!upd_grant) begin
      @(negedge clk);
      if (cycle - start > 200) fail("update after a WRA not granted");
    end
    t_done = longint'(cycle - 1) * PHASES;
    for (int i = 0; i < 200 && upd_req; i++) @(negedge clk);
    $display("update grant: requested at WRA + %0d nCK, granted at WRA + %0d, point WRA + %0d",
             t_due - t_close, t_done - t_close, point - t_close);
    if (t_due >= point) fail("update after a WRA case not built");
    settle("auto-precharge", 2000);
  endtask

  // IDLE READ LATENCY
  // A read that shows as the pick in cycle n must be the ACT registered at
  // the end of cycle n, on o_cmd in cycle n+1.
  task automatic check_idle_latency();
    for (int i = 0; i < 4; i++) begin
      dram_addr_t addr;
      int         pushed;
      settle("idle latency", 2000);
      wait_cycles(60);
      addr = '{bank: dbank_t'(4 * i + 2), row: 16'h0300 + 16'(i), col: 7'd5};
      if (open_valid[addr.bank]) fail("idle latency bank open");
      @(negedge clk);
      void'(push_read(addr, 1'b0));
      pushed = cycle;
      @(posedge clk);
      #2;
      if (cmd.cmd != CMD_ACT || cmd.addr.bank != addr.bank) begin
        fail($sformatf("idle read: no ACT in the cycle after its pick (%s)", cmd.cmd.name()));
      end
      if (cycle != pushed + 1) fail("idle latency bookkeeping");
    end
    settle("idle latency", 2000);
    $display("idle latency: ACT registered in the pick cycle");
  endtask

  // DRAIN BY WATERMARKS AND BY THE AGE LIMIT
  task automatic check_drain();
    int enter_before;
    int low_before;
    int age_before;
    int longest_before;
    enter_before = drain_enter;
    low_before   = drain_exit_low;
    age_before   = drain_exit_age;

    // writes pile up behind a steady read stream
    @(negedge clk);
    row_span = 2;
    // writes pile up behind reads that always wait, then stop so that the
    // drain reaches drain_low
    for (int round = 0; round < 3; round++) begin
      int start;
      int entered;
      entered  = drain_enter;
      start    = cycle;
      rd_rate  = 600;
      wr_rate  = 400;
      rmw_rate = 30;
      fwd_rate = 20;
      while (drain_enter == entered) begin
        @(negedge clk);
        if (cycle - start > 5000) fail("no drain at drain_high");
      end
      wr_rate = 0;
      while (exp_drain) begin
        @(negedge clk);
        if (cycle - start > 10000) fail("drain did not end");
      end
    end
    settle("drain by watermarks", 20000);
    $display("drain by watermarks: %0d drains, %0d ended at drain_low", drain_enter - enter_before,
             drain_exit_low - low_before);
    if (drain_exit_low == low_before) fail("no drain ended at drain_low");

    // a write stream that never lets the queue reach drain_low
    @(negedge clk);
    cfg.age_limit = 12'd150;
    cfg.drain_high = 6'd24;
    cfg.drain_low = 6'd2;
    longest_before = longest_read_wait;
    longest_read_wait = 0;
    rd_rate = 40;
    wr_rate = 900;
    rmw_rate = 20;
    fwd_rate = 0;
    wait_cycles(15000);
    settle("drain by age", 20000);
    $display("drain by age: longest read wait %0d cycles at age limit %0d", longest_read_wait,
             cfg.age_limit);
    if (drain_exit_age == age_before) fail("no drain ended by the age limit");
    if (longest_read_wait > int'(cfg.age_limit) + 400) fail("read waited past the age bound");
    if (longest_before > longest_read_wait) longest_read_wait = longest_before;
    @(negedge clk);
    cfg.age_limit = AGE_LIMIT_RESET;
    cfg.drain_high = DRAIN_HIGH_RESET;
    cfg.drain_low = DRAIN_LOW_RESET;
    row_span = 3;
  endtask

  // REFRESH POSTPONEMENT AND PULL-IN
  task automatic check_refresh();
    int postponed_before;
    int pulled_before;
    postponed_before = ref_postponed;
    pulled_before    = ref_pulled;
    @(negedge clk);
    cfg.timing.t_refi = 16'd1801;
    tm                = cfg.timing;
    @(negedge clk);
    cfg.refresh_enable = 1'b1;
    // reads wait throughout
    rd_rate = 700;
    wr_rate = 0;
    fwd_rate = 0;
    wait_cycles(4000);
    rd_rate = 0;
    settle("refresh postponed", 5000);
    for (int i = 0; i < 1500 && owed_end[$] > 0; i++) @(negedge clk);
    $display("refresh: %0d at the postponement limit, %0d pulled in",
             ref_postponed - postponed_before, ref_pulled - pulled_before);
    if (ref_postponed == postponed_before) fail("no refresh postponed to the limit");
    if (ref_pulled == pulled_before) fail("no refresh pulled in when idle");
    if (owed_end[$] > 0) fail("owed refreshes not pulled in when idle");
  endtask

  // LEAVING NORMAL MODE
  // Requests queued when normal mode is cleared must complete, and refresh
  // must go on while refresh_enable stays set.
  task automatic check_leave_normal();
    int reads_before;
    int writes_before;
    int refreshes_before;
    int reads;
    int writes;
    @(negedge clk);
    rd_rate = 0;
    wr_rate = 0;
    row_span = 4;
    reads_before = reads_done;
    writes_before = writes_done;
    reads = 0;
    writes = 0;
    for (int i = 0; i < 12; i++) reads += int'(push_read(random_addr(), i % 4 == 3));
    writes += int'(push_write(random_addr(), 1'b1));
    for (int i = 0; i < 9; i++) writes += int'(push_write(random_addr(), 1'b0));
    @(negedge clk);
    cfg.normal_mode = 1'b0;
    settle("queues after normal mode left", 3000);
    if (reads_done - reads_before != reads || writes_done - writes_before != writes) begin
      fail("queued requests lost after normal mode left");
    end

    // idle with refresh on, so every tick is pulled in
    refreshes_before = hw_refreshes;
    wait_cycles(4 * int'(tm.t_refi) / PHASES + 50);
    $display("normal mode left: %0d reads, %0d writes, %0d refreshes after",
             reads_done - reads_before, writes_done - writes_before,
             hw_refreshes - refreshes_before);
    if (hw_refreshes - refreshes_before < 3) fail("refresh stopped when normal mode was left");
    @(negedge clk);
    cfg.normal_mode = 1'b1;
    row_span = 3;
  endtask

  // SOFTWARE COMMANDS AGAINST REFRESH AND OLD READS
  // Back-to-back MRW with four refreshes owed and reads queued. A refresh at
  // the limit and a read at its age limit must both get through.
  task automatic check_software_priority();
    int postponed_before;
    int longest_before;
    int commands;
    postponed_before = ref_postponed;
    longest_before = longest_read_wait;
    longest_read_wait = 0;
    @(negedge clk);
    rd_rate  = 700;
    wr_rate  = 0;
    fwd_rate = 0;
    for (int i = 0; i < 4000 && owed_end[$] < int'(REF_POSTPONE_MAX); i++) @(negedge clk);
    if (owed_end[$] < int'(REF_POSTPONE_MAX)) fail("refreshes not postponed to the limit");
    rd_rate  = 150;
    commands = 0;
    for (int start = cycle; cycle - start < 6 * int'(tm.t_refi) / PHASES; commands++) begin
      software(CMD_MRW, 8'h0d, 8'(commands), 3000);
    end
    settle("software priority", 5000);
    $display("software priority: %0d MRW, %0d refreshes at the limit, longest read wait %0d",
             commands, ref_postponed - postponed_before, longest_read_wait);
    if (ref_postponed == postponed_before) fail("no refresh at the limit among the MRWs");
    if (longest_read_wait > int'(cfg.age_limit) + 600) fail("read held out by software commands");
    if (longest_before > longest_read_wait) longest_read_wait = longest_before;
  endtask

  // SOFTWARE REFRESH
  // Four software REFab pulled in are counted, so the hardware owes nothing
  // for five intervals. A fifth is against the rules, and the count must
  // stay at its floor rather than wrap to a large owed count.
  task automatic check_software_refresh();
    int hw_before;
    for (int i = 0; i < 1500 && owed_end[$] > 0; i++) @(negedge clk);
    if (owed_end[$] > 0) fail("owed refreshes not pulled in before software REFab");
    hw_before = hw_refreshes;
    for (int i = 0; i < 4; i++) software(CMD_REFAB, 8'h00, 8'h00, 400);
    @(negedge clk);
    extra_pull_in = 1;
    software(CMD_REFAB, 8'h00, 8'h00, 400);
    wait_cycles(4 * int'(tm.t_refi) / PHASES - 200);
    $display("software refresh: %0d hardware refreshes in four intervals after five pulled in",
             hw_refreshes - hw_before);
    if (hw_refreshes != hw_before) fail("hardware refresh with refreshes pulled in by software");
    @(negedge clk);
    cfg.refresh_enable = 1'b0;
    @(negedge clk);
    extra_pull_in = 0;
  endtask

  // RFM AT RAAIMT
  // Traffic over a few banks raises the counts past RAAIMT. Every RFM must
  // find a bank at RAAIMT among those it covers, and once the queues are idle
  // the RFMs must bring every count below RAAIMT.
  task automatic check_rfm_imt(input bit all_banks);
    int issued_before;
    int left;
    issued_before = rfm_issued;
    @(negedge clk);
    cfg.rfm_enable  = 1'b1;
    cfg.rfm_all     = all_banks;
    cfg.raaimt      = 8'd6;
    cfg.raammt      = 10'd40;
    cfg.raa_ref_dec = 8'd6;
    bank_span       = 6;
    traffic(all_banks ? "RFMab at RAAIMT" : "RFMsb at RAAIMT", 6000, 350, 150, 10, 10);
    wait_cycles(2000);
    left = 0;
    for (int b = 0; b < DBANKS; b++) if (raa[b] >= int'(cfg.raaimt)) left++;
    $display("%s at RAAIMT: %0d RFMs, %0d banks still at RAAIMT after idle",
             all_banks ? "RFMab" : "RFMsb", rfm_issued - issued_before, left);
    if (rfm_issued == issued_before) fail("no RFM at RAAIMT");
    if (left != 0) fail("banks left at RAAIMT with the queues idle");
    bank_span = DBANKS;
  endtask

  // ACT HELD AT RAAMMT
  // With the open page policy and refresh off, the banks of the hammered bank
  // address stay open, so no free slot finds them closed and the count climbs
  // to RAAMMT.
  task automatic check_rfm_mmt(input bit all_banks);
    int forced_before;
    int reads_before;
    int start;
    forced_before = rfm_forced;
    reads_before  = reads_done;
    @(negedge clk);
    cfg.refresh_enable = 1'b0;
    cfg.adaptive_page  = 1'b0;
    cfg.rfm_enable     = 1'b1;
    cfg.rfm_all        = all_banks;
    cfg.raaimt         = 8'd4;
    cfg.raammt         = 10'd8;
    start              = cycle;
    while (cycle - start < 8000) begin
      @(negedge clk);
      if (rd_host_count() < 12) begin
        void'(push_read(
            '{bank: 5'd5, row: 16'(cycle % 2 ? 16'h0123 : 16'h0456), col: 7'd1}, 1'b0
        ));
        void'(push_read(
            '{bank: dbank_t'(1 + 4 * $urandom_range(7)), row: 16'h0777, col: 7'd2}, 1'b0
        ));
        void'(push_read(random_addr(), 1'b0));
      end
    end
    settle("RAAMMT", 20000);
    $display("%s at RAAMMT: %0d forced RFMs, %0d reads", all_banks ? "RFMab" : "RFMsb",
             rfm_forced - forced_before, reads_done - reads_before);
    if (rfm_forced == forced_before) fail("no forced RFM at RAAMMT");
    @(negedge clk);
    cfg.adaptive_page  = 1'b1;
    cfg.raammt         = 10'd40;
    cfg.refresh_enable = 1'b1;
  endtask

  // ALERT BACK-OFF
  // Random alerts over mixed traffic, with the checker holding the deadline
  // and the ACT rule. Every alert must end and count once.
  task automatic check_backoff(input string name, input int rfms, input int window,
                               input int rfmab_nck, input int reads, input int writes);
    int edges_before;
    int pulses_before;
    edges_before  = abo_edges;
    pulses_before = abo_pulses;
    @(negedge clk);
    cfg.prac_enable    = 1'b1;
    cfg.abo_rfms       = 3'(rfms);
    cfg.abo_window     = 8'(window);
    cfg.timing.t_rfmab = 10'(rfmab_nck);
    tm                 = cfg.timing;
    alert_rate         = 3;
    traffic(name, 12000, reads, writes, 10, 10);
    alert_rate = 0;
    for (int i = 0; i < 3000 && (abo_active || alert); i++) @(negedge clk);
    if (abo_active || alert) fail({name, ": alert not ended"});
    $display("%s: %0d alerts, %0d back-off pulses, longest %0d cycles to the last RFMab", name,
             abo_edges - edges_before, abo_pulses - pulses_before, abo_longest);
    if (abo_edges == edges_before) fail({name, ": no alert"});
    if (abo_pulses - pulses_before != abo_edges - edges_before) fail("back-off count");
  endtask

  // BACK-OFF DURING A DRAIN
  task automatic check_backoff_drain();
    int drains_before;
    int edges_before;
    int raised;
    drains_before = drain_enter;
    edges_before = abo_edges;
    raised = 0;
    @(negedge clk);
    cfg.prac_enable    = 1'b1;
    cfg.abo_rfms       = 3'd1;
    cfg.abo_window     = ABO_WINDOW_RESET;
    cfg.timing.t_rfmab = TIMING_RESET.t_rfmab;
    tm                 = cfg.timing;
    row_span           = 2;
    for (int round = 0; round < 4; round++) begin
      int start;
      start    = cycle;
      rd_rate  = 500;
      wr_rate  = 500;
      rmw_rate = 20;
      while (!exp_drain) begin
        @(negedge clk);
        if (cycle - start > 8000) fail("no drain for the back-off");
      end
      wait_cycles($urandom_range(2, 20));
      if (exp_drain && !alert && !abo_active) begin
        alert_request = 1'b1;
        raised++;
      end
      wr_rate = 0;
      for (int i = 0; i < 3000 && (abo_active || alert || alert_request); i++) @(negedge clk);
    end
    settle("back-off during a drain", 20000);
    $display("back-off during a drain: %0d drains, %0d alerts raised in a drain",
             drain_enter - drains_before, raised);
    if (raised == 0 || abo_edges == edges_before) fail("no alert during a drain");
    row_span = 3;
  endtask

  // UPDATE WINDOWS
  task automatic check_updates(input string name, input int reads, input int writes);
    int grants_before;
    grants_before = upd_grants;
    @(negedge clk);
    upd_rate = 4;
    upd_min  = 4;
    upd_max  = 40;
    traffic(name, 10000, reads, writes, 10, 10);
    upd_rate = 0;
    for (int i = 0; i < 2000 && upd_req; i++) @(negedge clk);
    $display("%s: %0d windows, longest grant wait %0d cycles (bound %0d), most refreshes owed %0d",
             name, upd_grants - grants_before, upd_longest, upd_bound, upd_owed_max);
    if (upd_grants == grants_before) fail({name, ": no update window"});
    if (upd_req) fail({name, ": update window not ended"});
  endtask

  // Reads that always wait postpone refresh to the limit, then a request comes
  task automatic check_update_at_limit();
    int grants_before;
    grants_before = upd_grants;
    @(negedge clk);
    rd_rate = 700;
    wr_rate = 0;
    for (int i = 0; i < 6000 && owed_end[$] < int'(REF_POSTPONE_MAX); i++) @(negedge clk);
    if (owed_end[$] < int'(REF_POSTPONE_MAX)) fail("refreshes not postponed to the limit");
    for (int i = 0; i < 2; i++) begin
      upd_min = 60;
      upd_max = 120;
      @(negedge clk);
      upd_request = 1'b1;
      for (int j = 0; j < 3000 && (upd_request || upd_req); j++) @(negedge clk);
      if (upd_req) fail("update at the refresh limit not granted");
      for (int j = 0; j < 6000 && owed_end[$] < int'(REF_POSTPONE_MAX) - 1; j++) @(negedge clk);
    end
    settle("update at the refresh limit", 20000);
    $display("update at the refresh limit: %0d windows, most refreshes owed at a grant %0d",
             upd_grants - grants_before, upd_owed_max);
  endtask

  // A request a few cycles into a back-off
  task automatic check_update_in_backoff();
    int grants_before;
    grants_before = upd_grants;
    @(negedge clk);
    cfg.prac_enable = 1'b1;
    cfg.abo_rfms    = 3'd1;
    cfg.abo_window  = ABO_WINDOW_RESET;
    rd_rate = 300;
    wr_rate = 150;
    upd_min = 10;
    upd_max = 30;
    for (int i = 0; i < 8; i++) begin
      wait_cycles($urandom_range(100, 400));
      alert_request = 1'b1;
      wait_cycles($urandom_range(1, 12));
      upd_request = 1'b1;
      for (
          int j = 0;
          j < 3000 && (alert_request || upd_request || upd_req || abo_active || alert);
          j++
      ) begin
        @(negedge clk);
      end
      if (upd_req || abo_active) fail("update inside a back-off did not end");
    end
    settle("update inside a back-off", 20000);
    $display("update inside a back-off: %0d windows", upd_grants - grants_before);
    if (upd_grants - grants_before != 8) fail("update inside a back-off not granted");
  endtask

  // MAIN
  int seed;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    rst_n        = 1'b0;
    dfi_ready    = 1'b0;
    dfi_reset_n  = 1'b1;
    sw_cmd_valid = 1'b0;
    sw_cmd       = '{cmd: CMD_NOP, mr_addr: '0, op: '0};
    default_config();
    checker_reset();
    for (int i = 0; i < RDQ_ENTRIES; i++) rdq[i].valid = 1'b0;
    for (int i = 0; i < WRQ_ENTRIES; i++) wrq[i].valid = 1'b0;
    for (int p = 0; p < PHASES; p++) phase_seen[p] = 0;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;

    check_init_mode();
    check_dram_reset();
    check_reset_closes_banks();
    check_idle_latency();
    check_auto_precharge();

    @(negedge clk);
    cfg.refresh_enable = 1'b1;
    traffic("default timing, mixed", 15000, 250, 150, 20, 30);
    bank_span = 8;
    traffic("default timing, few banks", 8000, 300, 200, 20, 10);
    bank_span = DBANKS;

    @(negedge clk);
    cfg.refresh_enable = 1'b0;
    settle("odd timing", 2000);
    wait_cycles(300);
    odd_timing();
    @(negedge clk);
    cfg.refresh_enable = 1'b1;
    traffic("odd timing, mixed", 15000, 300, 200, 30, 20);
    @(negedge clk);
    cfg.adaptive_page = 1'b0;
    traffic("odd timing, open page", 8000, 300, 200, 30, 20);
    @(negedge clk);
    cfg.adaptive_page = 1'b1;
    check_drain();

    @(negedge clk);
    cfg.refresh_enable = 1'b0;
    settle("refresh", 2000);
    wait_cycles(300);
    check_refresh();
    check_leave_normal();
    check_software_priority();
    check_software_refresh();

    // refresh management, back-off and updates, refresh on throughout
    @(negedge clk);
    cfg.refresh_enable = 1'b1;
    check_rfm_imt(1'b0);
    check_rfm_imt(1'b1);
    check_rfm_mmt(1'b0);
    check_rfm_mmt(1'b1);
    @(negedge clk);
    cfg.rfm_enable = 1'b0;
    check_backoff("back-off, one RFMab", 1, 72, 472, 250, 150);
    check_backoff("back-off, four short RFMab", 4, 180, 100, 250, 150);
    check_backoff_drain();
    @(negedge clk);
    cfg.prac_enable = 1'b0;
    check_updates("update windows", 250, 150);
    check_update_at_limit();
    check_update_in_backoff();
    @(negedge clk);
    cfg.prac_enable = 1'b1;
    cfg.rfm_enable  = 1'b1;
    cfg.rfm_all     = 1'b0;
    cfg.raaimt      = 8'd8;
    cfg.raammt      = 10'd16;
    alert_rate      = 2;
    check_updates("updates with RFM and back-off", 300, 200);
    alert_rate = 0;
    for (int i = 0; i < 3000 && (abo_active || alert); i++) @(negedge clk);
    if (rfm_pulses != rfm_issued || rfm_forced_pulses != rfm_forced) fail("RFM event counts");
    $display("RFMs %0d (RFMab %0d, RFMsb %0d, forced %0d, closes %0d), alerts %0d, windows %0d",
             rfm_issued, rfmab_count, rfmsb_count, rfm_forced, rfm_closes, abo_edges, upd_grants);

    for (int p = 0; p < PHASES; p++) begin
      if (phase_seen[p] == 0) fail($sformatf("no command at phase %0d", p));
    end
    if (two_clock_phase3 == 0 || after_reserve == 0) begin
      fail("no two-clock command at phase 3 followed by a command");
    end
    if (rmw_in_write == 0) fail("no read-modify-write read in write mode");
    if (auto_pre == 0) fail("no RDA or WRA");
    if (hw_refreshes == 0) fail("no refresh");
    $display("phases %0d %0d %0d %0d, phase 3 two-clock %0d (next cycle used %0d)", phase_seen[0],
             phase_seen[1], phase_seen[2], phase_seen[3], two_clock_phase3, after_reserve);
    $display("drains %0d, ended low %0d, ended by age %0d, RMW reads in write mode %0d",
             drain_enter, drain_exit_low, drain_exit_age, rmw_in_write);
    $display("refreshes %0d, auto-precharges %0d, idle precharges %0d", hw_refreshes, auto_pre,
             idle_closes);
    $display("PASS cml_mc_sched_tb seed=%0d: %0d reads, %0d writes, %0d cycles", seed, reads_done,
             writes_done, cycle);
    $finish;
  end

endmodule
