// Random test of the tag pipeline against a reference model of the set rows and the victim search.
module cml_tag_pipe_tb;
  import cml_pkg::*;

  localparam int unsigned PASSES = 24_000;
  localparam int unsigned WATCHDOG = 400_000;
  localparam int unsigned RESET_AT = PASSES / 2;  // pass count of the mid-traffic reset
  localparam int unsigned STATE_LSB = TAG_W;
  localparam int unsigned CHECK_LSB = TAG_DATA_W;
  localparam int unsigned HAMMING_W = TAG_CHECK_W - 1;
  localparam int unsigned MRU_LSB = WAYS * RRPV_W;
  localparam int unsigned SET_POOL = 6;
  localparam int unsigned TAG_POOL = 24;
  localparam int unsigned NORMAL_BEAT = 3;  // I to W
  localparam int unsigned LONG_BEAT = 5;
  localparam int unsigned RAW_LANE_WAYS = 4;  // ways hashed from the macro bits at T1
  localparam int unsigned LANE_CYCLES = WAYS / RAW_LANE_WAYS;  // T1, T2, S3 and S4
  localparam int unsigned KEY_W = BANK_W - BANK_GROUP_LSB;

  // Flight classes
  localparam int unsigned KIND_HIT = 0;
  localparam int unsigned KIND_ATTACH = 1;
  localparam int unsigned KIND_ALLOC = 2;
  localparam int unsigned KIND_MAINT = 3;
  localparam int unsigned KIND_READ_ERR = 4;
  localparam int unsigned KIND_WRITE_ERR = 5;

  // Injected tag errors
  localparam int unsigned INJECT_NONE = 0;
  localparam int unsigned INJECT_CE = 1;
  localparam int unsigned INJECT_UE = 2;

  // Tracker stimulus
  localparam int unsigned TRACK_SPARSE = 0;  // few bits set, a few change per cycle
  localparam int unsigned TRACK_DENSE = 1;  // most bits set, a few change per cycle
  localparam int unsigned TRACK_CHURN = 2;  // every bit random in every cycle

  // Search rules, each left out once to see that it decided a pass
  localparam int unsigned RULE_NONE = 0;
  localparam int unsigned RULE_SYNDROME = 1;
  localparam int unsigned RULE_MRU = 2;
  localparam int unsigned RULE_RESERVED = 3;
  localparam int unsigned RULE_MARKED = 4;
  localparam int unsigned RULE_KEY = 5;
  localparam int unsigned RULES = 6;

  // DUT PORTS
  logic                           clk;
  logic                           rst_n;
  logic                           init_done;
  logic                           slot_free;
  logic                           pass_valid;
  pass_t                          pass;
  logic          [BUSY_SLOTS-1:0] busy_valid;
  set_t          [BUSY_SLOTS-1:0] busy_set;
  logic                           rd_miss_valid;
  axi_id_t                        rd_miss_id;
  logic                           b_valid;
  axi_id_t                        b_id;
  logic          [           1:0] b_resp;
  line_addr_t                     mshr_cam_line;
  logic                           mshr_cam_hit;
  mshr_idx_t                      mshr_cam_idx;
  way_t                           mshr_cam_way;
  logic          [      WAYS-1:0] mshr_resv_mask;
  mshr_idx_t                      mshr_alloc_idx;
  logic                           mshr_alloc_valid;
  mshr_alloc_t                    mshr_alloc;
  logic                           mshr_attach_valid;
  mshr_idx_t                      mshr_attach_idx;
  mshr_req_t                      mshr_attach_req;
  line_addr_t                     wbq_cam_line;
  logic                           wbq_cam_hit;
  wbq_idx_t                       wbq_cam_idx;
  logic                           wbq_pin_valid;
  wbq_idx_t                       wbq_pin_idx;
  wbq_idx_t                       wbq_alloc_idx;
  logic                           wbq_alloc_valid;
  line_addr_t                     wbq_alloc_line;
  logic          [           1:0] op_valid;
  data_op_t      [           1:0] op;
  logic          [     BANKS-1:0] tracker;
  logic          [     BANKS-1:0] tracker_ahead     [LANE_CYCLES];  // this cycle and the next three
  logic          [     BANKS-1:0] tracker_newest;
  logic                           track_set_valid;
  bank_t                          track_set_bank;
  logic                           search_disable;
  hash_mask_t    [    BANK_W-1:0] hash_mask;
  logic                           maint_done_valid;
  maint_result_t                  maint_result;
  err_event_t                     err;

  cml_tag_pipe u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .o_init_done        (init_done),
      .o_slot_free        (slot_free),
      .i_pass_valid       (pass_valid),
      .i_pass             (pass),
      .o_busy_valid       (busy_valid),
      .o_busy_set         (busy_set),
      .o_rd_miss_valid    (rd_miss_valid),
      .o_rd_miss_id       (rd_miss_id),
      .o_b_valid          (b_valid),
      .o_b_id             (b_id),
      .o_b_resp           (b_resp),
      .o_mshr_cam_line    (mshr_cam_line),
      .i_mshr_cam_hit     (mshr_cam_hit),
      .i_mshr_cam_idx     (mshr_cam_idx),
      .i_mshr_cam_way     (mshr_cam_way),
      .i_mshr_resv_mask   (mshr_resv_mask),
      .i_mshr_alloc_idx   (mshr_alloc_idx),
      .o_mshr_alloc_valid (mshr_alloc_valid),
      .o_mshr_alloc       (mshr_alloc),
      .o_mshr_attach_valid(mshr_attach_valid),
      .o_mshr_attach_idx  (mshr_attach_idx),
      .o_mshr_attach_req  (mshr_attach_req),
      .o_wbq_cam_line     (wbq_cam_line),
      .i_wbq_cam_hit      (wbq_cam_hit),
      .i_wbq_cam_idx      (wbq_cam_idx),
      .o_wbq_pin_valid    (wbq_pin_valid),
      .o_wbq_pin_idx      (wbq_pin_idx),
      .i_wbq_alloc_idx    (wbq_alloc_idx),
      .o_wbq_alloc_valid  (wbq_alloc_valid),
      .o_wbq_alloc_line   (wbq_alloc_line),
      .o_op_valid         (op_valid),
      .o_op               (op),
      .i_tracker          (tracker),
      .o_track_set_valid  (track_set_valid),
      .o_track_set_bank   (track_set_bank),
      .i_search_disable   (search_disable),
      .i_hash_mask        (hash_mask),
      .o_maint_done_valid (maint_done_valid),
      .o_maint_result     (maint_result),
      .o_err              (err)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // STIMULUS STATE
  int unsigned seed;
  int unsigned random_state;
  int unsigned errors;
  int unsigned cycle;  // cycles since the last reset ended
  int unsigned passes;
  set_t set_pool[SET_POOL];
  tag_t tag_pool[TAG_POOL];
  int unsigned free_percent;  // MSHR and WBQ release rate
  int unsigned inject_percent;
  int unsigned scramble_percent;  // backdoor changes of RRPVs, MRU and DIRTY state
  int unsigned tracker_mode;
  int unsigned disable_flip_percent;
  bit issue_enable;

  // REFERENCE MODEL OF THE ROWS
  logic [STATE_W-1:0] model_state[SETS][WAYS];
  tag_t model_tag[SETS][WAYS];
  logic [RRPV_W-1:0] model_rrpv[SETS][WAYS];
  way_t model_mru[SETS];
  int unsigned inject_kind[SETS][WAYS];
  tag_t inject_raw[SETS][WAYS];  // tag bits as stored after a CE
  logic [KEY_W-1:0] model_key;  // bank group of the last own DIRTY selection

  // MSHR AND WBQ MODELS
  logic mshr_valid[MSHRS];
  line_addr_t mshr_line[MSHRS];
  way_t mshr_way[MSHRS];
  int mshr_pin[MSHRS];  // WBQ entry pinned by the fill, or -1
  logic wbq_valid[WBQ_ENTRIES];
  line_addr_t wbq_line[WBQ_ENTRIES];
  int unsigned wbq_age[WBQ_ENTRIES];
  int unsigned wbq_pins[WBQ_ENTRIES];
  int unsigned wbq_clock;

  // PASSES IN FLIGHT
  typedef struct {
    pass_t                        pass;
    int unsigned                  issue_cycle;
    int unsigned                  w_cycle;
    bit                           decided;
    int unsigned                  kind;
    bit                           long_pass;
    bit                           reads_rows;
    way_t                         way;           // hit, attach, victim or maintenance way
    way_t                         rrip_way;
    bit                           searched;
    bit                           moved;
    bit                           victim_dirty;
    line_addr_t                   victim_line;
    bank_t                        victim_bank;
    bit                           evict;
    bit                           fill;          // allocation with an MSHR
    mshr_idx_t                    mshr_idx;
    bit                           wbq_hit;
    wbq_idx_t                     wbq_idx;
    bit                           retry;
    bit                           err_valid;
    bit                           err_ue;
    way_t                         err_way;
    logic [WAYS-1:0][STATE_W-1:0] new_state;
    tag_t [WAYS-1:0]              new_tag;
    logic [WAYS-1:0][RRPV_W-1:0]  new_rrpv;
    way_t                         new_mru;
  } flight_t;

  flight_t flights[$];
  set_t row_checks[$];  // sets whose rows are compared one cycle after W

  // COVERAGE
  int unsigned cover_read_hit;
  int unsigned cover_write_hit_full;
  int unsigned cover_write_hit_partial;
  int unsigned cover_read_miss_clean;
  int unsigned cover_read_miss_dirty;
  int unsigned cover_write_miss_full_dirty;
  int unsigned cover_write_miss_full_clean;
  int unsigned cover_write_miss_partial;
  int unsigned cover_attach_read;
  int unsigned cover_attach_write;
  int unsigned cover_aging;
  int unsigned cover_from_wbq;
  int unsigned cover_maint_write_back;
  int unsigned cover_maint_invalidate;
  int unsigned cover_maint_retry;
  int unsigned cover_read_err;
  int unsigned cover_write_err;
  int unsigned cover_ce;
  int unsigned cover_ue;
  int unsigned cover_ce_hit;  // hit on an entry with a corrected bit
  int unsigned cover_near_miss;  // stored tag one bit from the pass tag, no hit
  int unsigned cover_long;
  int unsigned cover_back_to_back;  // a pass in T1 while the previous one is at W
  int unsigned cover_search_clean;  // search from a CLEAN RRIP victim moved the victim
  int unsigned cover_search_marked;  // search from a DIRTY marked RRIP victim moved the victim
  int unsigned cover_search_none;  // search found no candidate
  int unsigned cover_search_unmarked;  // DIRTY unmarked RRIP victim stood without a search
  int unsigned cover_search_disabled;  // the disable bit kept a victim the search would move
  int unsigned cover_search_key_bypass;  // a T1 pass saw the key of the W pass in that cycle
  int unsigned cover_rule[RULES];  // passes where leaving out a rule changes the choice

  // RANDOM NUMBERS
  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return (next_random() % 100) < percent;
  endfunction

  function automatic int unsigned pick(input int unsigned count);
    return next_random() % count;
  endfunction

  // SECDED CODE
  // Written from the code definition: data bit i sits at the i-th codeword
  // position that is not a power of two, Hamming bit j covers the positions
  // with bit j set, and the top check bit makes the whole word even.
  function automatic logic [TAG_CHECK_W-1:0] code_check(input logic [TAG_DATA_W-1:0] data);
    logic        [HAMMING_W-1:0] hamming;
    int unsigned                 position;
    hamming  = '0;
    position = 2;
    for (int unsigned i = 0; i < TAG_DATA_W; i++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      if (data[i]) hamming ^= HAMMING_W'(position);
    end
    return {(^data) ^ (^hamming), hamming};
  endfunction

  function automatic logic [TAG_ENTRY_W-1:0] code_entry(input logic [STATE_W-1:0] state,
                                                        input tag_t tag);
    logic [TAG_DATA_W-1:0] data;
    data = {state, tag};
    return {code_check(data), data};
  endfunction

  function automatic bit code_clean(input logic [TAG_ENTRY_W-1:0] entry);
    return entry[TAG_ENTRY_W-1:TAG_DATA_W] == code_check(entry[TAG_DATA_W-1:0]);
  endfunction

  // BANK HASH
  function automatic bank_t bank_of(input line_addr_t line);
    bank_t bank;
    for (int unsigned k = 0; k < BANK_W; k++) bank[k] = ^(line[MASK_W-1:0] & hash_mask[k]);
    return bank;
  endfunction

  // Bank of a way as the lanes hash it. Ways of the T1 lanes are hashed from
  // the stored bits, so a corrected tag bit there reaches the bank uncorrected.
  function automatic bank_t lane_bank(input set_t set, input int unsigned way);
    tag_t tag;
    tag = model_tag[set][way];
    if (way < RAW_LANE_WAYS && inject_kind[set][way] == INJECT_CE) tag = inject_raw[set][way];
    return bank_of(make_line(tag, set));
  endfunction

  // BANK-AWARE SEARCH MODEL
  // Candidates are valid, DIRTY, error-free, unreserved, not MRU and unmarked.
  // The highest RRPV wins, then a bank group other than the last key, then the
  // lowest way. One rule can be left out to measure whether it mattered.
  function automatic int search_choice(input set_t set, input logic [WAYS-1:0] resv,
                                       input logic [WAYS-1:0][STATE_W-1:0] state,
                                       input logic [WAYS-1:0][RRPV_W-1:0] rrpv,
                                       input logic [WAYS-1:0] marked, input int unsigned skip);
    int    best;
    bit    best_other;
    bit    other;
    bank_t bank;
    best       = -1;
    best_other = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      if (state[w] != LINE_DIRTY) continue;
      if (skip != RULE_SYNDROME && inject_kind[set][w] != INJECT_NONE) continue;
      if (skip != RULE_MRU && way_t'(w) == model_mru[set]) continue;
      if (skip != RULE_RESERVED && resv[w]) continue;
      bank = lane_bank(set, w);
      if (skip != RULE_MARKED && marked[w]) continue;
      other = (skip == RULE_KEY) || bank[BANK_W-1:BANK_GROUP_LSB] != model_key;
      if (best < 0 || rrpv[w] > rrpv[best] || (rrpv[w] == rrpv[best] && other && !best_other)) begin
        best       = w;
        best_other = other;
      end
    end
    return best;
  endfunction

  // BACKDOOR ACCESS TO THE ROW MACROS
  function automatic logic [TAG_ROW_W-1:0] tag_row(input set_t set);
    return u_dut.u_tag_ram.g_flops.memory[set];
  endfunction

  function automatic logic [REPL_ROW_W-1:0] repl_row(input set_t set);
    return u_dut.u_repl_ram.g_flops.memory[set];
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("cycle %0d: %s", cycle, message);
  endtask

  // MODEL RESET
  task automatic model_reset();
    for (int unsigned s = 0; s < SETS; s++) begin
      model_mru[s] = '0;
      for (int unsigned w = 0; w < WAYS; w++) begin
        model_state[s][w] = LINE_INVALID;
        model_tag[s][w]   = '0;
        model_rrpv[s][w]  = '1;
        inject_kind[s][w] = INJECT_NONE;
        inject_raw[s][w]  = '0;
      end
    end
    for (int unsigned m = 0; m < MSHRS; m++) begin
      mshr_valid[m] = 1'b0;
      mshr_pin[m]   = -1;
    end
    for (int unsigned e = 0; e < WBQ_ENTRIES; e++) begin
      wbq_valid[e] = 1'b0;
      wbq_pins[e]  = 0;
    end
    model_key = '0;
    flights.delete();
    row_checks.delete();
  endtask

  // LOOKUP ANSWERS
  function automatic int unsigned mshr_free_count();
    int unsigned count;
    count = 0;
    for (int unsigned m = 0; m < MSHRS; m++) if (!mshr_valid[m]) count++;
    return count;
  endfunction

  function automatic int unsigned wbq_free_count();
    int unsigned count;
    count = 0;
    for (int unsigned e = 0; e < WBQ_ENTRIES; e++) if (!wbq_valid[e]) count++;
    return count;
  endfunction

  function automatic logic [WAYS-1:0] reserved_ways(input set_t set);
    logic [WAYS-1:0] mask;
    mask = '0;
    for (int unsigned m = 0; m < MSHRS; m++) begin
      if (mshr_valid[m] && line_set(mshr_line[m]) == set) mask[mshr_way[m]] = 1'b1;
    end
    return mask;
  endfunction

  task automatic drive_lookups();
    int newest;
    mshr_cam_hit   = 1'b0;
    mshr_cam_idx   = '0;
    mshr_cam_way   = '0;
    mshr_alloc_idx = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (mshr_valid[m] && mshr_line[m] == mshr_cam_line) begin
        mshr_cam_hit = 1'b1;
        mshr_cam_idx = mshr_idx_t'(m);
        mshr_cam_way = mshr_way[m];
      end
      if (!mshr_valid[m]) mshr_alloc_idx = mshr_idx_t'(m);
    end
    mshr_resv_mask = reserved_ways(line_set(mshr_cam_line));

    newest = -1;
    wbq_alloc_idx = '0;
    for (int e = WBQ_ENTRIES - 1; e >= 0; e--) begin
      if (wbq_valid[e] && wbq_line[e] == wbq_cam_line &&
          (newest < 0 || wbq_age[e] > wbq_age[newest])) begin
        newest = e;
      end
      if (!wbq_valid[e]) wbq_alloc_idx = wbq_idx_t'(e);
    end
    wbq_cam_hit = newest >= 0;
    wbq_cam_idx = wbq_idx_t'(newest < 0 ? 0 : newest);
  endtask

  // TRACKER AND DISABLE BIT
  // i_tracker stands for the register in cml_blp, and every lane reads it in
  // its own cycle (T1 to S4). Values are made three cycles ahead, so the model
  // knows at T1 what the later lanes of the pass will see.
  task automatic fill_tracker(input int unsigned percent);
    for (int unsigned b = 0; b < BANKS; b++) tracker_newest[b] = chance(percent);
  endtask

  task automatic drive_tracker();
    case (tracker_mode)
      TRACK_CHURN: begin
        for (int unsigned b = 0; b < BANKS; b += 32) tracker_newest[b+:32] = next_random();
      end
      TRACK_SPARSE: repeat (4) tracker_newest[pick(BANKS)] = chance(8);
      default: repeat (4) tracker_newest[pick(BANKS)] = chance(85);
    endcase
    for (int unsigned k = 0; k + 1 < LANE_CYCLES; k++) tracker_ahead[k] = tracker_ahead[k+1];
    tracker_ahead[LANE_CYCLES-1] = tracker_newest;
    tracker = tracker_ahead[0];
    if (chance(disable_flip_percent)) search_disable = !search_disable;
  endtask

  // ISSUE
  function automatic bit set_in_flight(input set_t set);
    foreach (flights[f]) if (line_set(flights[f].pass.line) == set) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit slot_expected();
    if (cycle < SETS || cycle % 2 != 0) return 1'b0;
    foreach (flights[f]) begin
      if (flights[f].decided && flights[f].long_pass && flights[f].issue_cycle + 2 == cycle) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic pass_t random_pass();
    pass_t       candidate;
    int unsigned roll;
    set_t        set;
    roll = pick(100);
    if (roll < 38) candidate.kind = PASS_READ;
    else if (roll < 74) candidate.kind = PASS_WRITE;
    else if (roll < 78) candidate.kind = PASS_READ_ERR;
    else if (roll < 82) candidate.kind = PASS_WRITE_ERR;
    else if (roll < 91) candidate.kind = PASS_CLEAN;
    else candidate.kind = PASS_CLEAN_INV;
    set                 = chance(5) ? set_t'(next_random()) : set_pool[pick(SET_POOL)];
    candidate.line      = make_line(tag_pool[pick(TAG_POOL)], set);
    candidate.way       = way_t'(next_random());
    candidate.id        = axi_id_t'(next_random());
    candidate.burst     = burst_t'(next_random());
    candidate.wdb       = wdb_idx_t'(next_random());
    candidate.full_line = chance(50);
    return candidate;
  endfunction

  // The holds of the issue stage that the tag pipeline relies on.
  function automatic bit may_issue(input pass_t candidate);
    set_t set;
    set = line_set(candidate.line);
    if (set_in_flight(set)) return 1'b0;
    if (candidate.kind == PASS_READ || candidate.kind == PASS_WRITE) begin
      if (&reserved_ways(set)) return 1'b0;
      if (mshr_free_count() < BUSY_SLOTS + 1) return 1'b0;
    end
    if (candidate.kind != PASS_READ_ERR && candidate.kind != PASS_WRITE_ERR &&
        wbq_free_count() < BUSY_SLOTS + 1) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // T1: PREDICTION FROM THE MODEL
  task automatic predict(inout flight_t flight);
    set_t                           set;
    tag_t                           tag;
    logic [  WAYS-1:0]              resv;
    logic [  WAYS-1:0][STATE_W-1:0] state;
    logic [  WAYS-1:0]              valid;
    logic [  WAYS-1:0]              dirty_free;
    logic [RRPV_W-1:0]              top;
    bit                             found;
    bit                             is_read;
    bit                             is_write;
    bit                             invalid_victim;
    int                             choice;
    logic [  WAYS-1:0]              marked;

    set                 = line_set(flight.pass.line);
    tag                 = line_tag(flight.pass.line);
    resv                = mshr_resv_mask;
    is_read             = flight.pass.kind == PASS_READ;
    is_write            = flight.pass.kind == PASS_WRITE;
    flight.reads_rows   = !(flight.pass.kind inside {PASS_READ_ERR, PASS_WRITE_ERR});
    flight.decided      = 1'b1;
    flight.long_pass    = 1'b0;
    flight.evict        = 1'b0;
    flight.fill         = 1'b0;
    flight.retry        = 1'b0;
    flight.err_valid    = 1'b0;
    flight.err_ue       = 1'b0;
    flight.err_way      = '0;
    flight.way          = '0;
    flight.searched     = 1'b0;
    flight.moved        = 1'b0;
    flight.victim_dirty = 1'b0;
    flight.wbq_hit      = wbq_cam_hit;
    flight.wbq_idx      = wbq_cam_idx;
    flight.mshr_idx     = mshr_cam_idx;

    // Rows as the pass sees them: a UE entry reads as INVALID
    for (int unsigned w = 0; w < WAYS; w++) begin
      state[w] = inject_kind[set][w] == INJECT_UE ? LINE_INVALID : model_state[set][w];
      valid[w] = state[w] == LINE_CLEAN || state[w] == LINE_DIRTY;
      dirty_free[w] = state[w] == LINE_DIRTY && !resv[w];
      flight.new_state[w] = state[w];
      flight.new_tag[w] = inject_kind[set][w] == INJECT_UE ? '0 : model_tag[set][w];
      flight.new_rrpv[w] = model_rrpv[set][w];
    end
    flight.new_mru = model_mru[set];

    if (!flight.reads_rows) begin
      flight.kind = flight.pass.kind == PASS_READ_ERR ? KIND_READ_ERR : KIND_WRITE_ERR;
      flight.w_cycle = flight.issue_cycle + NORMAL_BEAT;
      return;
    end

    // Tag error event: the lowest UE way, else the lowest CE way
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (inject_kind[set][w] == INJECT_CE && !flight.err_ue) begin
        flight.err_valid = 1'b1;
        flight.err_way   = way_t'(w);
      end
    end
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (inject_kind[set][w] == INJECT_UE) begin
        flight.err_valid = 1'b1;
        flight.err_ue = 1'b1;
        flight.err_way = way_t'(w);
      end
    end

    if (flight.pass.kind == PASS_CLEAN || flight.pass.kind == PASS_CLEAN_INV) begin
      flight.kind = KIND_MAINT;
      flight.long_pass = 1'b1;
      flight.way = flight.pass.way;
      flight.retry = resv[flight.pass.way];
      flight.victim_dirty = state[flight.way] == LINE_DIRTY;
      flight.evict = flight.victim_dirty && !flight.retry;
      if (!flight.retry && valid[flight.way]) begin
        if (flight.pass.kind == PASS_CLEAN_INV) flight.new_state[flight.way] = LINE_INVALID;
        else if (flight.victim_dirty) flight.new_state[flight.way] = LINE_CLEAN;
      end
    end else if (mshr_cam_hit) begin
      flight.kind = KIND_ATTACH;
      flight.way  = mshr_cam_way;
      if (is_write) begin
        flight.new_state[flight.way] = LINE_DIRTY;
        flight.new_tag[flight.way]   = tag;
      end
    end else begin
      found = 1'b0;
      for (int w = WAYS - 1; w >= 0; w--) begin
        if (valid[w] && !resv[w] && model_tag[set][w] == tag) begin
          found = 1'b1;
          flight.way = way_t'(w);
        end
      end
      if (found) begin
        flight.kind = KIND_HIT;
        if (is_write) flight.new_state[flight.way] = LINE_DIRTY;
        if (inject_kind[set][flight.way] == INJECT_CE) cover_ce_hit++;
      end else begin
        // SRRIP victim: lowest INVALID unreserved way, else age and take
        // the lowest unreserved way at RRPV 3
        flight.kind = KIND_ALLOC;
        found = 1'b0;
        for (int w = WAYS - 1; w >= 0; w--) begin
          if (!valid[w] && !resv[w]) begin
            found = 1'b1;
            flight.way = way_t'(w);
          end
        end
        invalid_victim = found;
        if (!found) begin
          top = 0;
          for (int unsigned w = 0; w < WAYS; w++) begin
            if (!resv[w] && flight.new_rrpv[w] > top) top = flight.new_rrpv[w];
          end
          if (top != 3) cover_aging++;
          for (int unsigned w = 0; w < WAYS; w++) begin
            flight.new_rrpv[w] = (int'(flight.new_rrpv[w]) + 3 - int'(top) > 3) ? 2'd3 :
                flight.new_rrpv[w] + 2'(3 - top);
          end
          for (int w = WAYS - 1; w >= 0; w--) begin
            if (!resv[w] && flight.new_rrpv[w] == 3) begin
              found = 1'b1;
              flight.way = way_t'(w);
            end
          end
          if (!found) fail("model found no victim");
        end

        // Bank-aware search, with the disable bit of this T1 cycle and the
        // tracker of the cycle of each way's lane
        flight.rrip_way = flight.way;
        for (int unsigned w = 0; w < WAYS; w++) begin
          marked[w] = tracker_ahead[w/RAW_LANE_WAYS][lane_bank(set, w)];
        end
        if (!invalid_victim) begin
          choice = search_choice(set, resv, state, flight.new_rrpv, marked, RULE_NONE);
          if (state[flight.way] == LINE_DIRTY && !marked[flight.way]) begin
            cover_search_unmarked++;
          end else if (search_disable) begin
            if (choice >= 0) cover_search_disabled++;
          end else begin
            flight.searched = 1'b1;
            if (choice >= 0) begin
              flight.moved = 1'b1;
              if (state[flight.way] == LINE_CLEAN) cover_search_clean++;
              else cover_search_marked++;
              flight.way = way_t'(choice);
            end else begin
              cover_search_none++;
            end
            for (int unsigned rule = RULE_SYNDROME; rule < RULES; rule++) begin
              if (search_choice(set, resv, state, flight.new_rrpv, marked, rule) != choice) begin
                cover_rule[rule]++;
              end
            end
          end
        end
        flight.victim_dirty = state[flight.way] == LINE_DIRTY;
        flight.evict = flight.victim_dirty;
        flight.fill = is_read || !flight.pass.full_line;
        flight.long_pass = |dirty_free;
        flight.new_state[flight.way] = is_read ? LINE_CLEAN : LINE_DIRTY;
        flight.new_tag[flight.way] = tag;
      end

      // Near tags: a stored tag one bit away must never hit
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (valid[w] && $countones(model_tag[set][w] ^ tag) == 1) cover_near_miss++;
      end
    end

    if (flight.kind == KIND_HIT || flight.kind == KIND_ATTACH) begin
      flight.new_rrpv[flight.way] = 2'd0;
      flight.new_mru = flight.way;
    end else if (flight.kind == KIND_ALLOC) begin
      flight.new_rrpv[flight.way] = 2'd2;
      flight.new_mru = flight.way;
    end

    flight.victim_line = make_line(model_tag[set][flight.way], set);
    flight.victim_bank = lane_bank(set, flight.way);
    flight.w_cycle = flight.issue_cycle + (flight.long_pass ? LONG_BEAT : NORMAL_BEAT);
  endtask

  task automatic check_t1(input flight_t flight);
    bit expect_miss;
    bit expect_pin;
    expect_miss = flight.pass.kind == PASS_READ && flight.kind != KIND_HIT;
    expect_pin  = flight.kind == KIND_ALLOC && flight.fill && flight.wbq_hit;
    if (rd_miss_valid !== expect_miss || (expect_miss && rd_miss_id !== flight.pass.id)) begin
      fail($sformatf(
           "read miss notice %b id %0d, expected %b id %0d",
           rd_miss_valid,
           rd_miss_id,
           expect_miss,
           flight.pass.id
           ));
    end
    if (wbq_pin_valid !== expect_pin || (expect_pin && wbq_pin_idx !== flight.wbq_idx)) begin
      fail($sformatf(
           "WBQ pin %b idx %0d, expected %b idx %0d",
           wbq_pin_valid,
           wbq_pin_idx,
           expect_pin,
           flight.wbq_idx
           ));
    end
    if (expect_pin) wbq_pins[flight.wbq_idx]++;
  endtask

  // W: OUTPUT CHECKS
  task automatic check_op(input int unsigned slot, input flight_t flight, input op_kind_e kind,
                          input way_t way, input bit has_mshr);
    data_op_t got;
    got = op[slot];
    if (got.kind !== kind) begin
      fail($sformatf("op %0d kind %s, expected %s", slot, got.kind.name(), kind.name()));
      return;
    end
    if (kind != OP_READ_ERR && kind != OP_FENCE && (got.set !== line_set(
            flight.pass.line
        ) || got.way !== way)) begin
      fail($sformatf(
           "op %0d %s at set %0d way %0d, expected set %0d way %0d",
           slot,
           kind.name(),
           got.set,
           got.way,
           line_set(
               flight.pass.line
           ),
           way
           ));
    end
    if ((kind == OP_READ || kind == OP_READ_ERR) &&
        (got.id !== flight.pass.id || got.burst !== flight.pass.burst)) begin
      fail($sformatf("op %0d %s carries a wrong id or burst", slot, kind.name()));
    end
    if ((kind == OP_WRITE || kind == OP_RMW) && got.wdb !== flight.pass.wdb) begin
      fail($sformatf(
           "op %0d %s carries WDB %0d, expected %0d", slot, kind.name(), got.wdb, flight.pass.wdb));
    end
    if (kind == OP_VICTIM && got.wbq !== wbq_alloc_idx) begin
      fail($sformatf("victim op to WBQ %0d, expected %0d", got.wbq, wbq_alloc_idx));
    end
    if ((kind == OP_VICTIM || kind == OP_FENCE) &&
        (got.has_mshr !== has_mshr || (has_mshr && got.mshr !== mshr_alloc_idx))) begin
      fail($sformatf(
           "op %0d %s has_mshr %b mshr %0d, expected %b mshr %0d",
           slot,
           kind.name(),
           got.has_mshr,
           got.mshr,
           has_mshr,
           mshr_alloc_idx
           ));
    end
  endtask

  function automatic bit request_matches(input mshr_req_t req, input flight_t flight);
    bit is_write;
    is_write = flight.pass.kind == PASS_WRITE;
    if (req.is_write !== is_write || req.id !== flight.pass.id) return 1'b0;
    if (!is_write && req.burst !== flight.pass.burst) return 1'b0;
    if (is_write && (req.wdb !== flight.pass.wdb || req.full_line !== flight.pass.full_line)) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic check_w(input flight_t flight);
    bit is_write;
    bit expect_b;
    bit expect_alloc;
    bit expect_attach;
    bit expect_maint;
    int unsigned ops;
    int unsigned earlier_errors;
    set_t set;

    earlier_errors = errors;
    set            = line_set(flight.pass.line);
    is_write       = flight.pass.kind == PASS_WRITE;
    expect_b       = is_write || flight.pass.kind == PASS_WRITE_ERR;
    expect_alloc   = flight.kind == KIND_ALLOC && flight.fill;
    expect_attach  = flight.kind == KIND_ATTACH;
    expect_maint   = flight.kind == KIND_MAINT;

    // B in pass order
    if (b_valid !== expect_b) fail($sformatf("B valid %b, expected %b", b_valid, expect_b));
    else if (expect_b && (b_id !== flight.pass.id ||
                          b_resp !== (is_write ? RESP_OKAY : RESP_SLVERR))) begin
      fail($sformatf("B id %0d resp %0d, expected id %0d", b_id, b_resp, flight.pass.id));
    end

    // Data ops
    ops = 0;
    case (flight.kind)
      KIND_READ_ERR: ops = 1;
      KIND_HIT: ops = 1;
      KIND_ALLOC: ops = (!flight.fill && flight.evict) ? 2 : 1;
      KIND_MAINT: ops = flight.evict ? 1 : 0;
      default: ops = 0;
    endcase
    if (op_valid !== 2'((1 << ops) - 1)) begin
      fail($sformatf("op valid %b, expected %0d ops", op_valid, ops));
    end else begin
      case (flight.kind)
        KIND_READ_ERR: check_op(0, flight, OP_READ_ERR, '0, 1'b0);
        KIND_HIT: begin
          if (!is_write) check_op(0, flight, OP_READ, flight.way, 1'b0);
          else if (flight.pass.full_line) check_op(0, flight, OP_WRITE, flight.way, 1'b0);
          else check_op(0, flight, OP_RMW, flight.way, 1'b0);
        end
        KIND_ALLOC: begin
          if (flight.fill) begin
            check_op(0, flight, flight.evict ? OP_VICTIM : OP_FENCE, flight.way, 1'b1);
          end else if (flight.evict) begin
            check_op(0, flight, OP_VICTIM, flight.way, 1'b0);
            check_op(1, flight, OP_WRITE, flight.way, 1'b0);
          end else begin
            check_op(0, flight, OP_WRITE, flight.way, 1'b0);
          end
        end
        KIND_MAINT: if (flight.evict) check_op(0, flight, OP_VICTIM, flight.way, 1'b0);
        default: ;
      endcase
    end

    // MSHR allocate and attach
    if (mshr_alloc_valid !== expect_alloc) begin
      fail($sformatf("MSHR alloc %b, expected %b", mshr_alloc_valid, expect_alloc));
    end else if (expect_alloc) begin
      if (mshr_alloc.line !== flight.pass.line || mshr_alloc.way !== flight.way ||
          mshr_alloc.from_wbq !== flight.wbq_hit ||
          (flight.wbq_hit && mshr_alloc.wbq !== flight.wbq_idx) ||
          !request_matches(
              mshr_alloc.req, flight
          )) begin
        fail($sformatf(
             "MSHR alloc line %h way %0d from_wbq %b, expected line %h way %0d %b",
             mshr_alloc.line,
             mshr_alloc.way,
             mshr_alloc.from_wbq,
             flight.pass.line,
             flight.way,
             flight.wbq_hit
             ));
      end
    end
    if (mshr_attach_valid !== expect_attach) begin
      fail($sformatf("MSHR attach %b, expected %b", mshr_attach_valid, expect_attach));
    end else if (expect_attach && (mshr_attach_idx !== flight.mshr_idx || !request_matches(
            mshr_attach_req, flight
        ))) begin
      fail($sformatf("MSHR attach to %0d, expected %0d", mshr_attach_idx, flight.mshr_idx));
    end

    // Write-back and tracker
    if (wbq_alloc_valid !== flight.evict || track_set_valid !== flight.evict) begin
      fail(
          $sformatf(
          "WBQ alloc %b tracker set %b, expected %b", wbq_alloc_valid, track_set_valid, flight.evict
          ));
    end else if (flight.evict) begin
      if (wbq_alloc_line !== flight.victim_line) begin
        fail($sformatf("WBQ alloc line %h, expected %h", wbq_alloc_line, flight.victim_line));
      end
      if (track_set_bank !== flight.victim_bank) begin
        fail(
            $sformatf(
            "tracker bank %h, expected %h (way %0d)", track_set_bank, flight.victim_bank, flight.way
            ));
      end
    end

    // Maintenance result
    if (maint_done_valid !== expect_maint) begin
      fail($sformatf("maintenance done %b, expected %b", maint_done_valid, expect_maint));
    end else if (expect_maint && (maint_result.retry !== flight.retry ||
                                  maint_result.wrote_back !== flight.evict)) begin
      fail($sformatf(
           "maintenance result retry %b wrote_back %b, expected %b %b",
           maint_result.retry,
           maint_result.wrote_back,
           flight.retry,
           flight.evict
           ));
    end

    // Tag error event
    if (err.valid !== flight.err_valid) begin
      fail($sformatf("tag error event %b, expected %b", err.valid, flight.err_valid));
    end else if (flight.err_valid &&
                 (err.kind !== (flight.err_ue ? ERR_TAG_UE : ERR_TAG_CE) ||
                  err.way !== flight.err_way || err.line !== make_line(
            '0, set
        ))) begin
      fail($sformatf(
           "tag error %s way %0d, expected UE=%b way %0d",
           err.kind.name(),
           err.way,
           flight.err_ue,
           flight.err_way
           ));
    end

    if (errors > earlier_errors && flight.kind == KIND_ALLOC) begin
      $display("  allocation in set %0d: RRIP way %0d, search ran %b, moved to way %0d %b", set,
               flight.rrip_way, flight.searched, flight.way, flight.moved);
    end
  endtask

  task automatic check_quiet_w();
    if (b_valid !== 1'b0 || op_valid !== 2'b00 || mshr_alloc_valid !== 1'b0 ||
        mshr_attach_valid !== 1'b0 || wbq_alloc_valid !== 1'b0 || track_set_valid !== 1'b0 ||
        maint_done_valid !== 1'b0 || err.valid !== 1'b0) begin
      fail("W output without a pass at W");
    end
  endtask

  task automatic check_quiet_t1();
    if (rd_miss_valid !== 1'b0 || wbq_pin_valid !== 1'b0) fail("T1 output without a pass at T1");
  endtask

  // MODEL UPDATE AT W
  task automatic apply_w(input flight_t flight);
    set_t set;
    set = line_set(flight.pass.line);
    if (flight.reads_rows) begin
      for (int unsigned w = 0; w < WAYS; w++) begin
        model_state[set][w] = flight.new_state[w];
        model_tag[set][w]   = flight.new_tag[w];
        model_rrpv[set][w]  = flight.new_rrpv[w];
        inject_kind[set][w] = INJECT_NONE;
      end
      model_mru[set] = flight.new_mru;
      row_checks.push_back(set);
    end
    if (flight.kind == KIND_ALLOC && flight.fill) begin
      mshr_valid[mshr_alloc_idx] = 1'b1;
      mshr_line[mshr_alloc_idx]  = flight.pass.line;
      mshr_way[mshr_alloc_idx]   = flight.way;
      mshr_pin[mshr_alloc_idx]   = flight.wbq_hit ? int'(flight.wbq_idx) : -1;
    end
    if (flight.evict) begin
      wbq_clock++;
      wbq_valid[wbq_alloc_idx] = 1'b1;
      wbq_line[wbq_alloc_idx]  = flight.victim_line;
      wbq_age[wbq_alloc_idx]   = wbq_clock;
    end

    // Coverage of the outcomes
    case (flight.kind)
      KIND_HIT: begin
        if (flight.pass.kind == PASS_READ) cover_read_hit++;
        else if (flight.pass.full_line) cover_write_hit_full++;
        else cover_write_hit_partial++;
      end
      KIND_ATTACH: begin
        if (flight.pass.kind == PASS_READ) cover_attach_read++;
        else cover_attach_write++;
      end
      KIND_ALLOC: begin
        if (flight.pass.kind == PASS_READ && flight.evict) cover_read_miss_dirty++;
        else if (flight.pass.kind == PASS_READ) cover_read_miss_clean++;
        else if (!flight.pass.full_line) cover_write_miss_partial++;
        else if (flight.evict) cover_write_miss_full_dirty++;
        else cover_write_miss_full_clean++;
        if (flight.fill && flight.wbq_hit) cover_from_wbq++;
      end
      KIND_MAINT: begin
        if (flight.retry) cover_maint_retry++;
        else if (flight.evict) cover_maint_write_back++;
        else if (flight.pass.kind == PASS_CLEAN_INV) cover_maint_invalidate++;
      end
      KIND_READ_ERR: cover_read_err++;
      default: cover_write_err++;
    endcase
    if (flight.err_valid && flight.err_ue) cover_ue++;
    else if (flight.err_valid) cover_ce++;
    if (flight.long_pass) cover_long++;
  endtask

  // Rows after W, read through the backdoor and decoded here
  task automatic check_rows(input set_t set);
    logic [  TAG_ROW_W-1:0] tags;
    logic [ REPL_ROW_W-1:0] repl;
    logic [TAG_ENTRY_W-1:0] entry;
    tags = tag_row(set);
    repl = repl_row(set);
    for (int unsigned w = 0; w < WAYS; w++) begin
      entry = tags[w*TAG_ENTRY_W+:TAG_ENTRY_W];
      if (!code_clean(entry)) begin
        fail($sformatf("set %0d way %0d stored with bad check bits", set, w));
      end else if (entry[STATE_LSB+:STATE_W] !== model_state[set][w] ||
                   (model_state[set][w] != LINE_INVALID &&
                    entry[TAG_W-1:0] !== model_tag[set][w])) begin
        fail($sformatf(
             "set %0d way %0d holds state %0d tag %h, model %0d %h",
             set,
             w,
             entry[STATE_LSB+:STATE_W],
             entry[TAG_W-1:0],
             model_state[set][w],
             model_tag[set][w]
             ));
      end
      if (repl[w*RRPV_W+:RRPV_W] !== model_rrpv[set][w]) begin
        fail($sformatf(
             "set %0d way %0d RRPV %0d, model %0d",
             set,
             w,
             repl[w*RRPV_W+:RRPV_W],
             model_rrpv[set][w]
             ));
      end
    end
    if (repl[MRU_LSB+:WAY_W] !== model_mru[set]) begin
      fail($sformatf("set %0d MRU %0d, model %0d", set, repl[MRU_LSB+:WAY_W], model_mru[set]));
    end
  endtask

  // Every row after initialization
  task automatic check_all_rows();
    int unsigned earlier_errors;
    earlier_errors = errors;
    for (int unsigned s = 0; s < SETS; s++) begin
      check_rows(set_t'(s));
      if (errors > earlier_errors) return;
    end
  endtask

  // RANDOM EVENTS BETWEEN PASSES
  task automatic random_events(input bit issued, input set_t issued_set);
    int unsigned                  m;
    int unsigned                  e;
    int unsigned                  w;
    int unsigned                  flip;
    set_t                         set;
    logic        [ TAG_ROW_W-1:0] row;
    logic        [REPL_ROW_W-1:0] repl;

    // An MSHR finishes. Its set must be idle, as the completion holds the set.
    if (chance(free_percent)) begin
      m   = pick(MSHRS);
      set = line_set(mshr_line[m]);
      if (mshr_valid[m] && !set_in_flight(set) && !(issued && set == issued_set)) begin
        mshr_valid[m] = 1'b0;
        if (mshr_pin[m] >= 0) wbq_pins[mshr_pin[m]]--;
        mshr_pin[m] = -1;
      end
    end

    // A write-back completes
    if (chance(free_percent)) begin
      e = pick(WBQ_ENTRIES);
      if (wbq_valid[e] && wbq_pins[e] == 0) wbq_valid[e] = 1'b0;
    end

    // An idle set gets random RRPVs, a random MRU way, or a way that turns
    // DIRTY or CLEAN, written through the backdoor with good check bits
    if (chance(scramble_percent)) begin
      set = set_pool[pick(SET_POOL)];
      if (!set_in_flight(set) && !(issued && set == issued_set) && !(set inside {row_checks})) begin
        if (chance(50)) begin
          model_mru[set] = way_t'(next_random());
          repl = '0;
          repl[MRU_LSB+:WAY_W] = model_mru[set];
          for (int unsigned way = 0; way < WAYS; way++) begin
            model_rrpv[set][way] = RRPV_W'(next_random());
            repl[way*RRPV_W+:RRPV_W] = model_rrpv[set][way];
          end
          u_dut.u_repl_ram.g_flops.memory[set] = repl;
        end else begin
          w = pick(WAYS);
          if (inject_kind[set][w] == INJECT_NONE && model_state[set][w] != LINE_INVALID) begin
            model_state[set][w] = model_state[set][w] == LINE_DIRTY ? LINE_CLEAN : LINE_DIRTY;
            row = tag_row(set);
            row[w*TAG_ENTRY_W+:TAG_ENTRY_W] = code_entry(model_state[set][w], model_tag[set][w]);
            u_dut.u_tag_ram.g_flops.memory[set] = row;
          end
        end
      end
    end

    // A tag entry is corrupted in an idle set
    if (chance(inject_percent)) begin
      set = chance(80) ? set_pool[pick(SET_POOL)] : set_t'(next_random());
      w   = pick(WAYS);
      // Mostly a DIRTY way, the kind the search has to skip
      for (int unsigned tries = 0; tries < 8 && model_state[set][w] != LINE_DIRTY; tries++) begin
        if (chance(70)) w = pick(WAYS);
      end
      if (!set_in_flight(
              set
          ) && !(issued && set == issued_set) && !(set inside {row_checks}) &&
              inject_kind[set][w] == INJECT_NONE) begin
        row = tag_row(set);
        // Low tag bits are where the pool's near tags differ
        flip = chance(40) ? pick(4) : pick(TAG_ENTRY_W);
        row[w*TAG_ENTRY_W+flip] = !row[w*TAG_ENTRY_W+flip];
        inject_raw[set][w] = model_tag[set][w];
        if (flip < TAG_W) inject_raw[set][w][flip] = !inject_raw[set][w][flip];
        inject_kind[set][w] = INJECT_CE;
        if (chance(30)) begin
          flip = (flip + 1 + pick(TAG_ENTRY_W - 1)) % TAG_ENTRY_W;
          row[w*TAG_ENTRY_W+flip] = !row[w*TAG_ENTRY_W+flip];
          inject_kind[set][w] = INJECT_UE;
        end
        u_dut.u_tag_ram.g_flops.memory[set] = row;
      end
    end
  endtask

  // ONE CYCLE
  // Inputs are driven after the falling edge and outputs checked once they
  // settle. Model changes made after the checks show on the next cycle, as
  // the registered state of the MSHR and WBQ would.
  task automatic step();
    flight_t flight;
    bit      issue;
    bit      expect_slot;
    pass_t   candidate = '0;
    int      at_t1;
    int      at_w;
    set_t    expect_busy    [$];
    set_t    got_busy       [$];

    drive_lookups();
    drive_tracker();
    expect_slot = slot_expected();
    issue = 1'b0;
    pass_valid = 1'b0;
    if (issue_enable && expect_slot && slot_free === 1'b1 && chance(85)) begin
      candidate = random_pass();
      if (may_issue(candidate)) begin
        issue      = 1'b1;
        pass_valid = 1'b1;
        pass       = candidate;
      end
    end
    #1;

    // Issue slot, init and busy slots
    if (slot_free !== expect_slot)
      fail($sformatf("slot free %b, expected %b", slot_free, expect_slot));
    if (init_done !== (cycle >= SETS)) fail($sformatf("init done %b", init_done));
    foreach (flights[f]) expect_busy.push_back(line_set(flights[f].pass.line));
    for (int unsigned b = 0; b < BUSY_SLOTS; b++)
      if (busy_valid[b]) got_busy.push_back(busy_set[b]);
    expect_busy.sort();
    got_busy.sort();
    if (expect_busy.size() != got_busy.size()) begin
      fail("busy slot count differs from the passes in flight");
    end else begin
      foreach (got_busy[b]) begin
        if (got_busy[b] !== expect_busy[b]) fail("busy set differs from the passes in flight");
      end
    end

    // Rows written at the last W, and the last key
    while (row_checks.size() != 0) check_rows(row_checks.pop_front());
    if (u_dut.u_repl.u_search.key_r !== model_key) begin
      fail($sformatf("last key %h, model %h", u_dut.u_repl.u_search.key_r, model_key));
    end

    // T1 and W. A selection at W sets the key that a T1 search in the same
    // cycle compares against, so the model takes it first.
    at_t1 = -1;
    at_w  = -1;
    foreach (flights[f]) begin
      if (flights[f].issue_cycle + 1 == cycle) at_t1 = f;
      if (flights[f].decided && flights[f].w_cycle == cycle) at_w = f;
    end
    if (at_w >= 0 && flights[at_w].evict) begin
      if (at_t1 >= 0) cover_search_key_bypass++;
      model_key = flights[at_w].victim_bank[BANK_W-1:BANK_GROUP_LSB];
    end
    if (at_t1 >= 0) begin
      flight = flights[at_t1];
      predict(flight);
      check_t1(flight);
      flights[at_t1] = flight;
      if (at_w >= 0) cover_back_to_back++;
    end else begin
      check_quiet_t1();
    end
    if (at_w >= 0) begin
      flight = flights[at_w];
      check_w(flight);
      apply_w(flight);
      flights.delete(at_w);
    end else begin
      check_quiet_w();
    end

    if (issue) begin
      flight.pass = candidate;
      flight.issue_cycle = cycle;
      flight.decided = 1'b0;
      flight.w_cycle = 0;
      flights.push_back(flight);
      passes++;
    end

    if (cycle >= SETS) random_events(issue, line_set(candidate.line));

    // Stop at the end of the first cycle with a mismatch, before the model
    // and the DUT drift apart and trip assertions.
    if (errors != 0) begin
      $display("FAIL cml_tag_pipe_tb: %0d mismatches in cycle %0d after %0d passes", errors, cycle,
               passes);
      $fatal(1);
    end

    @(negedge clk);
    pass_valid = 1'b0;
    cycle++;
  endtask

  // Dense masks spread the banks. Sparse bank-group masks make the groups of
  // the ways in a set collide, so the last key often decides a tie.
  task automatic random_masks(input bit sparse_groups);
    for (int unsigned k = 0; k < BANK_W; k++) begin
      hash_mask[k] = hash_mask_t'({next_random(), next_random()});
      if (sparse_groups && k >= BANK_GROUP_LSB) begin
        hash_mask[k] = '0;
        if (chance(40)) hash_mask[k][pick(MASK_W)] = 1'b1;
      end
    end
  endtask

  task automatic new_epoch();
    free_percent         = 5 + pick(40);
    inject_percent       = pick(4);
    scramble_percent     = pick(8);
    disable_flip_percent = pick(3) == 0 ? 0 : 1 + pick(20);
    tracker_mode         = pick(3);
    if (tracker_mode == TRACK_SPARSE) fill_tracker(8);
    else if (tracker_mode == TRACK_DENSE) fill_tracker(85);
  endtask

  // Called at a falling edge. Cycle 0 is the one in which reset is released.
  task automatic apply_reset(input int unsigned cycles);
    rst_n = 1'b0;
    pass_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
    cycle = 0;
  endtask

  // Initialization: quiet ports until every row is written, then check them all.
  task automatic run_init();
    while (cycle < SETS) step();
    check_all_rows();
  endtask

  // MAIN SEQUENCE
  initial begin
    int unsigned flip;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = (seed == 0) ? 32'h1234_5678 : seed * 32'h9e37_79b9 + 1;
    errors = 0;
    passes = 0;
    wbq_clock = 0;
    rst_n = 1'b0;
    pass_valid = 1'b0;
    pass = '0;
    search_disable = chance(50);
    tracker = '0;
    tracker_newest = '0;
    foreach (tracker_ahead[k]) tracker_ahead[k] = '0;
    random_masks(seed % 2 == 0);
    for (int unsigned s = 0; s < SET_POOL; s++) set_pool[s] = set_t'(next_random());
    // Tags come in pairs one bit apart, so near misses are common
    for (int unsigned t = 0; t < TAG_POOL; t += 2) begin
      tag_pool[t]         = tag_t'({next_random(), next_random()});
      flip                = pick(4);
      tag_pool[t+1]       = tag_pool[t];
      tag_pool[t+1][flip] = !tag_pool[t][flip];
    end
    new_epoch();
    issue_enable = 1'b1;

    model_reset();
    apply_reset(3);
    run_init();

    while (passes < PASSES) begin
      if (passes % 3000 == 0) new_epoch();
      if (passes == RESET_AT) begin
        // Reset with passes in flight, then start over from initialization
        // with the other kind of hash masks
        passes++;
        rst_n = 1'b0;
        random_masks(seed % 2 != 0);
        apply_reset(1 + pick(4));
        run_init();
      end
      step();
    end

    // Drain the passes still in flight
    issue_enable = 1'b0;
    while (flights.size() != 0) step();

    $display("passes %0d: read hit %0d, write hit full %0d partial %0d", passes, cover_read_hit,
             cover_write_hit_full, cover_write_hit_partial);
    $display("read miss clean %0d dirty %0d, write miss full dirty %0d clean %0d partial %0d",
             cover_read_miss_clean, cover_read_miss_dirty, cover_write_miss_full_dirty,
             cover_write_miss_full_clean, cover_write_miss_partial);
    $display("attach read %0d write %0d, aging %0d, fill from WBQ %0d, long %0d, overlap %0d",
             cover_attach_read, cover_attach_write, cover_aging, cover_from_wbq, cover_long,
             cover_back_to_back);
    $display("clean write-back %0d, invalidate %0d, retry %0d, READ_ERR %0d, WRITE_ERR %0d",
             cover_maint_write_back, cover_maint_invalidate, cover_maint_retry, cover_read_err,
             cover_write_err);
    $display("tag CE %0d, UE %0d, hit on corrected entry %0d, near tags %0d", cover_ce, cover_ue,
             cover_ce_hit, cover_near_miss);
    $display("search moved from CLEAN %0d, from marked DIRTY %0d, no candidate %0d",
             cover_search_clean, cover_search_marked, cover_search_none);
    $display("unmarked DIRTY stood %0d, held by disable %0d, key from the W pass %0d",
             cover_search_unmarked, cover_search_disabled, cover_search_key_bypass);
    $display("choice decided by syndrome %0d, MRU %0d, reservation %0d, tracker %0d, key %0d",
             cover_rule[RULE_SYNDROME], cover_rule[RULE_MRU], cover_rule[RULE_RESERVED],
             cover_rule[RULE_MARKED], cover_rule[RULE_KEY]);

    if (errors != 0) begin
      $display("FAIL cml_tag_pipe_tb: %0d mismatches", errors);
      $fatal(1);
    end
    if (cover_read_hit == 0 || cover_write_hit_full == 0 || cover_write_hit_partial == 0 ||
        cover_read_miss_clean == 0 || cover_read_miss_dirty == 0 ||
        cover_write_miss_full_dirty == 0 || cover_write_miss_full_clean == 0 ||
        cover_write_miss_partial == 0 || cover_attach_read == 0 || cover_attach_write == 0 ||
        cover_aging == 0 || cover_from_wbq == 0 || cover_maint_write_back == 0 ||
        cover_maint_invalidate == 0 || cover_maint_retry == 0 || cover_read_err == 0 ||
        cover_write_err == 0 || cover_ce == 0 || cover_ue == 0 || cover_ce_hit == 0 ||
        cover_near_miss == 0 || cover_back_to_back == 0 || cover_search_clean == 0 ||
        cover_search_marked == 0 || cover_search_none == 0 || cover_search_unmarked == 0 ||
        cover_search_disabled == 0 || cover_search_key_bypass == 0 ||
        cover_rule[RULE_SYNDROME] == 0 || cover_rule[RULE_MRU] == 0 ||
        cover_rule[RULE_RESERVED] == 0 || cover_rule[RULE_MARKED] == 0 ||
        cover_rule[RULE_KEY] == 0) begin
      $display("FAIL cml_tag_pipe_tb: an outcome was never reached");
      $fatal(1);
    end
    $display("PASS cml_tag_pipe_tb");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL cml_tag_pipe_tb: watchdog expired at cycle %0d after %0d passes", cycle, passes);
    $fatal(1);
  end

endmodule
