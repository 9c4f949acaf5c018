// Unit testbench of the read queue against a model of its pick rules.
module cml_mc_rdq_tb;
  import cml_mc_pkg::*;

  localparam int unsigned HOSTS = RDQ_HOST_ENTRIES;
  localparam int unsigned RMW_ENTRY = RDQ_HOST_ENTRIES;
  localparam int unsigned SCRUB_ENTRY = RDQ_HOST_ENTRIES + 1;
  localparam int unsigned WATCHDOG = 500000;
  localparam int unsigned DRAIN_LIMIT = 3000;
  localparam int unsigned AGE_TOP = (1 << AGE_W) - 1;

  // CLOCK, RESET, WATCHDOG
  logic clk = 1'b0;
  logic rst_n;
  int   cycle = 0;

  always #5 clk = !clk;

  task automatic fail(input string reason);
    $display("FAIL cml_mc_rdq_tb: %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endtask

  // DUT
  mc_cfg_t                       cfg;
  logic                          push;
  rd_req_t                       push_req;
  logic                          push_fwd;
  wrq_idx_t                      push_fwd_entry;
  logic                          host_space;
  logic                          host_space2;
  logic                          rmw_valid;
  dram_addr_t                    rmw_addr;
  wrq_idx_t                      rmw_entry;
  logic                          rmw_ready;
  logic                          rmw_next_valid;
  dbank_t                        rmw_next_bank;
  logic                          scrub_valid;
  dram_addr_t                    scrub_addr;
  logic                          scrub_ready;
  logic        [WRQ_ENTRIES-1:0] wrq_data_ready;
  bank_event_t                   bank_event;
  logic        [     DBANKS-1:0] open_valid;
  row_t        [     DBANKS-1:0] open_row;
  logic        [     DBANKS-1:0] can_act;
  logic        [     DBANKS-1:0] can_pre;
  logic        [     DBANKS-1:0] can_cas;
  logic                          write_mode;
  logic                          slot_free;
  q_pick_t                       pick;
  logic        [     DBANKS-1:0] hit_pending;
  logic                          host_waiting;
  logic                          over_age;
  q_issue_t                      issue;
  ret_idx_t                      issue_slot;
  logic                          ret_alloc_valid;
  ret_alloc_t                    ret_alloc;
  logic                          copy_valid;
  wrq_idx_t                      copy_entry;
  ret_idx_t                      copy_slot;

  cml_mc_rdq u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_push           (push),
      .i_push_req       (push_req),
      .i_push_fwd       (push_fwd),
      .i_push_fwd_entry (push_fwd_entry),
      .o_host_space     (host_space),
      .o_host_space2    (host_space2),
      .i_rmw_valid      (rmw_valid),
      .i_rmw_addr       (rmw_addr),
      .i_rmw_entry      (rmw_entry),
      .o_rmw_ready      (rmw_ready),
      .i_rmw_next_valid (rmw_next_valid),
      .i_rmw_next_bank  (rmw_next_bank),
      .i_scrub_valid    (scrub_valid),
      .i_scrub_addr     (scrub_addr),
      .o_scrub_ready    (scrub_ready),
      .i_wrq_data_ready (wrq_data_ready),
      .i_bank_event     (bank_event),
      .i_open_valid     (open_valid),
      .i_open_row       (open_row),
      .i_can_act        (can_act),
      .i_can_pre        (can_pre),
      .i_can_cas        (can_cas),
      .i_write_mode     (write_mode),
      .i_slot_free      (slot_free),
      .o_pick           (pick),
      .o_hit_pending    (hit_pending),
      .o_host_waiting   (host_waiting),
      .o_over_age       (over_age),
      .i_issue          (issue),
      .i_issue_slot     (issue_slot),
      .o_ret_alloc_valid(ret_alloc_valid),
      .o_ret_alloc      (ret_alloc),
      .o_copy_valid     (copy_valid),
      .o_copy_entry     (copy_entry),
      .o_copy_slot      (copy_slot)
  );

  // SCHEDULER STAND-IN
  // The pick is issued in its own cycle when accept is set, and the bank event follows from it.
  // Otherwise another unit's command may open or close a bank.
  logic        accept;
  logic        auto_precharge;
  bank_event_t other_event;

  always_comb begin
    issue      = '0;
    bank_event = other_event;
    if (accept && pick.valid) begin
      issue.valid = 1'b1;
      issue.entry = pick.entry;
      issue.need  = pick.need;
      bank_event  = '0;
      case (pick.need)
        NEED_ACT: begin
          bank_event.act  = 1'b1;
          bank_event.bank = pick.addr.bank;
          bank_event.row  = pick.addr.row;
        end
        NEED_PRE: begin
          bank_event.pre  = 1'b1;
          bank_event.bank = pick.addr.bank;
        end
        default: begin
          if (auto_precharge && !pick.no_dram) begin
            bank_event.pre  = 1'b1;
            bank_event.bank = pick.addr.bank;
          end
        end
      endcase
    end
  end

  // MODEL
  bit m_valid[RDQ_ENTRIES];
  dram_addr_t m_addr[RDQ_ENTRIES];
  mc_id_t m_id[RDQ_ENTRIES];
  mc_burst_t m_burst[RDQ_ENTRIES];
  logic [1:0] m_resp[RDQ_ENTRIES];
  logic [7:0] m_len[RDQ_ENTRIES];
  bit m_fwd[RDQ_ENTRIES];
  wrq_idx_t m_wrq_entry[RDQ_ENTRIES];  // forwarded reads and the RMW read
  int m_seq[RDQ_ENTRIES];  // push order
  int m_push_cycle[RDQ_ENTRIES];
  bit bank_open[DBANKS];
  row_t bank_row[DBANKS];
  int seq_next = 0;

  // Counts
  int pushed = 0;
  int served = 0;
  int picks_over = 0;
  int picks_hit = 0;
  int picks_act = 0;
  int picks_pre = 0;
  int picks_no_dram = 0;
  int picks_kept_write = 0;
  int held_by_id = 0;  // cycles a read was ready but an older read of its ID waited
  int held_by_age = 0;  // cycles a row hit was ready but an older entry past the limit waited
  int passed_id_wait = 0;  // cycles a row hit went past an old read that waits for its ID
  int held_by_copy = 0;
  int held_by_next_merge = 0;  // cycles a read was held off the bank of the next merge read
  int picks_kept_ahead = 0;  // merge reads picked ahead of an older read past the limit
  int push_event_met = 0;  // pushes whose hit flag came from the same-cycle bank event
  int scrub_picks = 0;
  int scrub_held_by_read = 0;  // cycles the scrub read was ready but another read went
  int scrub_held_by_mode = 0;
  int scrub_push_blocked = 0;  // scrub offers refused because of a host push
  int longest_wait = 0;
  int space_levels[3] = '{0, 0, 0};  // cycles with no, one and two free host entries

  function automatic bit host(input int e);
    return e < int'(HOSTS);
  endfunction

  function automatic bit no_dram(input int e);
    return host(e) && (m_fwd[e] || m_resp[e] != MC_RESP_OKAY);
  endfunction

  function automatic bit hits(input int e);
    return bank_open[m_addr[e].bank] && bank_row[m_addr[e].bank] == m_addr[e].row;
  endfunction

  function automatic bit own_past_limit(input int e);
    int age;
    if (e == int'(SCRUB_ENTRY)) return 0;
    age = cycle - m_push_cycle[e] - 1;
    if (age > int'(AGE_TOP)) age = AGE_TOP;
    return m_valid[e] && age >= int'(cfg.age_limit);
  endfunction

  // Push order of the oldest forwarded read past the limit, or -1
  function automatic int oldest_fwd_over();
    int oldest;
    oldest = -1;
    for (int f = 0; f < int'(HOSTS); f++) begin
      if (m_fwd[f] && own_past_limit(f) && (oldest < 0 || m_seq[f] < oldest)) oldest = m_seq[f];
    end
    return oldest;
  endfunction

  // The kept read-modify-write entry counts as past the limit while a forwarded read past the
  // limit waits.
  function automatic bit past_limit(input int e);
    if (e == int'(RMW_ENTRY) && m_valid[e] && oldest_fwd_over() >= 0) return 1;
    return own_past_limit(e);
  endfunction

  // Place in the age order. The kept entry then goes just behind the oldest such read.
  function automatic int order_key(input int e);
    int fwd_seq;
    fwd_seq = oldest_fwd_over();
    if (e == int'(RMW_ENTRY) && fwd_seq >= 0 && 2 * fwd_seq + 1 < 2 * m_seq[e])
      return 2 * fwd_seq + 1;
    return 2 * m_seq[e];
  endfunction

  // Reads behind a forwarded read past the limit, and the scrub read, give no command to the
  // bank of the merge read that follows the kept one.
  function automatic bit next_merge_held(input int e);
    int fwd_seq;
    if (!rmw_next_valid || no_dram(e) || m_addr[e].bank != rmw_next_bank) return 0;
    fwd_seq = oldest_fwd_over();
    if (fwd_seq < 0) return 0;
    if (e == int'(SCRUB_ENTRY)) return 1;
    return host(e) && m_seq[e] > fwd_seq;
  endfunction

  function automatic bit waits_for_id(input int e);
    if (!host(e)) return 0;
    for (int i = 0; i < int'(HOSTS); i++) begin
      if (i != e && m_valid[i] && m_id[i] == m_id[e] && m_seq[i] < m_seq[e]) return 1;
    end
    return 0;
  endfunction

  function automatic int free_hosts();
    int count;
    count = 0;
    for (int e = 0; e < int'(HOSTS); e++) if (!m_valid[e]) count++;
    return count;
  endfunction

  function automatic int lowest_free_host();
    for (int e = 0; e < int'(HOSTS); e++) if (!m_valid[e]) return e;
    return -1;
  endfunction

  // Whether entry e may be picked now, and the command it needs.
  function automatic bit eligible(input int e, output need_e need, input bit count);
    dbank_t bank;
    need = NEED_CAS;
    if (!m_valid[e]) return 0;
    if (host(e) && (write_mode || !slot_free)) return 0;
    if (next_merge_held(e)) begin
      if (count) held_by_next_merge++;
      return 0;
    end
    if (e == int'(SCRUB_ENTRY)) begin
      need_e other_need;
      if (write_mode) begin
        if (count) scrub_held_by_mode++;
        return 0;
      end
      for (int i = 0; i < int'(SCRUB_ENTRY); i++) begin
        if (eligible(i, other_need, 0)) begin
          if (count) scrub_held_by_read++;
          return 0;
        end
      end
    end
    if (waits_for_id(e)) begin
      if (count) held_by_id++;
      return 0;
    end
    if (no_dram(e)) begin
      if (m_fwd[e] && !wrq_data_ready[m_wrq_entry[e]]) begin
        if (count) held_by_copy++;
        return 0;
      end
      return 1;
    end
    bank = m_addr[e].bank;
    if (hits(e)) begin
      bit passed;
      if (!can_cas[bank]) return 0;
      passed = 0;
      for (int i = 0; i < int'(RDQ_ENTRIES); i++) begin
        if (i == e || !past_limit(i) || no_dram(i)) continue;
        if (m_addr[i].bank != bank || order_key(i) > order_key(e)) continue;

        // A read that waits for an older read of its ID holds back nothing
        if (waits_for_id(i)) begin
          passed = 1;
          continue;
        end
        if (count) held_by_age++;
        return 0;
      end
      if (count && passed) passed_id_wait++;
      return 1;
    end
    if (bank_open[bank]) begin
      need = NEED_PRE;
      return can_pre[bank];
    end
    need = NEED_ACT;
    return can_act[bank];
  endfunction

  // Past the limit first, then row hits and reads without DRAM, then the oldest.
  function automatic int expected_pick(output need_e want_need);
    int    best;
    int    best_class;
    need_e need;
    best       = -1;
    best_class = -1;
    want_need  = NEED_CAS;
    for (int e = 0; e < int'(RDQ_ENTRIES); e++) begin
      int class_rank;
      bit first;
      if (!eligible(e, need, 1)) continue;
      class_rank = past_limit(e) ? 2 : (need == NEED_CAS) ? 1 : 0;
      if (best >= 0 && class_rank == best_class) first = order_key(e) < order_key(best);
      else first = best < 0 || class_rank > best_class;
      if (first) begin
        best       = e;
        best_class = class_rank;
        want_need  = need;
      end
    end
    return best;
  endfunction

  // An eligible host read past the limit and older than the kept entry went behind it.
  function automatic bit kept_passed_older();
    need_e need;
    for (int e = 0; e < int'(HOSTS); e++) begin
      if (m_seq[e] < m_seq[RMW_ENTRY] && past_limit(e) && eligible(e, need, 0)) return 1;
    end
    return 0;
  endfunction

  function automatic bit last_hit(input int e);
    if (no_dram(e) || !hits(e)) return 0;
    for (int i = 0; i < int'(RDQ_ENTRIES); i++) begin
      if (i != e && m_valid[i] && !no_dram(i) && hits(i) && m_addr[i].bank == m_addr[e].bank) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // OUTPUT CHECKS
  task automatic check_status();
    bit                any_host;
    bit                any_over;
    logic [DBANKS-1:0] want_pending;
    any_host     = 0;
    any_over     = 0;
    want_pending = '0;
    for (int e = 0; e < int'(RDQ_ENTRIES); e++) begin
      if (!m_valid[e]) continue;
      if (host(e)) any_host = 1;
      if (past_limit(e)) any_over = 1;
      if (!no_dram(e) && hits(e)) want_pending[m_addr[e].bank] = 1'b1;
    end
    if (host_space != (lowest_free_host() >= 0))
      fail($sformatf("host space %0b, model %0b", host_space, lowest_free_host() >= 0));
    if (host_space2 != (free_hosts() > 1))
      fail($sformatf("host space for two %0b, %0d free host entries", host_space2, free_hosts()));
    if (free_hosts() < 3) space_levels[free_hosts()]++;
    if (rmw_ready != !m_valid[RMW_ENTRY]) fail("RMW ready differs from the model");
    if (scrub_ready != (!m_valid[SCRUB_ENTRY] && !push)) fail("scrub ready differs from the model");
    if (host_waiting != any_host) fail("host waiting differs from the model");
    if (over_age != any_over) fail($sformatf("over age %0b, model %0b", over_age, any_over));
    if (hit_pending != want_pending)
      fail($sformatf("hit pending %h, model %h", hit_pending, want_pending));
  endtask

  task automatic check_pick();
    int    want;
    need_e want_need;
    want = expected_pick(want_need);
    if (want < 0) begin
      if (pick.valid) fail($sformatf("pick of entry %0d, model has none eligible", pick.entry));
      return;
    end
    if (!pick.valid) fail($sformatf("no pick, model picks entry %0d", want));
    if (int'(pick.entry) != want)
      fail($sformatf(
           "pick of entry %0d (%s), model picks %0d (%s)",
           pick.entry,
           pick.need.name(),
           want,
           want_need.name()
           ));
    if (pick.need != want_need)
      fail($sformatf(
           "entry %0d picked for %s, model needs %s", want, pick.need.name(), want_need.name()));
    if (pick.addr != m_addr[want]) fail("pick address differs from the entry");
    if (pick.no_dram != no_dram(want)) fail("pick no_dram differs from the model");
    if (pick.kept != !host(want)) fail("pick kept differs from the model");
    if (pick.over_age != past_limit(want)) fail("pick over_age differs from the model");
    if (pick.last_hit != last_hit(want))
      fail($sformatf("pick last_hit %0b, model %0b", pick.last_hit, last_hit(want)));
    if (want == int'(RMW_ENTRY)) begin
      if (pick.tag.kind != RD_RMW || pick.tag.index != m_wrq_entry[want])
        fail("RMW pick tag differs from the model");
    end else if (want == int'(SCRUB_ENTRY)) begin
      if (pick.tag.kind != RD_SCRUB) fail("scrub pick tag differs from the model");
    end else if (pick.tag.kind != RD_HOST) begin
      fail("host pick tag differs from the model");
    end
    if (issue.valid) begin
      if (past_limit(want)) picks_over++;
      if (no_dram(want)) picks_no_dram++;
      else if (want_need == NEED_CAS) picks_hit++;
      else if (want_need == NEED_ACT) picks_act++;
      else picks_pre++;
      if (write_mode && !host(want)) picks_kept_write++;
      if (want == int'(RMW_ENTRY) && kept_passed_older()) picks_kept_ahead++;
      if (want == int'(SCRUB_ENTRY)) scrub_picks++;
    end
  endtask

  task automatic check_return();
    bit want_alloc;
    int e;
    e          = int'(issue.entry);
    want_alloc = issue.valid && issue.need == NEED_CAS && host(e);
    if (ret_alloc_valid != want_alloc)
      fail($sformatf("ret_alloc_valid %0b, model %0b", ret_alloc_valid, want_alloc));
    if (copy_valid != (want_alloc && m_fwd[e]))
      fail($sformatf("copy_valid %0b, model %0b", copy_valid, want_alloc && m_fwd[e]));
    if (!want_alloc) return;
    if (ret_alloc.slot != issue_slot || ret_alloc.id != m_id[e] || ret_alloc.burst != m_burst[e] ||
        ret_alloc.resp != m_resp[e] || ret_alloc.len != m_len[e] ||
        ret_alloc.no_data != (m_resp[e] != MC_RESP_OKAY)) begin
      fail($sformatf("ret_alloc of entry %0d differs from the model", e));
    end
    if (m_fwd[e] && (copy_entry != m_wrq_entry[e] || copy_slot != issue_slot))
      fail($sformatf("copy of entry %0d differs from the model", e));
  endtask

  // MODEL UPDATE
  function automatic void model_push(input int e, input dram_addr_t addr);
    m_valid[e]      = 1;
    m_addr[e]       = addr;
    m_seq[e]        = seq_next;
    m_push_cycle[e] = cycle;
    seq_next++;
    pushed++;
  endfunction

  task automatic apply_edge();
    int host_entry;
    bit rmw_push;
    bit scrub_push;
    host_entry = lowest_free_host();
    rmw_push   = rmw_valid && !m_valid[RMW_ENTRY];
    scrub_push = scrub_valid && !m_valid[SCRUB_ENTRY] && !push;
    if (scrub_valid && !m_valid[SCRUB_ENTRY] && push) scrub_push_blocked++;

    // Issue
    if (issue.valid && issue.need == NEED_CAS) begin
      int e;
      e = int'(issue.entry);
      if (!m_valid[e]) fail($sformatf("entry %0d issued twice", e));
      m_valid[e] = 0;
      served++;
      if (cycle - m_push_cycle[e] > longest_wait) longest_wait = cycle - m_push_cycle[e];
    end

    // Pushes see the banks as they were before this cycle's event
    if (push) begin
      int e;
      e = host_entry;
      if (e < 0) fail("host push without space");
      if (bank_event.act && bank_event.bank == push_req.addr.bank ||
          bank_event.pre && (bank_event.all || bank_event.bank == push_req.addr.bank)) begin
        push_event_met++;
      end
      model_push(e, push_req.addr);
      m_id[e]        = push_req.id;
      m_burst[e]     = push_req.burst;
      m_resp[e]      = push_req.resp;
      m_len[e]       = push_req.len;
      m_fwd[e]       = push_fwd;
      m_wrq_entry[e] = push_fwd_entry;
    end
    if (rmw_push) begin
      model_push(RMW_ENTRY, rmw_addr);
      m_wrq_entry[RMW_ENTRY] = rmw_entry;
      m_fwd[RMW_ENTRY]       = 0;
      m_resp[RMW_ENTRY]      = MC_RESP_OKAY;
    end
    if (scrub_push) begin
      model_push(SCRUB_ENTRY, scrub_addr);
      m_fwd[SCRUB_ENTRY]  = 0;
      m_resp[SCRUB_ENTRY] = MC_RESP_OKAY;
    end

    // Bank state
    if (bank_event.act) begin
      if (bank_open[bank_event.bank]) fail("ACT to an open bank");
      bank_open[bank_event.bank] = 1;
      bank_row[bank_event.bank]  = bank_event.row;
    end
    if (bank_event.pre) begin
      for (int b = 0; b < int'(DBANKS); b++) begin
        if (bank_event.all || b == int'(bank_event.bank)) bank_open[b] = 0;
      end
    end
    for (int b = 0; b < int'(DBANKS); b++) begin
      open_valid[b] <= bank_open[b];
      open_row[b]   <= bank_row[b];
    end
  endtask

  function automatic void reset_model();
    for (int e = 0; e < int'(RDQ_ENTRIES); e++) m_valid[e] = 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_model();
    end else begin
      check_status();
      check_pick();
      check_return();
      apply_edge();
    end
    cycle++;
    if (cycle > int'(WATCHDOG)) fail("watchdog expired");
  end

  // STIMULUS KNOBS
  // Rates are in percent of cycles unless marked per mille.
  bit random_on = 0;
  int push_rate = 50;
  int rmw_rate = 10;
  int scrub_rate = 10;
  int ready_rate = 60;
  int accept_rate = 70;
  int precharge_rate = 30;
  int event_rate = 10;
  int prea_rate = 5;  // per mille
  int slot_rate = 80;
  int mode_flip = 10;  // per mille
  int copy_flip = 3;
  int fwd_rate = 10;
  int error_rate = 5;
  int bank_span = 32;
  int row_span = 4;
  int id_span = 16;

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic dram_addr_t random_addr();
    dram_addr_t addr;
    addr.bank = dbank_t'($urandom_range(bank_span - 1));
    addr.row  = row_t'($urandom_range(row_span - 1));
    addr.col  = col_t'($urandom);
    return addr;
  endfunction

  function automatic bank_event_t random_event();
    bank_event_t event_out;
    int          b;
    event_out = '0;
    if ($urandom_range(999) < prea_rate) begin
      event_out.pre = 1'b1;
      event_out.all = 1'b1;
      return event_out;
    end
    if (!chance(event_rate)) return event_out;
    b = $urandom_range(bank_span - 1);
    event_out.bank = dbank_t'(b);
    if (bank_open[b]) begin
      event_out.pre = 1'b1;
    end else begin
      event_out.act = 1'b1;
      event_out.row = row_t'($urandom_range(row_span - 1));
    end
    return event_out;
  endfunction

  task automatic drive_random();
    for (int b = 0; b < int'(DBANKS); b++) begin
      can_act[b] = chance(ready_rate);
      can_pre[b] = chance(ready_rate);
      can_cas[b] = chance(ready_rate);
    end
    for (int w = 0; w < int'(WRQ_ENTRIES); w++) begin
      if (chance(copy_flip)) wrq_data_ready[w] = !wrq_data_ready[w];
    end
    if ($urandom_range(999) < mode_flip) write_mode = !write_mode;
    slot_free      = chance(slot_rate);
    accept         = chance(accept_rate);
    auto_precharge = chance(precharge_rate);
    issue_slot     = ret_idx_t'($urandom);
    other_event    = random_event();

    push           = host_space && chance(push_rate);
    push_req       = '0;
    push_fwd       = 1'b0;
    push_fwd_entry = wrq_idx_t'($urandom_range(WRQ_ENTRIES - 1));
    if (push) begin
      push_req.addr  = random_addr();
      push_req.id    = mc_id_t'($urandom_range(id_span - 1));
      push_req.burst = mc_burst_t'($urandom);
      push_req.len   = 8'($urandom_range(1));
      if (chance(error_rate)) begin
        push_req.resp = chance(50) ? MC_RESP_SLVERR : MC_RESP_DECERR;
        push_req.len  = 8'($urandom);
      end else begin
        push_fwd = chance(fwd_rate);
      end
    end

    rmw_valid = chance(rmw_rate);
    rmw_addr  = random_addr();
    rmw_entry = wrq_idx_t'($urandom_range(WRQ_ENTRIES - 1));
    if (chance(5)) rmw_next_valid = !rmw_next_valid;
    rmw_next_bank = dbank_t'($urandom_range(bank_span - 1));
    scrub_valid = chance(scrub_rate);
    scrub_addr = random_addr();
  endtask

  task automatic drive_idle();
    push           = 1'b0;
    rmw_next_valid = 1'b0;
    rmw_valid      = 1'b0;
    scrub_valid    = 1'b0;
    accept         = 1'b0;
    other_event    = '0;
  endtask

  always @(negedge clk) begin
    if (random_on) drive_random();
  end

  // SEQUENCING
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic int queued();
    int count;
    count = 0;
    for (int e = 0; e < int'(RDQ_ENTRIES); e++) if (m_valid[e]) count++;
    return count;
  endfunction

  task automatic drain(input string phase);
    int start;
    random_on   = 1;
    push_rate   = 0;
    rmw_rate    = 0;
    scrub_rate  = 0;
    ready_rate  = 100;
    accept_rate = 100;
    event_rate  = 0;
    prea_rate   = 0;
    slot_rate   = 100;
    mode_flip   = 0;
    copy_flip   = 0;
    @(negedge clk);
    write_mode     = 1'b0;
    wrq_data_ready = '1;
    start          = cycle;
    while (queued() != 0) begin
      @(posedge clk);
      if (cycle - start > int'(DRAIN_LIMIT))
        fail($sformatf("%s did not drain: %0d entries queued", phase, queued()));
    end
    wait_cycles(2);
    if (pick.valid || host_waiting || !host_space || !rmw_ready || !scrub_ready)
      fail($sformatf("%s: the queue is not idle after the drain", phase));
    if (pushed != served)
      fail($sformatf("%s: %0d reads pushed, %0d served", phase, pushed, served));
  endtask

  task automatic random_phase(input string phase, input int cycles, input int limit);
    int served_before;
    served_before = served;
    cfg.age_limit = AGE_W'(limit);
    random_on     = 1;
    longest_wait  = 0;
    wait_cycles(cycles);
    drain(phase);
    $display("%s: %0d reads served, longest wait %0d cycles", phase, served - served_before,
             longest_wait);
  endtask

  task automatic set_rates(input int push_percent, input int ready_percent,
                           input int accept_percent, input int slot_percent);
    push_rate   = push_percent;
    rmw_rate    = 10;
    scrub_rate  = 10;
    ready_rate  = ready_percent;
    accept_rate = accept_percent;
    event_rate  = 10;
    prea_rate   = 5;
    slot_rate   = slot_percent;
    mode_flip   = 10;
    copy_flip   = 3;
  endtask

  // DIRECTED TESTS
  task automatic all_ready();
    can_act        = '1;
    can_pre        = '1;
    can_cas        = '1;
    slot_free      = 1'b1;
    write_mode     = 1'b0;
    wrq_data_ready = '1;
    auto_precharge = 1'b0;
  endtask

  function automatic rd_req_t host_read(input int bank, input int row, input int id);
    rd_req_t req;
    req           = '0;
    req.addr.bank = dbank_t'(bank);
    req.addr.row  = row_t'(row);
    req.addr.col  = col_t'($urandom);
    req.id        = mc_id_t'(id);
    req.burst     = '{first_beat: 1'b0, two_beats: 1'b1};
    req.len       = 8'd1;
    return req;
  endfunction

  // A read pushed into an idle queue is picked in the next cycle.
  task automatic check_idle_pick();
    random_on = 0;
    @(negedge clk);
    all_ready();
    drive_idle();
    push     = 1'b1;
    push_req = host_read(5, 1, 3);
    @(negedge clk);
    push = 1'b0;
    if (!pick.valid || pick.need != NEED_ACT || pick.addr.bank != 5)
      fail("a read into an idle queue was not picked in the next cycle");
    accept = 1'b1;
    wait_cycles(4);
    @(negedge clk);
    drive_idle();
    drain("idle pick");
  endtask

  // A stream of row hits to one bank cannot hold out an older read of another row. Every flag
  // is ready, so the older read needs its PRE, ACT and CAS right after it reaches the limit.
  task automatic check_hit_stream();
    int limit;
    int start;
    int waited;
    limit         = 24;
    waited        = -1;
    random_on     = 0;
    cfg.age_limit = AGE_W'(limit);
    @(negedge clk);
    all_ready();
    drive_idle();
    other_event.act  = 1'b1;
    other_event.bank = dbank_t'(9);
    other_event.row  = row_t'(2);
    @(negedge clk);
    other_event = '0;
    push        = 1'b1;
    push_req    = host_read(9, 3, 100);
    start       = cycle;
    @(negedge clk);
    for (int n = 0; n < limit + 40; n++) begin
      bit waiting;
      accept   = n >= 4;
      push     = host_space;
      push_req = host_read(9, 2, n % 64);
      @(negedge clk);
      waiting = 0;
      for (int e = 0; e < int'(HOSTS); e++) begin
        if (m_valid[e] && m_addr[e].row == row_t'(3)) waiting = 1;
      end
      if (!waiting) begin
        waited = cycle - start;
        break;
      end
    end
    if (waited < 0 || waited > limit + 6)
      fail($sformatf("the row-3 read behind a row-hit stream waited %0d cycles", waited));
    $display("row-hit stream: the older read of another row waited %0d cycles, limit %0d", waited,
             limit);
    drive_idle();
    drain("row-hit stream");
  endtask

  // In write mode only the kept entries are picked.
  task automatic check_write_mode();
    random_on = 0;
    cfg.age_limit = AGE_W'(AGE_TOP);
    @(negedge clk);
    all_ready();
    drive_idle();
    write_mode = 1'b1;
    push       = 1'b1;
    push_req   = host_read(1, 0, 7);
    rmw_valid  = 1'b1;
    rmw_addr   = '{bank: dbank_t'(2), row: row_t'(0), col: col_t'(0)};
    rmw_entry  = wrq_idx_t'(33);
    @(negedge clk);
    drive_idle();
    if (!pick.valid || !pick.kept || pick.tag.kind != RD_RMW || pick.tag.index != 33)
      fail("write mode did not pick the RMW read");
    accept = 1'b1;
    wait_cycles(6);
    @(negedge clk);
    if (pick.valid) fail("write mode picked a host read");
    if (!m_valid[0]) fail("the host read left the queue in write mode");
    drive_idle();
    drain("write mode");
  endtask

  // The scrub read waits while any other read can go, and in write mode. Its offer is refused
  // in a cycle with a host push.
  task automatic check_scrub_lowest();
    random_on = 0;
    cfg.age_limit = AGE_W'(AGE_TOP);
    @(negedge clk);
    all_ready();
    drive_idle();
    push        = 1'b1;
    push_req    = host_read(3, 0, 11);
    scrub_valid = 1'b1;
    scrub_addr  = '{bank: dbank_t'(6), row: row_t'(1), col: col_t'(2)};
    #1;
    if (scrub_ready) fail("scrub ready in a host push cycle");
    @(negedge clk);
    push = 1'b0;
    #1;
    if (!m_valid[0] || m_valid[SCRUB_ENTRY]) fail("scrub offer taken with a host push");
    if (!scrub_ready) fail("scrub not ready without a host push");
    @(negedge clk);
    scrub_valid = 1'b0;
    if (!m_valid[SCRUB_ENTRY]) fail("scrub offer not taken");
    if (!pick.valid || pick.kept || pick.entry != 0)
      fail("the scrub read went ahead of a host read");
    write_mode = 1'b1;
    accept     = 1'b1;
    wait_cycles(3);
    @(negedge clk);
    if (pick.valid) fail("a read was picked in write mode with only scrub and host reads queued");
    if (!m_valid[SCRUB_ENTRY]) fail("the scrub read left in write mode");
    write_mode = 1'b0;
    wait_cycles(8);
    @(negedge clk);
    if (m_valid[0]) fail("the host read was not served");
    if (m_valid[SCRUB_ENTRY]) fail("the scrub read was not served alone in read mode");
    drive_idle();
    drain("scrub lowest");
  endtask

  // The merge read of a forwarded read's entry gets its CAS while an older read of the same ID
  // and bank, past the limit, waits for the forwarded read.
  task automatic check_merge_behind_id_wait();
    localparam int unsigned LIMIT = 8;
    localparam int unsigned BANK = 10;
    localparam int unsigned WRQ_ENTRY = 17;
    dram_addr_t line;
    int         start;
    random_on     = 0;
    cfg.age_limit = AGE_W'(LIMIT);
    @(negedge clk);
    all_ready();
    drive_idle();
    wrq_data_ready = '0;
    line = '{bank: dbank_t'(BANK), row: row_t'(16'hA404), col: col_t'(5)};
    other_event.act = 1'b1;
    other_event.bank = line.bank;
    other_event.row = line.row;
    @(negedge clk);

    // Forwarded read, then a read of its ID to another row
    other_event    = '0;
    push           = 1'b1;
    push_req       = host_read(BANK, 0, 4);
    push_req.addr  = line;
    push_fwd       = 1'b1;
    push_fwd_entry = wrq_idx_t'(WRQ_ENTRY);
    @(negedge clk);
    push_req = host_read(BANK, 'h96B2, 4);
    push_fwd = 1'b0;
    @(negedge clk);

    // Merge read of the forwarded entry, then a read of a third row
    push      = 1'b0;
    rmw_valid = 1'b1;
    rmw_addr  = line;
    rmw_entry = wrq_idx_t'(WRQ_ENTRY);
    @(negedge clk);
    rmw_valid = 1'b0;
    push      = 1'b1;
    push_req  = host_read(BANK, 'h66E6, 6);
    @(negedge clk);
    push = 1'b0;
    wait_cycles(LIMIT + 4);
    @(negedge clk);

    if (queued() != 4)
      fail($sformatf("merge behind ID wait: %0d reads queued, 4 pushed", queued()));
    for (int e = 0; e < int'(RDQ_ENTRIES); e++) begin
      if (m_valid[e] && !past_limit(e)) fail($sformatf("entry %0d is not past the limit", e));
    end
    if (!pick.valid || pick.tag.kind != RD_RMW || pick.need != NEED_CAS)
      fail($sformatf(
           "merge read's CAS not picked behind a read that waits for its ID: pick %0b entry %0d %s",
           pick.valid,
           pick.entry,
           pick.need.name()
           ));

    // Merge read, then its data lands and the rest follow
    accept = 1'b1;
    @(negedge clk);
    if (m_valid[RMW_ENTRY]) fail("the merge read did not issue");
    wait_cycles(3);
    @(negedge clk);
    wrq_data_ready[WRQ_ENTRY] = 1'b1;
    start = cycle;
    while (queued() != 0) begin
      @(negedge clk);
      if (cycle - start > 20)
        fail($sformatf("merge behind ID wait: %0d reads left after the merge read", queued()));
    end
    $display("merge behind ID wait: the merge read issued, the rest served in %0d cycles",
             cycle - start);
    drive_idle();
    drain("merge behind ID wait");
  endtask

  // A forwarded read past the limit waits for the merge read in the kept entry, which is
  // younger than the read and a row miss behind a row-hit stream to its bank. The merge read
  // must go once the forwarded read is past the limit, not at its own limit.
  task automatic check_merge_behind_hit_stream();
    localparam int unsigned LIMIT = 40;
    localparam int unsigned BANK = 9;
    localparam int unsigned WRQ_ENTRY = 21;
    localparam int unsigned MERGE_DELAY = 12;
    dram_addr_t line;
    int         start;
    int         merge_done;
    int         read_done;
    random_on     = 0;
    cfg.age_limit = AGE_W'(LIMIT);
    @(negedge clk);
    all_ready();
    drive_idle();
    wrq_data_ready = '0;
    line = '{bank: dbank_t'(BANK), row: row_t'(6), col: col_t'(3)};
    if (bank_open[BANK]) begin
      other_event.pre  = 1'b1;
      other_event.bank = line.bank;
      @(negedge clk);
      other_event = '0;
    end
    other_event.act  = 1'b1;
    other_event.bank = line.bank;
    other_event.row  = row_t'(2);
    @(negedge clk);

    other_event    = '0;
    push           = 1'b1;
    push_req       = host_read(BANK, 0, 100);
    push_req.addr  = line;
    push_fwd       = 1'b1;
    push_fwd_entry = wrq_idx_t'(WRQ_ENTRY);
    start          = cycle;
    merge_done     = -1;
    read_done      = -1;
    @(negedge clk);
    push_fwd = 1'b0;

    // Row-hit stream, with the merge read pushed part way
    for (int n = 0; n < int'(3 * LIMIT); n++) begin
      bit read_waiting;
      accept    = 1'b1;
      push      = host_space;
      push_req  = host_read(BANK, 2, 8 + n % 32);
      rmw_valid = n == int'(MERGE_DELAY);
      rmw_addr  = line;
      rmw_entry = wrq_idx_t'(WRQ_ENTRY);
      @(negedge clk);
      if (n > int'(MERGE_DELAY) && merge_done < 0 && !m_valid[RMW_ENTRY]) begin
        merge_done = cycle - start;
        wrq_data_ready[WRQ_ENTRY] = 1'b1;
      end
      read_waiting = 0;
      for (int e = 0; e < int'(HOSTS); e++) if (m_valid[e] && m_fwd[e]) read_waiting = 1;
      if (!read_waiting) begin
        read_done = cycle - start;
        break;
      end
    end
    if (merge_done < 0 || merge_done > int'(LIMIT + 8))
      fail($sformatf(
           "merge behind hit stream: merge read served %0d cycles after the read", merge_done));
    if (read_done < 0 || read_done > int'(LIMIT + 12))
      fail($sformatf(
           "merge behind hit stream: forwarded read served after %0d cycles, limit %0d",
           read_done,
           LIMIT
           ));
    $display("merge behind hit stream: merge read after %0d cycles, read after %0d, limit %0d",
             merge_done, read_done, LIMIT);
    drive_idle();
    drain("merge behind hit stream");
  endtask

  // While a forwarded read past the limit waits and the kept entry is empty, a younger read to
  // the bank of the next merge read gets no command, and neither does the scrub read. An older
  // read to that bank and a younger read to another bank are served.
  task automatic check_next_merge_bank();
    localparam int unsigned LIMIT = 8;
    localparam int unsigned BANK = 12;
    localparam int unsigned OTHER_BANK = 13;
    localparam int unsigned WRQ_ENTRY = 25;
    localparam int unsigned OLDER = 0;
    localparam int unsigned FORWARDED = 1;
    localparam int unsigned YOUNGER = 2;
    localparam int unsigned ELSEWHERE = 3;
    int start;
    random_on     = 0;
    cfg.age_limit = AGE_W'(LIMIT);
    @(negedge clk);
    all_ready();
    drive_idle();
    wrq_data_ready = '0;
    can_act[BANK]  = 1'b0;
    can_pre[BANK]  = 1'b0;
    can_cas[BANK]  = 1'b0;

    // Older read, forwarded read, younger reads to the held bank and to another bank
    push           = 1'b1;
    push_req       = host_read(BANK, 1, 20);
    @(negedge clk);
    push_req       = host_read(OTHER_BANK, 7, 21);
    push_fwd       = 1'b1;
    push_fwd_entry = wrq_idx_t'(WRQ_ENTRY);
    @(negedge clk);
    push_fwd = 1'b0;
    push_req = host_read(BANK, 2, 22);
    @(negedge clk);
    push_req = host_read(OTHER_BANK, 3, 23);
    @(negedge clk);
    push        = 1'b0;
    scrub_valid = 1'b1;
    scrub_addr  = '{bank: dbank_t'(BANK), row: row_t'(4), col: col_t'(1)};
    @(negedge clk);
    scrub_valid    = 1'b0;
    rmw_next_valid = 1'b1;
    rmw_next_bank  = dbank_t'(BANK);
    wait_cycles(LIMIT + 2);
    @(negedge clk);
    if (queued() != 5 || !m_valid[OLDER] || !m_valid[YOUNGER] || !m_valid[SCRUB_ENTRY])
      fail($sformatf("next merge bank: %0d reads queued, 5 pushed", queued()));
    if (!past_limit(YOUNGER) || !past_limit(FORWARDED))
      fail("next merge bank: the reads are not past the limit");

    // Bank ready, forwarded read waiting
    all_ready();
    wrq_data_ready = '0;
    accept         = 1'b1;
    for (int n = 0; n < 40; n++) begin
      if (pick.valid && (pick.entry == WRQ_W'(YOUNGER) || pick.entry == WRQ_W'(SCRUB_ENTRY)))
        fail($sformatf(
             "next merge bank: entry %0d got %s to the bank of the next merge read",
             pick.entry,
             pick.need.name()
             ));
      @(negedge clk);
    end
    if (m_valid[OLDER]) fail("next merge bank: the older read to the bank was not served");
    if (m_valid[ELSEWHERE]) fail("next merge bank: the younger read to another bank was held");
    if (!m_valid[YOUNGER] || !m_valid[SCRUB_ENTRY] || !m_valid[FORWARDED])
      fail("next merge bank: a held read left the queue");

    // No merge read due
    rmw_next_valid = 1'b0;
    start          = cycle;
    while (m_valid[YOUNGER]) begin
      @(negedge clk);
      if (cycle - start > 12) fail("next merge bank: the younger read stayed held");
    end
    $display("next merge bank: the younger read was served %0d cycles after the hold ended",
             cycle - start);
    drive_idle();
    drain("next merge bank");
  endtask

  // Space flags at the last fill levels. Error reads are pushed back to back with no issue
  // until every host entry is taken. An error read needs no DRAM, so each accepted pick then
  // frees exactly one entry.
  task automatic expect_space(input string step, input int free);
    #1;
    if (free_hosts() != free)
      fail($sformatf("host space, %s: the model has %0d free entries", step, free_hosts()));
    if (host_space != (free > 0) || host_space2 != (free > 1))
      fail($sformatf("host space, %s: flags %0b %0b with %0d free entries", step, host_space,
                     host_space2, free));
  endtask

  task automatic check_host_space();
    random_on     = 0;
    cfg.age_limit = AGE_W'(AGE_TOP);
    @(negedge clk);
    all_ready();
    drive_idle();
    expect_space("empty", HOSTS);
    for (int n = 0; n < int'(HOSTS); n++) begin
      push          = 1'b1;
      push_req      = host_read(n % 32, 0, n);
      push_req.resp = MC_RESP_SLVERR;
      @(negedge clk);
      expect_space("filling", HOSTS - n - 1);
    end
    push = 1'b0;
    @(negedge clk);
    expect_space("full", 0);

    // One issue, then an issue and a push in one cycle
    accept = 1'b1;
    @(negedge clk);
    accept = 1'b0;
    expect_space("one issue", 1);
    accept = 1'b1;
    push   = 1'b1;
    @(negedge clk);
    accept = 1'b0;
    push   = 1'b0;
    expect_space("issue and push", 1);

    // Second free entry, then a push that leaves one
    accept = 1'b1;
    @(negedge clk);
    accept = 1'b0;
    expect_space("second issue", 2);
    push = 1'b1;
    @(negedge clk);
    push = 1'b0;
    expect_space("push from two", 1);
    drive_idle();
    drain("host space");
  endtask

  // Reset in traffic, then a push in the first cycle after reset.
  task automatic check_reset();
    set_rates(60, 50, 60, 80);
    cfg.age_limit = AGE_W'(64);
    random_on = 1;
    wait_cycles(300 + $urandom_range(50));
    @(negedge clk);
    random_on = 0;
    drive_idle();
    rst_n = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    if (queued() != 0) fail("entries left in the model after reset");
    pushed = served;
    rst_n  = 1'b1;
    all_ready();
    push     = 1'b1;
    push_req = host_read(4, 0, 9);
    @(negedge clk);
    push = 1'b0;
    if (queued() != 1 || !m_valid[0]) fail("the push in the first cycle after reset was lost");
    if (!pick.valid || pick.entry != 0) fail("the read pushed after reset was not picked");
    drain("after reset");
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg            = '0;
    cfg.age_limit  = AGE_LIMIT_RESET;
    rst_n          = 1'b0;
    can_act        = '0;
    can_pre        = '0;
    can_cas        = '0;
    write_mode     = 1'b0;
    slot_free      = 1'b0;
    wrq_data_ready = '0;
    issue_slot     = '0;
    auto_precharge = 1'b0;
    push_req       = '0;
    push_fwd       = 1'b0;
    push_fwd_entry = '0;
    rmw_addr       = '0;
    rmw_entry      = '0;
    rmw_next_bank  = '0;
    scrub_addr     = '0;
    drive_idle();
    for (int b = 0; b < int'(DBANKS); b++) begin
      bank_open[b]  = 0;
      bank_row[b]   = '0;
      open_valid[b] = 1'b0;
      open_row[b]   = '0;
    end
    reset_model();
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;

    check_idle_pick();
    check_write_mode();
    check_scrub_lowest();
    check_hit_stream();
    check_merge_behind_id_wait();
    check_merge_behind_hit_stream();
    check_next_merge_bank();
    check_host_space();

    set_rates(50, 60, 70, 80);
    random_phase("random, wide", 15000, 512);
    set_rates(70, 40, 60, 60);
    bank_span = 4;
    row_span  = 2;
    random_phase("random, four banks, short age limit", 15000, 40);
    set_rates(80, 70, 50, 30);
    id_span  = 3;
    fwd_rate = 30;
    random_phase("random, few IDs, few slots", 15000, 100);
    set_rates(60, 30, 80, 90);
    bank_span = 2;
    row_span = 3;
    id_span = 64;
    fwd_rate = 10;
    error_rate = 15;
    random_phase("random, two banks, age limit zero", 10000, 0);
    set_rates(60, 50, 70, 90);
    bank_span  = 8;
    row_span   = 2;
    error_rate = 5;
    random_phase("random, eight banks, age limit 12", 15000, 12);
    check_reset();
    set_rates(60, 60, 70, 80);
    bank_span = 32;
    row_span  = 4;
    id_span   = 16;
    random_phase("random, after reset", 10000, 200);

    $display("host space: %0d cycles full, %0d with one free entry, %0d with two", space_levels[0],
             space_levels[1], space_levels[2]);
    if (picks_over == 0 || picks_hit == 0 || picks_act == 0 || picks_pre == 0 ||
        picks_no_dram == 0 || picks_kept_write == 0 || held_by_id == 0 || held_by_age == 0 ||
        held_by_copy == 0 || held_by_next_merge == 0 || passed_id_wait == 0 || picks_kept_ahead == 0 || push_event_met == 0 ||
        scrub_picks == 0 || scrub_held_by_read == 0 ||
        scrub_held_by_mode == 0 || scrub_push_blocked == 0 || space_levels[0] == 0 ||
        space_levels[1] == 0 || space_levels[2] == 0) begin
      fail($sformatf(
           "rules not exercised: %0d over, %0d hit, %0d ACT, %0d PRE, %0d no DRAM, %0d kept in write mode, held %0d by ID, %0d by age, %0d by copy, %0d by the next merge read, passed %0d reads waiting for their ID, %0d merge reads ahead of older reads, %0d pushes met an event, scrub %0d picks, held %0d by reads, %0d by write mode, %0d offers refused",
           picks_over,
           picks_hit,
           picks_act,
           picks_pre,
           picks_no_dram,
           picks_kept_write,
           held_by_id,
           held_by_age,
           held_by_copy,
           held_by_next_merge,
           passed_id_wait,
           picks_kept_ahead,
           push_event_met,
           scrub_picks,
           scrub_held_by_read,
           scrub_held_by_mode,
           scrub_push_blocked
           ));
    end
    $display("issues: %0d past the limit, %0d row hits, %0d ACT, %0d PRE, %0d without DRAM",
             picks_over, picks_hit, picks_act, picks_pre, picks_no_dram);
    $display("holds: %0d by ID order, %0d by age, %0d by copy data, %0d by the next merge read",
             held_by_id, held_by_age, held_by_copy, held_by_next_merge);
    $display("row hits past an old read that waits for its ID: %0d", passed_id_wait);
    $display("merge reads ahead of an older read past the limit: %0d", picks_kept_ahead);
    $display("scrub: %0d picks, held %0d cycles by other reads and %0d by write mode", scrub_picks,
             scrub_held_by_read, scrub_held_by_mode);
    $display("%0d cycles, %0d reads served", cycle, served);
    $display("PASS cml_mc_rdq_tb");
    $finish;
  end

endmodule
