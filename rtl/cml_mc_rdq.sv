// Read queue of one subchannel.
module cml_mc_rdq
  import cml_mc_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input mc_cfg_t i_cfg,

    // HOST READS
    input  logic     i_push,
    input  rd_req_t  i_push_req,
    input  logic     i_push_fwd,        // served from a write queue entry
    input  wrq_idx_t i_push_fwd_entry,
    output logic     o_host_space,      // at least one free host entry
    output logic     o_host_space2,     // at least two free host entries

    // KEPT ENTRIES
    input  logic       i_rmw_valid,
    input  dram_addr_t i_rmw_addr,
    input  wrq_idx_t   i_rmw_entry,
    output logic       o_rmw_ready,
    input  logic       i_rmw_next_valid,  // a merge read follows the kept one
    input  dbank_t     i_rmw_next_bank,
    input  logic       i_scrub_valid,
    input  dram_addr_t i_scrub_addr,
    output logic       o_scrub_ready,

    input logic [WRQ_ENTRIES-1:0] i_wrq_data_ready,

    // SCHEDULER
    input  bank_event_t              i_bank_event,
    input  logic        [DBANKS-1:0] i_open_valid,
    input  row_t        [DBANKS-1:0] i_open_row,
    input  logic        [DBANKS-1:0] i_can_act,
    input  logic        [DBANKS-1:0] i_can_pre,
    input  logic        [DBANKS-1:0] i_can_cas,
    input  logic                     i_write_mode,
    input  logic                     i_slot_free,
    output q_pick_t                  o_pick,
    output logic        [DBANKS-1:0] o_hit_pending,
    output logic                     o_host_waiting,
    output logic                     o_over_age,
    input  q_issue_t                 i_issue,
    input  ret_idx_t                 i_issue_slot,

    // READ RETURN
    output logic       o_ret_alloc_valid,
    output ret_alloc_t o_ret_alloc,
    output logic       o_copy_valid,
    output wrq_idx_t   o_copy_entry,
    output ret_idx_t   o_copy_slot
);

  localparam int unsigned HOSTS = RDQ_HOST_ENTRIES;
  localparam int unsigned RMW_ENTRY = RDQ_HOST_ENTRIES;
  localparam int unsigned SCRUB_ENTRY = RDQ_HOST_ENTRIES + 1;
  localparam int unsigned PAIRS = RDQ_ENTRIES * (RDQ_ENTRIES - 1) / 2;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // Position of the pair i < j in the age triangle.
  function automatic int unsigned pair_index(input int unsigned i, input int unsigned j);
    return i * (2 * RDQ_ENTRIES - i - 1) / 2 + (j - i - 1);
  endfunction

  // Row-hit flag of a read pushed in this cycle, with this cycle's bank event applied.
  function automatic logic push_hit(input dbank_t bank, input row_t row, input logic open_valid,
                                    input row_t open_row, input bank_event_t bank_event);
    logic hit;
    hit = open_valid && open_row == row;
    if (bank_event.act && bank_event.bank == bank) hit = bank_event.row == row;
    if (bank_event.pre && (bank_event.all || bank_event.bank == bank)) hit = 1'b0;
    return hit;
  endfunction

  // ENTRY STATE
  logic [RDQ_ENTRIES-1:0] valid_r;
  logic [RDQ_ENTRIES-1:0] valid_nxt;
  logic [RDQ_ENTRIES-1:0] hit_r;  // the bank is open on the entry's row
  logic [RDQ_ENTRIES-1:0] hit_nxt;
  dram_addr_t addr_r[RDQ_ENTRIES];
  logic [AGE_W-1:0] age_r[RDQ_ENTRIES];
  logic [AGE_W-1:0] age_nxt[RDQ_ENTRIES];
  logic [RDQ_ENTRIES-1:0] over_r;  // at or past the age limit
  logic [RDQ_ENTRIES-1:0] over_nxt;
  logic [PAIRS-1:0] before_r;  // entry i older than entry j, for i < j
  logic [PAIRS-1:0] before_nxt;
  logic [HOSTS-1:0] behind_fwd_r;  // younger than a forwarded read past the limit
  logic [HOSTS-1:0] behind_fwd_nxt;
  logic scrub_behind_fwd_r;
  logic scrub_behind_fwd_nxt;

  // Host entries only
  mc_id_t id_r[HOSTS];
  mc_burst_t burst_r[HOSTS];
  logic [1:0] resp_r[HOSTS];
  logic [MC_LEN_W-1:0] len_r[HOSTS];
  logic [HOSTS-1:0] fwd_r;
  wrq_idx_t fwd_entry_r[HOSTS];
  logic [HOSTS-1:0] tail_r;  // youngest queued read of its ID
  logic [HOSTS-1:0] tail_nxt;
  logic [HOSTS-1:0] dep_valid_r;  // waits for an older read of its ID
  logic [HOSTS-1:0] dep_valid_nxt;
  rdq_idx_t dep_r[HOSTS];
  wrq_idx_t rmw_entry_r;

  // AGE ORDER
  logic [RDQ_ENTRIES-1:0] older[RDQ_ENTRIES];  // [i][j]: i older than j

  always_comb begin
    for (int unsigned i = 0; i < RDQ_ENTRIES; i++) begin
      older[i] = '0;
      for (int unsigned j = 0; j < RDQ_ENTRIES; j++) begin
        if (i < j) older[i][j] = before_r[pair_index(i, j)];
        else if (i > j) older[i][j] = !before_r[pair_index(j, i)];
      end
    end
  end

  // PUSH
  logic     [      HOSTS-1:0] fwd_nxt;
  logic     [      HOSTS-1:0] fwd_over_nxt;
  logic     [      HOSTS-1:0] host_free;
  logic     [      HOSTS-1:0] host_first;  // lowest free host entry
  rdq_idx_t                   host_slot;
  logic                       rmw_push;
  logic                       scrub_push;
  logic     [RDQ_ENTRIES-1:0] push_vec;
  logic     [RDQ_ENTRIES-1:0] push_hit_vec;
  logic                       host_push_hit;
  logic                       rmw_push_hit;
  logic                       scrub_push_hit;
  logic     [      HOSTS-1:0] same_id_tail;
  rdq_idx_t                   same_id_entry;

  assign host_free = ~valid_r[HOSTS-1:0];
  assign o_host_space = |host_free;
  assign o_host_space2 = |(host_free & ~host_first);
  assign o_rmw_ready = !valid_r[RMW_ENTRY];
  assign o_scrub_ready = !valid_r[SCRUB_ENTRY] && !i_push;
  assign rmw_push = i_rmw_valid && o_rmw_ready;
  assign scrub_push = i_scrub_valid && o_scrub_ready;

  always_comb begin
    host_slot = '0;
    for (int unsigned e = 0; e < HOSTS; e++) begin
      host_first[e] = host_free[e] && (host_free & ((HOSTS'(1) << e) - 1'b1)) == '0;
      host_slot     = host_slot | ({RDQ_W{host_first[e]}} & rdq_idx_t'(e));
    end
  end

  assign host_push_hit = push_hit(
      i_push_req.addr.bank,
      i_push_req.addr.row,
      i_open_valid[i_push_req.addr.bank],
      i_open_row[i_push_req.addr.bank],
      i_bank_event
  );
  assign rmw_push_hit = push_hit(
      i_rmw_addr.bank,
      i_rmw_addr.row,
      i_open_valid[i_rmw_addr.bank],
      i_open_row[i_rmw_addr.bank],
      i_bank_event
  );
  assign scrub_push_hit = push_hit(
      i_scrub_addr.bank,
      i_scrub_addr.row,
      i_open_valid[i_scrub_addr.bank],
      i_open_row[i_scrub_addr.bank],
      i_bank_event
  );
  assign push_vec = {scrub_push, rmw_push, {HOSTS{i_push}} & host_first};
  assign push_hit_vec = {scrub_push_hit, rmw_push_hit, {HOSTS{host_push_hit}}};

  // ISSUE
  logic                       issue_cas;
  rdq_idx_t                   issue_entry;
  logic     [RDQ_ENTRIES-1:0] issue_vec;

  assign issue_cas   = i_issue.valid && i_issue.need == NEED_CAS;
  assign issue_entry = i_issue.entry[RDQ_W-1:0];

  always_comb begin
    issue_vec = '0;
    issue_vec[issue_entry] = issue_cas;
  end

  // Same-ID order
  // A tail that issues in this cycle is not matched, because its entry is freed at the end of
  // the cycle.
  always_comb begin
    same_id_entry = '0;
    for (int unsigned e = 0; e < HOSTS; e++) begin
      same_id_tail[e] = valid_r[e] && tail_r[e] && !issue_vec[e] && id_r[e] == i_push_req.id;
      same_id_entry   = same_id_entry | ({RDQ_W{same_id_tail[e]}} & rdq_idx_t'(e));
    end
  end

  // ENTRY UPDATE
  always_comb begin
    valid_nxt = (valid_r & ~issue_vec) | push_vec;

    for (int unsigned e = 0; e < RDQ_ENTRIES; e++) begin
      logic             act_match;
      logic             pre_match;
      logic [AGE_W-1:0] aged;
      act_match = i_bank_event.act && i_bank_event.bank == addr_r[e].bank;
      pre_match = i_bank_event.pre && (i_bank_event.all || i_bank_event.bank == addr_r[e].bank);
      if (push_vec[e]) hit_nxt[e] = push_hit_vec[e];
      else if (act_match) hit_nxt[e] = i_bank_event.row == addr_r[e].row;
      else if (pre_match) hit_nxt[e] = 1'b0;
      else hit_nxt[e] = hit_r[e];

      // The limit compare works on the counted age and the push select follows it, which keeps
      // the free-entry search off this path.
      aged = (age_r[e] == AGE_MAX) ? AGE_MAX : age_r[e] + 1'b1;
      age_nxt[e] = push_vec[e] ? '0 : aged;
      if (push_vec[e]) over_nxt[e] = i_cfg.age_limit == '0;
      else over_nxt[e] = valid_r[e] && !issue_vec[e] && aged >= i_cfg.age_limit;
    end

    // A waiting scrub read never counts as old. It would otherwise end drains and hold back
    // row hits, which would lift it above the lowest priority.
    over_nxt[SCRUB_ENTRY] = 1'b0;

    // Forwarded reads past the limit
    // While one waits, the kept entry counts as old. Its merge read is usually pushed after that
    // read, and it would otherwise lose to every row hit of its bank until its own limit.
    for (int unsigned e = 0; e < HOSTS; e++) begin
      fwd_nxt[e] = (i_push && host_first[e]) ? i_push_fwd : fwd_r[e];
    end
    fwd_over_nxt = over_nxt[HOSTS-1:0] & fwd_nxt;
    over_nxt[RMW_ENTRY] = over_nxt[RMW_ENTRY] || (valid_nxt[RMW_ENTRY] && fwd_over_nxt != '0);

    for (int unsigned e = 0; e < HOSTS; e++) begin
      if (push_vec[e]) begin
        tail_nxt[e]      = 1'b1;
        dep_valid_nxt[e] = |same_id_tail;
      end else begin
        tail_nxt[e]      = tail_r[e] && !(i_push && same_id_tail[e]);
        dep_valid_nxt[e] = dep_valid_r[e] && !(issue_cas && issue_entry == dep_r[e]);
      end
    end

    for (int unsigned i = 0; i < RDQ_ENTRIES; i++) begin
      for (int unsigned j = i + 1; j < RDQ_ENTRIES; j++) begin
        if (push_vec[j]) before_nxt[pair_index(i, j)] = 1'b1;
        else if (push_vec[i]) before_nxt[pair_index(i, j)] = 1'b0;
        else before_nxt[pair_index(i, j)] = before_r[pair_index(i, j)];
      end
    end

    for (int unsigned j = 0; j < HOSTS; j++) begin
      behind_fwd_nxt[j] = 1'b0;
      for (int unsigned f = 0; f < HOSTS; f++) begin
        if (f < j && fwd_over_nxt[f] && before_nxt[pair_index(f, j)]) behind_fwd_nxt[j] = 1'b1;
        if (f > j && fwd_over_nxt[f] && !before_nxt[pair_index(j, f)]) behind_fwd_nxt[j] = 1'b1;
      end
    end
    scrub_behind_fwd_nxt = 1'b0;
    for (int unsigned f = 0; f < HOSTS; f++) begin
      if (fwd_over_nxt[f] && before_nxt[pair_index(f, SCRUB_ENTRY)]) scrub_behind_fwd_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r            <= '0;
      hit_r              <= '0;
      before_r           <= '0;
      tail_r             <= '0;
      dep_valid_r        <= '0;
      age_r              <= '{default: '0};
      over_r             <= '0;
      behind_fwd_r       <= '0;
      scrub_behind_fwd_r <= 1'b0;
    end else begin
      valid_r            <= valid_nxt;
      hit_r              <= hit_nxt;
      before_r           <= before_nxt;
      tail_r             <= tail_nxt;
      dep_valid_r        <= dep_valid_nxt;
      age_r              <= age_nxt;
      over_r             <= over_nxt;
      behind_fwd_r       <= behind_fwd_nxt;
      scrub_behind_fwd_r <= scrub_behind_fwd_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      addr_r[host_slot]      <= i_push_req.addr;
      id_r[host_slot]        <= i_push_req.id;
      burst_r[host_slot]     <= i_push_req.burst;
      resp_r[host_slot]      <= i_push_req.resp;
      len_r[host_slot]       <= i_push_req.len;
      fwd_r[host_slot]       <= i_push_fwd;
      fwd_entry_r[host_slot] <= i_push_fwd_entry;
      dep_r[host_slot]       <= same_id_entry;
    end
    if (rmw_push) begin
      addr_r[RMW_ENTRY] <= i_rmw_addr;
      rmw_entry_r       <= i_rmw_entry;
    end
    if (scrub_push) addr_r[SCRUB_ENTRY] <= i_scrub_addr;
  end

  // ENTRY CLASSES
  // A forwarded or error read never reaches DRAM. Its bank and hit flag are ignored.
  logic [RDQ_ENTRIES-1:0] no_dram;
  logic [RDQ_ENTRIES-1:0] dram;
  logic [RDQ_ENTRIES-1:0] dram_hit;
  logic [RDQ_ENTRIES-1:0] id_wait;  // waits for an older read of its ID
  logic [RDQ_ENTRIES-1:0] bank_holder;
  logic [RDQ_ENTRIES-1:0] cas_class;

  always_comb begin
    no_dram = '0;
    id_wait = '0;
    for (int unsigned e = 0; e < HOSTS; e++) begin
      no_dram[e] = fwd_r[e] || resp_r[e] != MC_RESP_OKAY;
      id_wait[e] = dep_valid_r[e];
    end
    dram        = valid_r & ~no_dram;
    dram_hit    = dram & hit_r;
    bank_holder = over_r & dram & ~id_wait;
    cas_class   = hit_r | no_dram;
  end

  // Order between entries
  // The kept entry is placed ahead of every read younger than a waiting forwarded read past the
  // limit. It is old then, so this only moves it within the old class.
  logic [RDQ_ENTRIES-1:0] ahead[RDQ_ENTRIES];  // [i][j]: i ahead of j in the age order

  always_comb begin
    for (int unsigned i = 0; i < RDQ_ENTRIES; i++) ahead[i] = older[i];
    for (int unsigned j = 0; j < HOSTS; j++) begin
      ahead[RMW_ENTRY][j] = older[RMW_ENTRY][j] || behind_fwd_r[j];
      ahead[j][RMW_ENTRY] = older[j][RMW_ENTRY] && !behind_fwd_r[j];
    end
    ahead[RMW_ENTRY][SCRUB_ENTRY] = older[RMW_ENTRY][SCRUB_ENTRY] || scrub_behind_fwd_r;
    ahead[SCRUB_ENTRY][RMW_ENTRY] = older[SCRUB_ENTRY][RMW_ENTRY] && !scrub_behind_fwd_r;
  end

  // Same-bank pairs
  // An older entry past the age limit holds back every younger CAS to its bank, which keeps a
  // row-hit stream from starving it. An entry that waits for an older read of its ID holds back
  // nothing, because that read can itself wait for a merge read in the same bank. It becomes a
  // holder in the cycle after that read issues.
  logic [RDQ_ENTRIES-1:0] cas_blocked;
  logic [RDQ_ENTRIES-1:0] other_hit;

  always_comb begin
    cas_blocked = '0;
    other_hit   = '0;
    for (int unsigned i = 0; i < RDQ_ENTRIES; i++) begin
      for (int unsigned j = i + 1; j < RDQ_ENTRIES; j++) begin
        if (addr_r[i].bank == addr_r[j].bank) begin
          if (bank_holder[i] && ahead[i][j]) cas_blocked[j] = 1'b1;
          if (bank_holder[j] && ahead[j][i]) cas_blocked[i] = 1'b1;
          if (dram_hit[i]) other_hit[j] = 1'b1;
          if (dram_hit[j]) other_hit[i] = 1'b1;
        end
      end
    end
  end

  // Precedence between entries
  // The scrub read goes behind every other read, so it is picked only when no other read is
  // eligible, and the other picks do not wait for its eligibility.
  logic [RDQ_ENTRIES-1:0] beaten_by[RDQ_ENTRIES];  // [j][i]: i goes ahead of j

  always_comb begin
    for (int unsigned j = 0; j < RDQ_ENTRIES; j++) begin
      for (int unsigned i = 0; i < RDQ_ENTRIES; i++) begin
        if (i == SCRUB_ENTRY) beaten_by[j][i] = 1'b0;
        else if (j == SCRUB_ENTRY) beaten_by[j][i] = 1'b1;
        else if (over_r[i] != over_r[j]) beaten_by[j][i] = over_r[i];
        else if (!over_r[i] && cas_class[i] != cas_class[j]) beaten_by[j][i] = cas_class[i];
        else beaten_by[j][i] = ahead[i][j];
      end
    end
  end

  // Bank of the next merge read
  // While a forwarded read past the limit waits, the host reads behind it and the scrub read
  // give no command to the bank of the merge read that follows the kept one. An ACT to another
  // row there between two merge reads would cost the next one a whole row cycle.
  logic [HOSTS-1:0] fwd_over;
  logic [RDQ_ENTRIES-1:0] next_merge_held;

  assign fwd_over = over_r[HOSTS-1:0] & fwd_r;

  always_comb begin
    next_merge_held = '0;
    for (int unsigned e = 0; e < HOSTS; e++) begin
      next_merge_held[e] = behind_fwd_r[e] && !no_dram[e] && addr_r[e].bank == i_rmw_next_bank;
    end
    next_merge_held[SCRUB_ENTRY] = fwd_over != '0 && addr_r[SCRUB_ENTRY].bank == i_rmw_next_bank;
    if (!i_rmw_next_valid) next_merge_held = '0;
  end

  // PICK
  logic  [     DBANKS-1:0] miss_ready;
  logic  [      HOSTS-1:0] copy_ready;
  logic  [RDQ_ENTRIES-1:0] eligible;
  logic  [RDQ_ENTRIES-1:0] pick_vec;
  need_e                   need       [RDQ_ENTRIES];

  assign miss_ready = (i_open_valid & i_can_pre) | (~i_open_valid & i_can_act);

  always_comb begin
    for (int unsigned e = 0; e < HOSTS; e++) begin
      copy_ready[e] = !fwd_r[e] || i_wrq_data_ready[fwd_entry_r[e]];
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < RDQ_ENTRIES; e++) begin
      dbank_t bank;
      logic   ready;
      bank = addr_r[e].bank;
      if (no_dram[e]) begin
        need[e] = NEED_CAS;
        ready   = 1'b1;
      end else if (hit_r[e]) begin
        need[e] = NEED_CAS;
        ready   = i_can_cas[bank] && !cas_blocked[e];
      end else begin
        need[e] = i_open_valid[bank] ? NEED_PRE : NEED_ACT;
        ready   = miss_ready[bank];
      end
      eligible[e] = valid_r[e] && ready && !next_merge_held[e];
    end
    for (int unsigned e = 0; e < HOSTS; e++) begin
      if (i_write_mode || !i_slot_free || dep_valid_r[e] || !copy_ready[e]) eligible[e] = 1'b0;
    end

    if (i_write_mode) eligible[SCRUB_ENTRY] = 1'b0;
  end

  always_comb begin
    for (int unsigned e = 0; e < RDQ_ENTRIES; e++) begin
      pick_vec[e] = eligible[e] && !(|(eligible & beaten_by[e]));
    end
  end

  // Pick fields by one-hot select
  rdq_idx_t                  pick_entry;
  need_e                     pick_need;
  dram_addr_t                pick_addr;
  logic                      pick_last_hit;
  logic                      pick_no_dram;
  logic                      pick_over;
  mc_id_t                    pick_id;
  mc_burst_t                 pick_burst;
  logic       [         1:0] pick_resp;
  logic       [MC_LEN_W-1:0] pick_len;
  logic                      pick_fwd;
  wrq_idx_t                  pick_fwd_entry;

  always_comb begin
    logic [1:0] need_bits;
    pick_entry    = '0;
    need_bits     = '0;
    pick_addr     = '0;
    pick_last_hit = 1'b0;
    pick_no_dram  = 1'b0;
    pick_over     = 1'b0;
    for (int unsigned e = 0; e < RDQ_ENTRIES; e++) begin
      pick_entry    = pick_entry | ({RDQ_W{pick_vec[e]}} & rdq_idx_t'(e));
      need_bits     = need_bits | ({2{pick_vec[e]}} & need[e]);
      pick_addr     = pick_addr | ({$bits(dram_addr_t) {pick_vec[e]}} & addr_r[e]);
      pick_last_hit = pick_last_hit | (pick_vec[e] && dram_hit[e] && !other_hit[e]);
      pick_no_dram  = pick_no_dram | (pick_vec[e] && no_dram[e]);
      pick_over     = pick_over | (pick_vec[e] && over_r[e]);
    end
    pick_need      = need_e'(need_bits);

    pick_id        = '0;
    pick_burst     = '0;
    pick_resp      = '0;
    pick_len       = '0;
    pick_fwd       = 1'b0;
    pick_fwd_entry = '0;
    for (int unsigned e = 0; e < HOSTS; e++) begin
      pick_id        = pick_id | ({MC_ID_W{pick_vec[e]}} & id_r[e]);
      pick_burst     = pick_burst | ({$bits(mc_burst_t) {pick_vec[e]}} & burst_r[e]);
      pick_resp      = pick_resp | ({2{pick_vec[e]}} & resp_r[e]);
      pick_len       = pick_len | ({MC_LEN_W{pick_vec[e]}} & len_r[e]);
      pick_fwd       = pick_fwd | (pick_vec[e] && fwd_r[e]);
      pick_fwd_entry = pick_fwd_entry | ({WRQ_W{pick_vec[e]}} & fwd_entry_r[e]);
    end
  end

  always_comb begin
    o_pick           = '0;
    o_pick.valid     = |eligible;
    o_pick.entry     = WRQ_W'(pick_entry);
    o_pick.need      = pick_need;
    o_pick.addr      = pick_addr;
    o_pick.last_hit  = pick_last_hit;
    o_pick.no_dram   = pick_no_dram;
    o_pick.kept      = pick_vec[RMW_ENTRY] || pick_vec[SCRUB_ENTRY];
    o_pick.over_age  = pick_over;
    o_pick.tag.kind  = RD_HOST;
    o_pick.tag.index = '0;
    if (pick_vec[RMW_ENTRY]) begin
      o_pick.tag.kind  = RD_RMW;
      o_pick.tag.index = rmw_entry_r;
    end
    if (pick_vec[SCRUB_ENTRY]) o_pick.tag.kind = RD_SCRUB;
  end

  // STATUS
  always_comb begin
    o_hit_pending = '0;
    for (int unsigned e = 0; e < RDQ_ENTRIES; e++) begin
      if (dram_hit[e]) o_hit_pending[addr_r[e].bank] = 1'b1;
    end
  end

  assign o_host_waiting    = |valid_r[HOSTS-1:0];
  assign o_over_age        = |over_r;

  // READ RETURN
  // The fields come from the pick, which the scheduler issues unchanged.
  assign o_ret_alloc_valid = issue_cas && issue_entry < rdq_idx_t'(HOSTS);

  always_comb begin
    o_ret_alloc         = '0;
    o_ret_alloc.slot    = i_issue_slot;
    o_ret_alloc.id      = pick_id;
    o_ret_alloc.burst   = pick_burst;
    o_ret_alloc.resp    = pick_resp;
    o_ret_alloc.len     = pick_len;
    o_ret_alloc.no_data = pick_resp != MC_RESP_OKAY;
  end

  assign o_copy_valid = o_ret_alloc_valid && pick_fwd;
  assign o_copy_entry = pick_fwd_entry;
  assign o_copy_slot  = i_issue_slot;

  // Only the age limit is read from the configuration.
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg, i_issue.entry};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [RDQ_ENTRIES-1:0] rank_seen;
  logic                   dep_bad;
  logic                   tail_bad;
  logic                   hit_bad;

  always_comb begin
    rank_seen = '0;
    for (int unsigned e = 0; e < RDQ_ENTRIES; e++) begin
      int unsigned rank;
      rank = 0;
      for (int unsigned i = 0; i < RDQ_ENTRIES; i++) begin
        if (valid_r[i] && older[i][e]) rank++;
      end
      if (valid_r[e]) rank_seen[rank[RDQ_W-1:0]] = 1'b1;
    end

    dep_bad  = 1'b0;
    tail_bad = 1'b0;
    for (int unsigned e = 0; e < HOSTS; e++) begin
      if (valid_r[e] && dep_valid_r[e]) begin
        if (dep_r[e] >= rdq_idx_t'(HOSTS) || !valid_r[dep_r[e]] || !older[dep_r[e]][e] ||
            id_r[dep_r[e]] != id_r[e]) begin
          dep_bad = 1'b1;
        end
      end
      for (int unsigned i = e + 1; i < HOSTS; i++) begin
        if (valid_r[e] && valid_r[i] && tail_r[e] && tail_r[i] && id_r[e] == id_r[i]) begin
          tail_bad = 1'b1;
        end
      end
    end

    hit_bad = 1'b0;
    for (int unsigned e = 0; e < RDQ_ENTRIES; e++) begin
      if (dram[e] && hit_r[e] != (i_open_valid[addr_r[e].bank] &&
                                  i_open_row[addr_r[e].bank] == addr_r[e].row)) begin
        hit_bad = 1'b1;
      end
    end
  end

  // Queue space
  a_push_with_space :
  assert property (@(posedge i_clk) !i_rst_n || !i_push || o_host_space);
  a_host_space2_count :
  assert property (@(posedge i_clk) !i_rst_n || o_host_space2 == ($countones(host_free) >= 2));
  a_push_known_resp :
  assert property (@(posedge i_clk) !i_rst_n || !i_push || !i_push_fwd ||
                   i_push_req.resp == MC_RESP_OKAY);

  // Age order and dependencies
  a_next_merge_bank_held :
  assert property (@(posedge i_clk) !i_rst_n || (pick_vec & next_merge_held) == '0);
  a_kept_old_behind_forwarded :
  assert property (@(posedge i_clk) !i_rst_n || behind_fwd_r == '0 || !valid_r[RMW_ENTRY] ||
                   over_r[RMW_ENTRY]);
  a_age_ranks_distinct :
  assert property (@(posedge i_clk) !i_rst_n || $countones(rank_seen) == $countones(valid_r));
  a_dep_target :
  assert property (@(posedge i_clk) !i_rst_n || !dep_bad);
  a_one_tail_per_id :
  assert property (@(posedge i_clk) !i_rst_n || !tail_bad);

  // Row-hit flags follow the scheduler's open rows
  a_hit_matches_open_row :
  assert property (@(posedge i_clk) !i_rst_n || !hit_bad);
  a_one_bank_event :
  assert property (@(posedge i_clk) !i_rst_n || !(i_bank_event.act && i_bank_event.pre));

  // Pick and issue
  a_pick_one_hot :
  assert property (@(posedge i_clk) !i_rst_n || $onehot0(pick_vec));
  a_issue_is_pick :
  assert property (@(posedge i_clk) !i_rst_n || !i_issue.valid ||
                   (o_pick.valid && i_issue.entry == o_pick.entry &&
                    i_issue.need == o_pick.need));
  a_no_kept_host_in_write_mode :
  assert property (@(posedge i_clk) !i_rst_n || !i_write_mode || !o_pick.valid || o_pick.kept);
  a_scrub_read_mode_only :
  assert property (@(posedge i_clk) !i_rst_n || !i_write_mode || !pick_vec[SCRUB_ENTRY]);
  a_scrub_lowest :
  assert property (@(posedge i_clk) !i_rst_n || !pick_vec[SCRUB_ENTRY] ||
                   eligible[SCRUB_ENTRY-1:0] == '0);
  a_scrub_not_with_host_push :
  assert property (@(posedge i_clk) !i_rst_n || !(i_push && scrub_push));
`endif

endmodule
