// Unit testbench of the miss trackers against a model of their port behaviour.
module cml_mshr_tb;
  import cml_pkg::*;

  // Model loops index with int variables that use only their low bits.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam longint CYCLE_LIMIT = 120000;
  localparam longint ENTRY_AGE_LIMIT = 4000;
  localparam longint VOP_WAIT_LIMIT = 64;
  localparam longint ERR_LATENCY_LIMIT = 4;
  localparam int unsigned RESET_CYCLES = 4;

  // Request kinds of the pass driver
  localparam int KIND_READ = 0;
  localparam int KIND_PARTIAL = 1;
  localparam int KIND_FULL = 2;

  // Phases
  localparam int PHASE_MIXED = 0;
  localparam int PHASE_FAST_MEMORY = 1;
  localparam int PHASE_HOT_SET = 2;
  localparam int PHASE_AFTER_RESET = 3;
  localparam int PHASE_DRAIN = 4;

  // CLOCK AND DUT PORTS
  logic                           clk;
  logic                           rst_n;
  line_addr_t                     check_line;
  logic                           check_merge_full;
  logic                           check_set_full;
  logic         [       MSHR_W:0] free_count;
  line_addr_t                     cam_line;
  logic                           cam_hit;
  mshr_idx_t                      cam_idx;
  way_t                           cam_way;
  logic         [       WAYS-1:0] resv_mask;
  mshr_idx_t                      alloc_idx;
  logic                           alloc_valid;
  mshr_alloc_t                    alloc;
  logic                           attach_valid;
  mshr_idx_t                      attach_idx;
  mshr_req_t                      attach_req;
  logic         [ BUSY_SLOTS-1:0] busy_valid;
  set_t         [ BUSY_SLOTS-1:0] busy_set;
  logic         [        OPQ_W:0] opq_free;
  logic                           stream_valid;
  set_t                           stream_set;
  logic                           op_valid;
  data_op_t                       op;
  logic                           id_release_valid;
  axi_id_t                        id_release_id;
  logic                           vop_retire_valid;
  mshr_idx_t                      vop_retire_idx;
  logic                           fill_valid;
  fill_beat_t                     fill;
  logic                           fill_ready;
  logic                           fill_early_taken;
  logic                           early_commit_valid;
  mshr_idx_t                      early_commit_idx;
  logic         [WBQ_ENTRIES-1:0] wbq_landed;
  logic                           fwd_valid;
  wbq_idx_t                       fwd_idx;
  logic                           fwd_beat;
  logic                           fwd_ready;
  logic                           fwd_rvalid;
  logic         [     BEAT_W-1:0] fwd_rdata;
  beat_poison_t                   fwd_rpoison;
  logic                           unpin_valid;
  wbq_idx_t                       unpin_idx;
  logic                           m_arvalid;
  logic                           m_arready;
  logic         [     M_ID_W-1:0] m_arid;
  logic         [     ADDR_W-1:0] m_araddr;
  logic         [      LEN_W-1:0] m_arlen;
  logic         [            2:0] m_arsize;
  logic         [            1:0] m_arburst;
  logic                           m_rvalid;
  logic                           m_rready;
  logic         [     M_ID_W-1:0] m_rid;
  logic         [ AXI_DATA_W-1:0] m_rdata;
  logic         [            1:0] m_rresp;
  logic                           m_rlast;
  beat_poison_t                   m_ruser;
  err_event_t                     err;

  cml_mshr u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_check_line        (check_line),
      .o_check_merge_full  (check_merge_full),
      .o_check_set_full    (check_set_full),
      .o_free_count        (free_count),
      .i_cam_line          (cam_line),
      .o_cam_hit           (cam_hit),
      .o_cam_idx           (cam_idx),
      .o_cam_way           (cam_way),
      .o_resv_mask         (resv_mask),
      .o_alloc_idx         (alloc_idx),
      .i_alloc_valid       (alloc_valid),
      .i_alloc             (alloc),
      .i_attach_valid      (attach_valid),
      .i_attach_idx        (attach_idx),
      .i_attach_req        (attach_req),
      .i_busy_valid        (busy_valid),
      .i_busy_set          (busy_set),
      .i_opq_free          (opq_free),
      .o_stream_valid      (stream_valid),
      .o_stream_set        (stream_set),
      .o_op_valid          (op_valid),
      .o_op                (op),
      .o_id_release_valid  (id_release_valid),
      .o_id_release_id     (id_release_id),
      .i_vop_retire_valid  (vop_retire_valid),
      .i_vop_retire_idx    (vop_retire_idx),
      .o_fill_valid        (fill_valid),
      .o_fill              (fill),
      .i_fill_ready        (fill_ready),
      .i_fill_early_taken  (fill_early_taken),
      .o_early_commit_valid(early_commit_valid),
      .o_early_commit_idx  (early_commit_idx),
      .i_wbq_landed        (wbq_landed),
      .o_fwd_valid         (fwd_valid),
      .o_fwd_idx           (fwd_idx),
      .o_fwd_beat          (fwd_beat),
      .i_fwd_ready         (fwd_ready),
      .i_fwd_rvalid        (fwd_rvalid),
      .i_fwd_rdata         (fwd_rdata),
      .i_fwd_rpoison       (fwd_rpoison),
      .o_unpin_valid       (unpin_valid),
      .o_unpin_idx         (unpin_idx),
      .o_m_arvalid         (m_arvalid),
      .i_m_arready         (m_arready),
      .o_m_arid            (m_arid),
      .o_m_araddr          (m_araddr),
      .o_m_arlen           (m_arlen),
      .o_m_arsize          (m_arsize),
      .o_m_arburst         (m_arburst),
      .i_m_rvalid          (m_rvalid),
      .o_m_rready          (m_rready),
      .i_m_rid             (m_rid),
      .i_m_rdata           (m_rdata),
      .i_m_rresp           (m_rresp),
      .i_m_rlast           (m_rlast),
      .i_m_ruser           (m_ruser),
      .o_err               (err)
  );

  // The clock stops at the end of the test, so the simulation ends with the result as its last
  // line and no $finish message after it.
  bit clock_running;

  initial begin
    clk = 1'b0;
    clock_running = 1'b1;
    while (clock_running) #5 clk = ~clk;
  end

  // RANDOM NUMBERS
  int unsigned rng_state;

  function automatic int unsigned random32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    return (limit == 0) ? 0 : random32() % limit;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return random_below(100) < percent;
  endfunction

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] value;
    for (int w = 0; w < BEAT_W / 32; w++) value[w*32+:32] = random32();
    return value;
  endfunction

  // RESULT
  longint cycle;
  bit     failed;
  string  fail_reason;

  function automatic void fail(input string reason);
    if (!failed) begin
      failed      = 1'b1;
      fail_reason = $sformatf("cycle %0d: %s", cycle, reason);
    end
  endfunction

  // KNOBS
  int   knob_issue;  // percent of free issue slots used
  int   knob_attach;  // percent of requests aimed at a line with an MSHR
  int   knob_miss;  // percent of other reads and partial writes that allocate
  int   knob_kind_read;
  int   knob_kind_partial;
  int   knob_sets;  // sets in use, 0 for all
  int   knob_tags;
  int   knob_long;
  int   knob_wbq;
  int   knob_latency_min;
  int   knob_latency_max;
  int   knob_r_gap;
  int   knob_arready;
  int   knob_fill_ready;
  int   knob_fwd_ready;
  int   knob_pop;
  int   knob_vop_wait;
  int   knob_resp_error;
  int   knob_ruser;
  int   knob_fwd_poison;
  int   knob_early_take;  // percent of early beats given a place by the data unit
  set_t hot_set_base;

  task automatic set_phase(input int new_phase);
    knob_issue        = 80;
    knob_attach       = 25;
    knob_miss         = 60;
    knob_kind_read    = 60;
    knob_kind_partial = 25;
    knob_sets         = 8;
    knob_tags         = 64;
    knob_long         = 30;
    knob_wbq          = 20;
    knob_latency_min  = 4;
    knob_latency_max  = 60;
    knob_r_gap        = 10;
    knob_arready      = 70;
    knob_fill_ready   = 70;
    knob_fwd_ready    = 60;
    knob_pop          = 60;
    knob_vop_wait     = 0;
    knob_resp_error   = 3;
    knob_ruser        = 3;
    knob_fwd_poison   = 5;
    knob_early_take   = 90;
    hot_set_base      = set_t'(random32());
    case (new_phase)
      PHASE_FAST_MEMORY: begin
        knob_latency_min = 0;
        knob_latency_max = 2;
        knob_vop_wait    = 60;
        knob_pop         = 35;
        knob_fill_ready  = 50;
        knob_r_gap       = 0;
        knob_early_take  = 60;
        knob_sets        = 0;
        knob_tags        = 1 << 20;
      end
      PHASE_HOT_SET: begin
        knob_sets        = 1;
        knob_tags        = 48;
        knob_attach      = 30;
        knob_miss        = 90;
        knob_pop         = 40;
        knob_arready     = 50;
        knob_latency_min = 100;
        knob_latency_max = 300;
      end
      PHASE_AFTER_RESET: begin
        knob_wbq       = 35;
        knob_fwd_ready = 40;
      end
      PHASE_DRAIN: begin
        knob_issue      = 0;
        candidate_valid = 1'b0;
      end
      default: ;
    endcase
  endtask

  // MODEL OF THE TRACKERS
  bit model_valid[MSHRS];
  line_addr_t model_line[MSHRS];
  way_t model_way[MSHRS];
  bit model_from_wbq[MSHRS];
  wbq_idx_t model_wbq[MSHRS];
  mshr_req_t model_req[MSHRS][MSHR_REQS];
  int model_count[MSHRS];
  longint model_alloc_cycle[MSHRS];
  bit model_retired[MSHRS];
  longint model_retire_cycle[MSHRS];
  bit model_beat_seen[MSHRS][BEATS];
  logic [BEAT_W-1:0] model_beat_data[MSHRS][BEATS];
  beat_poison_t model_beat_poison[MSHRS][BEATS];
  bit model_written[MSHRS][BEATS];
  longint model_written_cycle[MSHRS][BEATS];
  bit model_fwd_granted[MSHRS][BEATS];
  bit model_unpinned[MSHRS];
  int model_stream_pos[MSHRS];
  bit model_early[MSHRS];  // first read returned from the fill
  bit model_wrap[MSHRS];
  bit model_interleaved[MSHRS];
  bit model_early_error[MSHRS];
  bit model_early_resp[MSHRS];  // memory beat with an error response
  bit model_early_ruser[MSHRS];  // memory beat with RUSER poison
  int model_streaming;
  int expected_ar[$];

  function automatic int model_free_count();
    int count;
    count = 0;
    for (int e = 0; e < MSHRS; e++) if (!model_valid[e]) count++;
    return count;
  endfunction

  function automatic int model_lowest_free();
    for (int e = 0; e < MSHRS; e++) if (!model_valid[e]) return e;
    return -1;
  endfunction

  function automatic int model_find_line(input line_addr_t line);
    for (int e = 0; e < MSHRS; e++) if (model_valid[e] && model_line[e] == line) return e;
    return -1;
  endfunction

  function automatic logic [WAYS-1:0] model_resv_mask(input set_t set);
    logic [WAYS-1:0] mask;
    mask = '0;
    for (int e = 0; e < MSHRS; e++) begin
      if (model_valid[e] && line_set(model_line[e]) == set) mask[model_way[e]] = 1'b1;
    end
    return mask;
  endfunction

  function automatic int model_find_way(input set_t set, input way_t way);
    for (int e = 0; e < MSHRS; e++) begin
      if (model_valid[e] && line_set(model_line[e]) == set && model_way[e] == way) return e;
    end
    return -1;
  endfunction

  function automatic bit model_filled(input int e);
    return model_written[e][0] && model_written[e][1];
  endfunction

  // PASS DRIVER
  bit         pass_valid                                                 [BUSY_SLOTS];
  longint     pass_issue                                                 [BUSY_SLOTS];
  longint     pass_w                                                     [BUSY_SLOTS];
  line_addr_t pass_line                                                  [BUSY_SLOTS];
  int         pass_kind                                                  [BUSY_SLOTS];
  mshr_req_t  pass_req                                                   [BUSY_SLOTS];
  bit         pass_attach                                                [BUSY_SLOTS];
  int         pass_attach_idx                                            [BUSY_SLOTS];
  bit         pass_alloc                                                 [BUSY_SLOTS];
  way_t       pass_way                                                   [BUSY_SLOTS];
  bit         pass_from_wbq                                              [BUSY_SLOTS];
  wbq_idx_t   pass_wbq                                                   [BUSY_SLOTS];
  int         pass_ops                                                   [BUSY_SLOTS];
  longint     blocked_slot;
  bit         candidate_valid;
  line_addr_t candidate_line;
  int         candidate_kind;
  mshr_req_t  candidate_req;
  int         w_slot;  // pass in its W cycle, or -1
  bit         inject_alloc;  // allocation in the first cycle after reset
  line_addr_t inject_line;
  longint     inject_ar_cycle;
  int         inject_ar_id;

  function automatic line_addr_t random_line();
    set_t set;
    tag_t tag;
    if (knob_sets == 0) set = set_t'(random32());
    else set = hot_set_base + set_t'(random_below(knob_sets));
    tag = tag_t'(random_below(knob_tags));
    return make_line(tag, set);
  endfunction

  function automatic line_addr_t pick_line();
    int live[$];
    for (int e = 0; e < MSHRS; e++) if (model_valid[e]) live.push_back(e);
    if (live.size() != 0 && chance(knob_attach)) return model_line[live[random_below(live.size())]];
    return random_line();
  endfunction

  function automatic void new_candidate();
    int pick;
    candidate_valid = 1'b1;
    candidate_line = pick_line();
    pick = int'(random_below(100));
    candidate_kind  = (pick < knob_kind_read) ? KIND_READ :
        (pick < knob_kind_read + knob_kind_partial) ? KIND_PARTIAL : KIND_FULL;
    candidate_req = '0;
    candidate_req.is_write = (candidate_kind != KIND_READ);
    candidate_req.id = axi_id_t'(random32());
    candidate_req.burst.first_beat = 1'(random32());
    candidate_req.burst.two_beats = 1'(random32());
    candidate_req.burst.len = LEN_W'(candidate_req.burst.two_beats);
    candidate_req.wdb = wdb_idx_t'(random32());
    candidate_req.full_line = (candidate_kind == KIND_FULL);
    if (candidate_kind != KIND_READ) begin
      candidate_req.id    = '0;
      candidate_req.burst = '0;
    end else begin
      candidate_req.wdb = '0;
    end
  endfunction

  function automatic int busy_count();
    int count;
    count = 0;
    for (int k = 0; k < BUSY_SLOTS; k++) count += int'(busy_valid[k]);
    return count;
  endfunction

  function automatic bit set_busy(input set_t set);
    for (int k = 0; k < BUSY_SLOTS; k++) if (busy_valid[k] && busy_set[k] == set) return 1'b1;
    return 1'b0;
  endfunction

  // DATA-OP QUEUE MODEL
  bit     opq_has_mshr   [$];
  int     opq_mshr       [$];
  longint opq_head_since;
  bit     opq_head_wait;
  int     opq_pushes;

  function automatic void opq_push(input bit has_mshr, input int mshr);
    if (opq_has_mshr.size() == 0) begin
      opq_head_since = cycle + 1;
      opq_head_wait  = chance(knob_vop_wait);
    end
    opq_has_mshr.push_back(has_mshr);
    opq_mshr.push_back(mshr);
    opq_pushes++;
  endfunction

  // WBQ MODEL
  bit wbq_pinned[WBQ_ENTRIES];
  int wbq_owner[WBQ_ENTRIES];
  longint wbq_land_cycle[WBQ_ENTRIES];
  logic [BEAT_W-1:0] wbq_data[WBQ_ENTRIES][BEATS];
  bit fwd_return;
  wbq_idx_t fwd_return_idx;
  bit fwd_return_beat;
  beat_poison_t fwd_return_poison;

  // MEMORY MODEL
  bit mem_open[MSHRS];
  longint mem_ready[MSHRS];
  int mem_next_beat[MSHRS];
  bit mem_presented[MSHRS];
  logic [BEAT_W-1:0] mem_data[MSHRS][BEATS];
  logic [1:0] mem_resp[MSHRS][BEATS];
  beat_poison_t mem_user[MSHRS][BEATS];
  bit r_busy;
  int r_open_burst;  // burst with beat 0 taken and beat 1 not yet

  // ERROR EVENTS
  err_kind_e err_kind_queue[$];
  line_addr_t err_line_queue[$];
  way_t err_way_queue[$];
  longint err_cycle_queue[$];  // cycle the beat was written, -1 before
  int err_beat_queue[$];

  // COVERAGE COUNTS
  int cover_alloc;
  bit check_known;  // a check answer is due this cycle
  line_addr_t checked_line;
  bit expected_merge_full;
  bit expected_set_full;
  int cover_check_alloc;  // set full only through an allocation in the compare cycle
  int cover_check_attach;  // merge full only through an attach in the compare cycle
  int cover_check_finish;  // full answer cleared by a tracker freed in the compare cycle
  int cover_attach;
  int cover_claimed_attach;  // attach at W while the tracker holds its set claim
  int cover_list_full_attach;
  int cover_merge_hold;
  int cover_set_hold;
  int cover_stream_hold;
  int cover_wbq_fill;
  int cover_resp_error;
  int cover_ruser;
  int cover_late_retire;
  int cover_interleave;
  int cover_busy_wait;
  int cover_opq_wait;
  int cover_fill_stall;
  int cover_r_stall;
  int cover_reset;
  int cover_free;
  int cover_early_commit;
  int cover_early_refused;
  int cover_early_wrap;
  int cover_early_wbq;
  int cover_early_behind_read;
  int cover_early_behind_partial;
  int cover_early_behind_full;
  int cover_early_error;
  int cover_early_resp;
  int cover_early_ruser;
  int cover_early_interleave;

  // PREVIOUS CYCLE, FOR STABILITY CHECKS
  bit last_arvalid_stalled;
  logic [M_ID_W-1:0] last_arid;
  logic [ADDR_W-1:0] last_araddr;
  bit last_fill_stalled;
  fill_beat_t last_fill;
  bit last_fwd_stalled;
  wbq_idx_t last_fwd_idx;
  logic last_fwd_beat;

  // RESET OF THE TESTBENCH MODELS
  function automatic void reset_models();
    for (int e = 0; e < MSHRS; e++) begin
      model_valid[e]   = 1'b0;
      mem_open[e]      = 1'b0;
      mem_presented[e] = 1'b0;
    end
    model_streaming = -1;
    expected_ar.delete();
    for (int k = 0; k < BUSY_SLOTS; k++) pass_valid[k] = 1'b0;
    blocked_slot    = -1;
    candidate_valid = 1'b0;
    opq_has_mshr.delete();
    opq_mshr.delete();
    opq_head_wait = 1'b0;
    for (int w = 0; w < WBQ_ENTRIES; w++) wbq_pinned[w] = 1'b0;
    fwd_return   = 1'b0;
    r_busy       = 1'b0;
    r_open_burst = -1;
    err_kind_queue.delete();
    err_line_queue.delete();
    err_way_queue.delete();
    err_cycle_queue.delete();
    err_beat_queue.delete();
    last_arvalid_stalled = 1'b0;
    last_fill_stalled    = 1'b0;
    last_fwd_stalled     = 1'b0;
    inject_ar_cycle      = -1;
  endfunction

  // ALLOCATE AND ATTACH IN THE MODEL
  function automatic void model_allocate(input int e, input line_addr_t line, input way_t way,
                                         input mshr_req_t request, input bit from_wbq,
                                         input wbq_idx_t wbq);
    model_valid[e]       = 1'b1;
    model_line[e]        = line;
    model_way[e]         = way;
    model_from_wbq[e]    = from_wbq;
    model_wbq[e]         = wbq;
    model_req[e][0]      = request;
    model_count[e]       = 1;
    model_alloc_cycle[e] = cycle;
    model_retired[e]     = 1'b0;
    model_unpinned[e]    = 1'b0;
    model_stream_pos[e]  = 0;
    model_early[e]       = !request.is_write;
    model_wrap[e]        = !from_wbq && !request.is_write && request.burst.first_beat;
    model_interleaved[e] = 1'b0;
    model_early_error[e] = 1'b0;
    model_early_resp[e]  = 1'b0;
    model_early_ruser[e] = 1'b0;
    mem_presented[e]     = 1'b0;
    for (int b = 0; b < BEATS; b++) begin
      model_beat_seen[e][b]   = 1'b0;
      model_written[e][b]     = 1'b0;
      model_fwd_granted[e][b] = 1'b0;
    end
    if (!from_wbq) expected_ar.push_back(e);
    opq_push(1'b1, e);
    cover_alloc++;
  endfunction

  // DRIVE THE INPUTS OF ONE CYCLE
  task automatic drive_inputs();
    int k;
    int eligible[$];

    alloc_valid      = 1'b0;
    alloc            = '0;
    attach_valid     = 1'b0;
    attach_idx       = '0;
    attach_req       = '0;
    vop_retire_valid = 1'b0;
    vop_retire_idx   = '0;
    fwd_rvalid       = 1'b0;
    fwd_rdata        = random_beat();
    fwd_rpoison      = beat_poison_t'(random32());
    w_slot           = -1;

    // Passes in flight
    for (k = 0; k < BUSY_SLOTS; k++) begin
      busy_valid[k] = pass_valid[k] && pass_issue[k] < cycle && cycle <= pass_w[k];
      busy_set[k]   = pass_valid[k] ? line_set(pass_line[k]) : set_t'(random32());
    end
    opq_free = (OPQ_W + 1)'(OPQ_DEPTH - opq_has_mshr.size());

    // T1: decide attach, allocation or a plain pass from the model's lookup
    cam_line = pick_line();
    for (k = 0; k < BUSY_SLOTS; k++) begin
      if (pass_valid[k] && cycle == pass_issue[k] + 1) begin
        int hit;
        logic [WAYS-1:0] mask;
        cam_line = pass_line[k];
        hit = model_find_line(pass_line[k]);
        mask = model_resv_mask(line_set(pass_line[k]));
        pass_attach[k] = (hit >= 0);
        pass_attach_idx[k] = hit;
        pass_alloc[k] = (hit < 0) && (pass_kind[k] != KIND_FULL) && chance(knob_miss);
        pass_ops[k] = pass_attach[k] ? 0 :
            pass_alloc[k] ? 1 + int'(chance(30)) : 1 + int'(chance(40));
        pass_from_wbq[k] = 1'b0;
        if (pass_alloc[k]) begin
          int free_ways[$];
          int free_wbq [$];
          for (int w = 0; w < WAYS; w++) if (!mask[w]) free_ways.push_back(w);
          if (free_ways.size() == 0) fail("allocating pass found its set full at T1");
          else pass_way[k] = way_t'(free_ways[random_below(free_ways.size())]);
          for (int w = 0; w < WBQ_ENTRIES; w++) if (!wbq_pinned[w]) free_wbq.push_back(w);
          if (free_wbq.size() != 0 && chance(knob_wbq)) begin
            pass_from_wbq[k]            = 1'b1;
            pass_wbq[k]                 = wbq_idx_t'(free_wbq[random_below(free_wbq.size())]);
            wbq_pinned[pass_wbq[k]]     = 1'b1;  // pinned at T1
            wbq_owner[pass_wbq[k]]      = -1;
            wbq_land_cycle[pass_wbq[k]] = chance(40) ? cycle : cycle + longint'(random_below(40));
            wbq_data[pass_wbq[k]][0]    = random_beat();
            wbq_data[pass_wbq[k]][1]    = random_beat();
          end
        end
      end
    end

    // W: allocate or attach
    for (k = 0; k < BUSY_SLOTS; k++) begin
      if (pass_valid[k] && cycle == pass_w[k]) begin
        w_slot = k;
        if (pass_alloc[k]) begin
          alloc_valid    = 1'b1;
          alloc.line     = pass_line[k];
          alloc.way      = pass_way[k];
          alloc.from_wbq = pass_from_wbq[k];
          alloc.wbq      = pass_from_wbq[k] ? pass_wbq[k] : wbq_idx_t'(random32());
          alloc.req      = pass_req[k];
        end else if (pass_attach[k]) begin
          attach_valid = 1'b1;
          attach_idx   = mshr_idx_t'(pass_attach_idx[k]);
          attach_req   = pass_req[k];
        end
      end
    end
    if (inject_alloc) begin
      alloc_valid               = 1'b1;
      alloc.line                = inject_line;
      alloc.way                 = way_t'(random32());
      alloc.from_wbq            = 1'b0;
      alloc.wbq                 = '0;
      alloc.req                 = '0;
      alloc.req.id              = axi_id_t'(random32());
      alloc.req.burst.two_beats = 1'b1;
      alloc.req.burst.len       = LEN_W'(1);
    end

    // I: issue the candidate when no hold applies
    if (!candidate_valid && knob_issue != 0) new_candidate();
    check_line = candidate_valid ? candidate_line : random_line();
    if (candidate_valid && cycle[0] == 1'b0 && cycle != blocked_slot && !inject_alloc && chance(
            knob_issue
        )) begin
      int slot;
      int target;
      bit hold;
      slot = -1;
      for (k = 0; k < BUSY_SLOTS; k++) begin
        if (!pass_valid[k] || pass_w[k] < cycle) slot = k;
      end
      target = model_find_line(candidate_line);
      hold   = 1'b0;
      if (set_busy(line_set(candidate_line))) hold = 1'b1;
      if (stream_valid && stream_set == line_set(candidate_line)) begin
        hold = 1'b1;
        cover_stream_hold++;
      end
      if (target >= 0 && model_count[target] == MSHR_REQS) begin
        hold = 1'b1;
        cover_merge_hold++;
      end
      if (model_resv_mask(line_set(candidate_line)) == '1) begin
        hold = 1'b1;
        cover_set_hold++;
      end
      if (candidate_kind != KIND_FULL && model_free_count() < busy_count() + 1) hold = 1'b1;
      if (OPQ_DEPTH - opq_has_mshr.size() < 2 * busy_count() + 3) hold = 1'b1;
      if (slot < 0) fail("no pass slot free although at most two passes are in flight");
      else if (!hold) begin
        pass_valid[slot] = 1'b1;
        pass_issue[slot] = cycle;
        pass_line[slot]  = candidate_line;
        pass_kind[slot]  = candidate_kind;
        pass_req[slot]   = candidate_req;
        if (chance(knob_long)) begin
          pass_w[slot] = cycle + 5;
          blocked_slot = cycle + 2;
        end else begin
          pass_w[slot] = cycle + 3;
        end
        candidate_valid = 1'b0;
      end
    end

    // Data-op queue: pop and victim op retire
    if (opq_has_mshr.size() != 0) begin
      bit waiting;
      waiting = opq_head_wait && opq_has_mshr[0] && !model_from_wbq[opq_mshr[0]] &&
          !mem_presented[opq_mshr[0]] &&
          (cycle - opq_head_since < VOP_WAIT_LIMIT);
      if (!waiting && chance(knob_pop) && opq_has_mshr[0]) begin
        vop_retire_valid = 1'b1;
        vop_retire_idx   = mshr_idx_t'(opq_mshr[0]);
      end
    end

    // Fill port and WBQ
    fill_ready = chance(knob_fill_ready);
    fill_early_taken = chance(knob_early_take);
    fwd_ready = chance(knob_fwd_ready);
    for (int w = 0; w < WBQ_ENTRIES; w++) begin
      wbq_landed[w] = wbq_pinned[w] ? (cycle >= wbq_land_cycle[w]) : random32() % 2 == 1;
    end
    if (fwd_return) begin
      fwd_rvalid = 1'b1;
      fwd_rdata = wbq_data[fwd_return_idx][fwd_return_beat];
      fwd_rpoison = chance(knob_fwd_poison) ? beat_poison_t'(random32()) : '0;
      fwd_return_poison = fwd_rpoison;
    end

    // Memory: AR ready and the next R beat
    m_arready = chance(knob_arready);
    if (!r_busy) begin
      eligible.delete();
      for (int e = 0; e < MSHRS; e++) begin
        if (mem_open[e] && mem_ready[e] <= cycle) eligible.push_back(e);
      end
      m_rvalid = 1'b0;
      m_rid    = M_ID_W'(random32());
      m_rdata  = random_beat();
      m_rresp  = 2'(random32());
      m_rlast  = 1'(random32());
      m_ruser  = beat_poison_t'(random32());
      if (eligible.size() != 0 && !chance(knob_r_gap)) begin
        int e;
        e                = eligible[random_below(eligible.size())];
        r_busy           = 1'b1;
        m_rvalid         = 1'b1;
        m_rid            = M_ID_W'(e);
        m_rdata          = mem_data[e][mem_next_beat[e]^int'(model_wrap[e])];
        m_rresp          = mem_resp[e][mem_next_beat[e]^int'(model_wrap[e])];
        m_rlast          = (mem_next_beat[e] == BEATS - 1);
        m_ruser          = mem_user[e][mem_next_beat[e]^int'(model_wrap[e])];
        mem_presented[e] = 1'b1;
      end
    end
  endtask

  // CHECK THE OUTPUTS OF ONE CYCLE AND UPDATE THE MODEL
  task automatic check_outputs();
    int expected_alloc;
    int hit;
    bit merge_full_before;
    bit set_full_before;
    int queue_start;
    int pushes_start;
    logic [WAYS-1:0] mask;

    // Registered and lookup answers
    queue_start = opq_has_mshr.size();
    pushes_start = opq_pushes;
    expected_alloc = model_lowest_free();
    if (free_count != (MSHR_W + 1)'(model_free_count())) begin
      fail($sformatf("free count %0d, model %0d", free_count, model_free_count()));
    end
    if (expected_alloc >= 0 && alloc_idx != mshr_idx_t'(expected_alloc)) begin
      fail($sformatf("alloc index %0d, lowest free %0d", alloc_idx, expected_alloc));
    end
    hit  = model_find_line(cam_line);
    mask = model_resv_mask(line_set(cam_line));
    if (cam_hit != (hit >= 0)) fail($sformatf("CAM hit %0b for line %h", cam_hit, cam_line));
    if (hit >= 0 && (cam_idx != mshr_idx_t'(hit) || cam_way != model_way[hit])) begin
      fail($sformatf(
           "CAM answer %0d way %0d, model %0d way %0d", cam_idx, cam_way, hit, model_way[hit]));
    end
    if (resv_mask != mask) fail($sformatf("reserved mask %h, model %h", resv_mask, mask));
    // The check answer is registered: it is for the line of the previous cycle, against the
    // model state after that cycle's updates.
    if (check_known && check_merge_full != expected_merge_full) begin
      fail($sformatf("merge full %0b for line %h, model %0b", check_merge_full, checked_line,
                     expected_merge_full));
    end
    if (check_known && check_set_full != expected_set_full) begin
      fail($sformatf("set full %0b for line %h, model %0b", check_set_full, checked_line,
                     expected_set_full));
    end
    hit = model_find_line(check_line);
    merge_full_before = hit >= 0 && model_count[hit] == MSHR_REQS;
    set_full_before = model_resv_mask(line_set(check_line)) == '1;
    if (stream_valid) begin
      bit found;
      found = 1'b0;
      for (int e = 0; e < MSHRS; e++) begin
        if (model_valid[e] && line_set(
                model_line[e]
            ) == stream_set && model_filled(
                e
            ) && model_written_cycle[e][0] < cycle && model_written_cycle[e][1] < cycle) begin
          found = 1'b1;
        end
      end
      if (!found) fail($sformatf("stream claims set %h with no filled tracker", stream_set));
    end

    // AR channel
    if (last_arvalid_stalled &&
        (!m_arvalid || m_arid != last_arid || m_araddr != last_araddr)) begin
      fail("AR changed while ARREADY was low");
    end
    if (inject_ar_cycle == cycle && !(m_arvalid && m_arid == M_ID_W'(inject_ar_id))) begin
      fail("AR of an allocation into idle trackers not valid in the cycle after W");
    end
    if (m_arvalid && m_arready) begin
      int e;
      if (expected_ar.size() == 0) fail($sformatf("unexpected AR id %0d", m_arid));
      else begin
        e = expected_ar.pop_front();
        if (m_arid != M_ID_W'(e)) fail($sformatf("AR id %0d, expected %0d", m_arid, e));
        if (m_araddr != {model_line[e], model_wrap[e], {(OFFSET_W - 1) {1'b0}}}) fail("AR address");
        if (m_arlen != LEN_W'(1) || m_arsize != AXI_SIZE_32B ||
            m_arburst != (model_wrap[e] ? BURST_WRAP : BURST_INCR)) begin
          fail("AR length, size or burst");
        end
        mem_open[e] = 1'b1;
        mem_next_beat[e] = 0;
        mem_presented[e] = 1'b0;
        mem_ready[e] = cycle + 1 + longint'(knob_latency_min) +
            longint'(random_below(knob_latency_max - knob_latency_min + 1));
        for (int b = 0; b < BEATS; b++) begin
          mem_data[e][b] = random_beat();
          mem_resp[e][b] = chance(knob_resp_error) ? (chance(50) ? RESP_SLVERR : RESP_DECERR) :
              RESP_OKAY;
          mem_user[e][b] = chance(knob_ruser) ? beat_poison_t'(1 + random_below(15)) : '0;
        end
      end
    end
    last_arvalid_stalled = m_arvalid && !m_arready;
    last_arid            = m_arid;
    last_araddr          = m_araddr;

    // R channel
    if (m_rvalid && !m_rready) cover_r_stall++;
    if (m_rvalid && m_rready) begin
      int e;
      int b;
      e = int'(m_rid);
      b = mem_next_beat[e] ^ int'(model_wrap[e]);
      if (r_open_burst >= 0 && r_open_burst != e) begin
        cover_interleave++;
        model_interleaved[r_open_burst] = 1'b1;
      end
      r_open_burst = (mem_next_beat[e] == 0) ? e : -1;
      model_beat_seen[e][b] = 1'b1;
      model_beat_data[e][b] = mem_data[e][b];
      model_beat_poison[e][b] = mem_user[e][b] | {WORDS_PER_BEAT{mem_resp[e][b] != RESP_OKAY}};
      if (mem_resp[e][b] != RESP_OKAY || mem_user[e][b] != '0) begin
        err_kind_queue.push_back(mem_resp[e][b] != RESP_OKAY ? ERR_FILL_RESP : ERR_FILL_POISON);
        err_line_queue.push_back(model_line[e]);
        err_way_queue.push_back(model_way[e]);
        err_cycle_queue.push_back(-1);
        err_beat_queue.push_back(b);
        if (mem_resp[e][b] != RESP_OKAY) cover_resp_error++;
        else cover_ruser++;
      end
      mem_next_beat[e]++;
      if (mem_next_beat[e] == BEATS) mem_open[e] = 1'b0;
      r_busy = 1'b0;
    end

    // WBQ forward
    if (fwd_rvalid) begin
      int e;
      e = wbq_owner[fwd_return_idx];
      if (e < 0) fail("forward data for a WBQ entry with no tracker");
      else begin
        model_beat_seen[e][fwd_return_beat]   = 1'b1;
        model_beat_data[e][fwd_return_beat]   = wbq_data[fwd_return_idx][fwd_return_beat];
        model_beat_poison[e][fwd_return_beat] = fwd_return_poison;
      end
      fwd_return = 1'b0;
    end
    if (last_fwd_stalled &&
        (!fwd_valid || fwd_idx != last_fwd_idx || fwd_beat != last_fwd_beat)) begin
      fail("forward request changed before its grant");
    end
    if (fwd_valid && fwd_ready) begin
      int e;
      e = wbq_pinned[fwd_idx] ? wbq_owner[fwd_idx] : -1;
      if (e < 0 || !model_valid[e] || !model_from_wbq[e]) fail("forward from an unpinned entry");
      else if (!wbq_landed[fwd_idx]) fail("forward before the WBQ data landed");
      else if (!(model_retired[e] && model_retire_cycle[e] < cycle)) begin
        fail("forward read before the victim op retired");
      end else if (model_fwd_granted[e][fwd_beat]) fail("forward beat read twice");
      else begin
        model_fwd_granted[e][fwd_beat] = 1'b1;
        fwd_return                     = 1'b1;
        fwd_return_idx                 = fwd_idx;
        fwd_return_beat                = fwd_beat;
      end
    end
    last_fwd_stalled = fwd_valid && !fwd_ready;
    last_fwd_idx     = fwd_idx;
    last_fwd_beat    = fwd_beat;
    if (unpin_valid) begin
      int e;
      e = wbq_pinned[unpin_idx] ? wbq_owner[unpin_idx] : -1;
      if (e < 0 || !model_valid[e])
        fail($sformatf("unpin of WBQ entry %0d with no tracker", unpin_idx));
      else if (model_unpinned[e]) fail("second unpin");
      else if (!model_from_wbq[e] || model_wbq[e] != unpin_idx)
        fail("unpin of the wrong WBQ entry");
      else if (!(model_beat_seen[e][0] && model_beat_seen[e][1]))
        fail("unpin before both beats were read");
      else begin
        model_unpinned[e]     = 1'b1;
        wbq_pinned[unpin_idx] = 1'b0;
      end
    end

    // Fill beats
    if (fill_valid && !fill_ready) cover_fill_stall++;
    if (last_fill_stalled && (!fill_valid || fill != last_fill))
      fail("fill beat changed before ready");
    if (fill_valid && fill_ready) begin
      int e;
      int b;
      e = model_find_way(fill.set, fill.way);
      b = int'(fill.beat);
      if (e < 0)
        fail($sformatf("fill beat for set %h way %0d with no tracker", fill.set, fill.way));
      else if (!(model_retired[e] && model_retire_cycle[e] < cycle)) begin
        fail($sformatf("fill beat of tracker %0d before its victim op retired", e));
      end else if (model_written[e][b])
        fail($sformatf("fill beat %0d of tracker %0d written twice", b, e));
      else if (!model_beat_seen[e][b])
        fail($sformatf("fill beat %0d of tracker %0d before its data", b, e));
      else begin
        if (fill.data != model_beat_data[e][b])
          fail($sformatf("fill data of tracker %0d beat %0d", e, b));
        if (fill.poison != model_beat_poison[e][b]) begin
          fail($sformatf(
               "fill poison %h of tracker %0d beat %0d, expected %h",
               fill.poison,
               e,
               b,
               model_beat_poison[e][b]
               ));
        end
        begin
          mshr_req_t first;
          bit        early;
          first = model_req[e][0];
          early = model_early[e] && (b == int'(first.burst.first_beat) || first.burst.two_beats);
          if (fill.early.valid != early) begin
            fail($sformatf(
                 "early flag %0b of tracker %0d beat %0d, expected %0b",
                 fill.early.valid,
                 e,
                 b,
                 early
                 ));
          end else if (early && (fill.early.mshr != mshr_idx_t'(e) || fill.early.id != first.id ||
                                 fill.early.first_beat != first.burst.first_beat ||
                                 fill.early.two_beats != first.burst.two_beats)) begin
            fail($sformatf("early beat of tracker %0d carries the wrong read", e));
          end
          if (early && !fill_early_taken) begin
            model_early[e] = 1'b0;
            cover_early_refused++;
          end
          if (early && fill.poison != '0) model_early_error[e] = 1'b1;
          if (early && !model_from_wbq[e] && mem_resp[e][b] != RESP_OKAY)
            model_early_resp[e] = 1'b1;
          if (early && !model_from_wbq[e] && mem_resp[e][b] == RESP_OKAY && mem_user[e][b] != '0) begin
            model_early_ruser[e] = 1'b1;
          end
        end
        model_written[e][b]       = 1'b1;
        model_written_cycle[e][b] = cycle;
      end
    end
    last_fill_stalled = fill_valid && !fill_ready;
    last_fill         = fill;

    // Error events
    for (int q = 0; q < err_cycle_queue.size(); q++) begin
      if (err_cycle_queue[q] < 0) begin
        int e;
        e = model_find_line(err_line_queue[q]);
        if (e >= 0 && model_written[e][err_beat_queue[q]]) err_cycle_queue[q] = cycle;
      end
    end
    if (err.valid) begin
      if (err_kind_queue.size() == 0) fail($sformatf("unexpected error event %s", err.kind.name()));
      else begin
        if (err.kind != err_kind_queue[0] || err.line != err_line_queue[0] ||
            err.way != err_way_queue[0]) begin
          fail($sformatf(
               "error event %s line %h, expected %s line %h",
               err.kind.name(),
               err.line,
               err_kind_queue[0].name(),
               err_line_queue[0]
               ));
        end
        void'(err_kind_queue.pop_front());
        void'(err_line_queue.pop_front());
        void'(err_way_queue.pop_front());
        void'(err_cycle_queue.pop_front());
        void'(err_beat_queue.pop_front());
      end
    end

    // Completion stream
    if (stream_valid && set_busy(stream_set)) cover_busy_wait++;
    if (stream_valid && !set_busy(
            stream_set
        ) && !op_valid && int'(opq_free) < 2 * busy_count() + 1) begin
      cover_opq_wait++;
    end
    if (id_release_valid && !(op_valid && op.kind == OP_READ) && !early_commit_valid) begin
      fail("ID release without a read op or an early commit");
    end
    if (early_commit_valid) begin
      int e;
      e = int'(early_commit_idx);
      if (!model_valid[e] || !model_early[e]) fail($sformatf("early commit of tracker %0d", e));
      else if (model_streaming >= 0 && model_streaming != e) fail("early commit inside a stream");
      else if (!model_filled(
              e
          ) || model_written_cycle[e][0] >= cycle || model_written_cycle[e][1] >= cycle) begin
        fail("early commit before both fill beats were written");
      end else begin
        if (model_stream_pos[e] == 0) model_stream_pos[e] = 1;
        if (model_stream_pos[e] != model_count[e]) fail("early commit before the other requests");
        if (op_valid) fail("early commit with an op in the same cycle");
        if (!(stream_valid && stream_set == line_set(model_line[e])))
          fail("early commit while the set is not claimed");
        if (set_busy(line_set(model_line[e]))) fail("early commit while a pass on the set is busy");
        if (!id_release_valid || id_release_id != model_req[e][0].id)
          fail("early commit without the ID release of its read");
      end
    end
    if (op_valid) begin
      int e;
      mshr_req_t request;
      e = model_find_way(op.set, op.way);
      if (e < 0) fail($sformatf("stream op for set %h way %0d with no tracker", op.set, op.way));
      else if (model_streaming >= 0 && model_streaming != e)
        fail("stream ops of two trackers interleave");
      else if (!model_filled(
              e
          ) || model_written_cycle[e][0] >= cycle || model_written_cycle[e][1] >= cycle) begin
        fail("stream op before both fill beats were written");
      end else begin
        model_streaming = e;
        if (model_stream_pos[e] == 0 && model_early[e]) model_stream_pos[e] = 1;
        request = model_req[e][model_stream_pos[e]];
        if (!(stream_valid && stream_set == op.set)) fail("stream op while the set is not claimed");
        if (set_busy(op.set)) fail("stream op while a pass on the set is in flight");
        if (int'(opq_free) < 2 * busy_count() + 1) fail("stream op without op queue space");
        if (op.has_mshr) fail("stream op marked as a victim op");
        if (!request.is_write) begin
          if (op.kind != OP_READ || op.id != request.id || op.burst != request.burst) begin
            fail($sformatf(
                 "stream op %s id %h burst %h, expected read id %h burst %h",
                 op.kind.name(),
                 op.id,
                 op.burst,
                 request.id,
                 request.burst
                 ));
          end
          if (!id_release_valid || id_release_id != request.id)
            fail("read op without its ID release");
        end else begin
          if (op.kind != (request.full_line ? OP_WRITE : OP_RMW) || op.wdb != request.wdb) begin
            fail($sformatf(
                 "stream op %s wdb %0d, expected write wdb %0d full %0b",
                 op.kind.name(),
                 op.wdb,
                 request.wdb,
                 request.full_line
                 ));
          end
        end
      end
    end

    // Model updates at the clock edge
    if (vop_retire_valid) begin
      int e;
      e = int'(vop_retire_idx);
      if (model_beat_seen[e][0] || model_beat_seen[e][1]) cover_late_retire++;
      model_retired[e]      = 1'b1;
      model_retire_cycle[e] = cycle;
    end
    if (opq_has_mshr.size() != 0 && (vop_retire_valid || (!opq_has_mshr[0] && chance(
            knob_pop
        )))) begin
      void'(opq_has_mshr.pop_front());
      void'(opq_mshr.pop_front());
      opq_head_since = cycle + 1;
      opq_head_wait  = chance(knob_vop_wait);
    end
    if (op_valid && model_streaming >= 0) begin
      int e;
      e = model_streaming;
      opq_push(1'b0, 0);
      model_stream_pos[e]++;
      if (model_stream_pos[e] == model_count[e] && !model_early[e]) begin
        if (model_from_wbq[e] && !model_unpinned[e]) fail("tracker freed before its WBQ unpin");
        model_valid[e]  = 1'b0;
        model_streaming = -1;
        cover_free++;
      end
    end
    if (early_commit_valid && model_valid[int'(early_commit_idx)]) begin
      int e;
      e = int'(early_commit_idx);
      if (model_from_wbq[e] && !model_unpinned[e]) fail("tracker freed before its WBQ unpin");
      for (int k = 1; k < model_count[e]; k++) begin
        if (!model_req[e][k].is_write) cover_early_behind_read++;
        else if (model_req[e][k].full_line) cover_early_behind_full++;
        else cover_early_behind_partial++;
      end
      cover_early_commit++;
      if (model_wrap[e]) cover_early_wrap++;
      if (model_from_wbq[e]) cover_early_wbq++;
      if (model_early_error[e]) cover_early_error++;
      if (model_early_resp[e]) cover_early_resp++;
      if (model_early_ruser[e]) cover_early_ruser++;
      if (model_interleaved[e]) cover_early_interleave++;
      model_valid[e]  = 1'b0;
      model_streaming = -1;
      cover_free++;
    end
    if (w_slot >= 0) begin
      int k;
      k = w_slot;
      if (pass_alloc[k]) begin
        if (expected_alloc < 0) fail("allocation with no free tracker");
        else begin
          model_allocate(expected_alloc, pass_line[k], pass_way[k], pass_req[k], pass_from_wbq[k],
                         pass_wbq[k]);
          if (pass_from_wbq[k]) begin
            wbq_owner[pass_wbq[k]] = expected_alloc;
            cover_wbq_fill++;
          end
        end
        for (int n = 1; n < pass_ops[k]; n++) opq_push(1'b0, 0);
      end else if (pass_attach[k]) begin
        int e;
        e = pass_attach_idx[k];
        if (model_streaming == e || model_stream_pos[e] != 0) fail("attach after streaming began");
        if (model_count[e] >= MSHR_REQS) fail("testbench attached to a full list");
        else begin
          model_req[e][model_count[e]] = pass_req[k];
          model_count[e]++;
          if (model_count[e] == MSHR_REQS) cover_list_full_attach++;
        end
        cover_attach++;
        if (stream_valid && stream_set == line_set(pass_line[k])) cover_claimed_attach++;
      end else begin
        for (int n = 0; n < pass_ops[k]; n++) opq_push(1'b0, 0);
      end
      pass_valid[k] = 1'b0;
    end
    if (inject_alloc) begin
      if (expected_alloc != 0) fail("first tracker after reset is not entry 0");
      else begin
        model_allocate(0, inject_line, alloc.way, alloc.req, 1'b0, '0);
        inject_ar_cycle = cycle + 1;
        inject_ar_id    = 0;
      end
      inject_alloc = 1'b0;
    end
    if (queue_start + opq_pushes - pushes_start > OPQ_DEPTH) fail("data-op queue overflow");

    // Progress
    for (int e = 0; e < MSHRS; e++) begin
      if (model_valid[e] && cycle - model_alloc_cycle[e] > ENTRY_AGE_LIMIT) begin
        fail($sformatf("tracker %0d alive for %0d cycles", e, ENTRY_AGE_LIMIT));
      end
    end
    for (int q = 0; q < err_cycle_queue.size(); q++) begin
      if (err_cycle_queue[q] >= 0 && cycle - err_cycle_queue[q] > ERR_LATENCY_LIMIT) begin
        fail("error event missing after its fill beat");
      end
    end

    // Expected check answer for the next cycle
    hit = model_find_line(check_line);
    checked_line = check_line;
    expected_merge_full = hit >= 0 && model_count[hit] == MSHR_REQS;
    expected_set_full = model_resv_mask(line_set(check_line)) == '1;
    check_known = 1'b1;
    if (expected_set_full && !set_full_before) cover_check_alloc++;
    if (expected_merge_full && !merge_full_before) cover_check_attach++;
    if (!expected_merge_full && merge_full_before || !expected_set_full && set_full_before) begin
      cover_check_finish++;
    end
  endtask

  // OUTPUTS DURING RESET
  task automatic check_quiet();
    if (m_arvalid || m_rready || fill_valid || op_valid || id_release_valid || fwd_valid ||
        unpin_valid || err.valid || stream_valid || early_commit_valid) begin
      fail("an output is active during reset");
    end
    if (free_count != (MSHR_W + 1)'(MSHRS)) fail("free count during reset");
  endtask

  task automatic drive_idle();
    alloc_valid      = 1'b0;
    attach_valid     = 1'b0;
    busy_valid       = '0;
    vop_retire_valid = 1'b0;
    fill_ready       = chance(50);
    fill_early_taken = chance(50);
    fwd_ready        = chance(50);
    fwd_rvalid       = 1'b0;
    m_arready        = chance(50);
    m_rvalid         = 1'b0;
    opq_free         = (OPQ_W + 1)'(OPQ_DEPTH);
  endtask

  // RESET SEQUENCE
  task automatic run_reset();
    rst_n = 1'b0;
    check_known = 1'b0;
    reset_models();
    for (int n = 0; n < RESET_CYCLES; n++) begin
      @(negedge clk);
      cycle++;
      drive_idle();
      #1;
      if (n > 0) check_quiet();
    end
    inject_alloc = 1'b1;
    inject_line  = random_line();
    cover_reset++;
  endtask

  function automatic bit idle();
    if (model_free_count() != MSHRS || expected_ar.size() != 0 || err_kind_queue.size() != 0) begin
      return 1'b0;
    end
    for (int k = 0; k < BUSY_SLOTS; k++) if (pass_valid[k]) return 1'b0;
    return !candidate_valid;
  endfunction

  task automatic run_cycles(input int count, input bit until_idle);
    for (int n = 0; n < count; n++) begin
      @(negedge clk);
      cycle++;
      rst_n = 1'b1;
      drive_inputs();
      #1;
      check_outputs();
      if (failed || cycle > CYCLE_LIMIT) return;
      if (until_idle && idle() && n > 10) return;
    end
    if (until_idle) fail("trackers did not drain");
  endtask

  // COVERAGE GOALS
  task automatic check_coverage();
    string missing;
    missing = "";
    if (cover_alloc < 500) missing = {missing, " allocations"};
    if (cover_attach < 200) missing = {missing, " attaches"};
    if (cover_check_alloc == 0) missing = {missing, " check-after-allocation"};
    if (cover_check_attach == 0) missing = {missing, " check-after-attach"};
    if (cover_check_finish == 0) missing = {missing, " check-after-free"};
    if (cover_list_full_attach == 0) missing = {missing, " full-list"};
    if (cover_claimed_attach == 0) missing = {missing, " attach-while-claimed"};
    if (cover_merge_hold == 0) missing = {missing, " merge-full-hold"};
    if (cover_set_hold == 0) missing = {missing, " set-full-hold"};
    if (cover_stream_hold == 0) missing = {missing, " stream-hold"};
    if (cover_wbq_fill < 20) missing = {missing, " WBQ-fills"};
    if (cover_resp_error == 0) missing = {missing, " response-errors"};
    if (cover_ruser == 0) missing = {missing, " RUSER-poison"};
    if (cover_late_retire == 0) missing = {missing, " retire-after-R"};
    if (cover_interleave == 0) missing = {missing, " R-interleave"};
    if (cover_busy_wait == 0) missing = {missing, " busy-set-wait"};
    if (cover_opq_wait == 0) missing = {missing, " op-queue-wait"};
    if (cover_fill_stall == 0) missing = {missing, " fill-stall"};
    if (cover_r_stall == 0) missing = {missing, " R-stall"};
    if (cover_reset < 2) missing = {missing, " reset-in-traffic"};
    if (cover_early_commit < 200) missing = {missing, " early-commits"};
    if (cover_early_refused == 0) missing = {missing, " early-refused"};
    if (cover_early_wrap == 0) missing = {missing, " early-WRAP"};
    if (cover_early_wbq == 0) missing = {missing, " early-from-WBQ"};
    if (cover_early_behind_read == 0) missing = {missing, " early-behind-read"};
    if (cover_early_behind_partial == 0) missing = {missing, " early-behind-partial"};
    if (cover_early_behind_full == 0) missing = {missing, " early-behind-full"};
    if (cover_early_error == 0) missing = {missing, " early-error"};
    if (cover_early_resp == 0) missing = {missing, " early-response-error"};
    if (cover_early_ruser == 0) missing = {missing, " early-RUSER-poison"};
    if (cover_early_interleave == 0) missing = {missing, " early-interleaved"};
    if (missing != "") fail({"coverage goals not reached:", missing});
  endtask

  // TEST SEQUENCE
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h9e37_79b9 ^ (seed * 32'h85eb_ca6b);
    if (rng_state == 0) rng_state = 1;
    failed                     = 1'b0;
    cycle                      = 0;
    opq_pushes                 = 0;
    cover_alloc                = 0;
    cover_attach               = 0;
    cover_claimed_attach       = 0;
    cover_list_full_attach     = 0;
    cover_merge_hold           = 0;
    cover_set_hold             = 0;
    cover_stream_hold          = 0;
    cover_wbq_fill             = 0;
    cover_resp_error           = 0;
    cover_ruser                = 0;
    cover_late_retire          = 0;
    cover_interleave           = 0;
    cover_busy_wait            = 0;
    cover_opq_wait             = 0;
    cover_fill_stall           = 0;
    cover_r_stall              = 0;
    cover_reset                = 0;
    cover_free                 = 0;
    cover_early_commit         = 0;
    cover_early_refused        = 0;
    cover_early_wrap           = 0;
    cover_early_wbq            = 0;
    cover_early_behind_read    = 0;
    cover_early_behind_partial = 0;
    cover_early_behind_full    = 0;
    cover_early_error          = 0;
    cover_early_resp           = 0;
    cover_early_ruser          = 0;
    cover_early_interleave     = 0;
    inject_alloc               = 1'b0;
    model_streaming            = -1;
    set_phase(PHASE_MIXED);
    drive_idle();
    check_line     = '0;
    cam_line       = '0;
    alloc          = '0;
    attach_idx     = '0;
    attach_req     = '0;
    busy_set       = '0;
    fwd_rdata      = '0;
    fwd_rpoison    = '0;
    m_rid          = '0;
    m_rdata        = '0;
    m_rresp        = '0;
    m_rlast        = 1'b0;
    m_ruser        = '0;
    wbq_landed     = '0;
    vop_retire_idx = '0;

    run_reset();
    set_phase(PHASE_MIXED);
    run_cycles(20000, 1'b0);
    if (!failed) begin
      set_phase(PHASE_FAST_MEMORY);
      run_cycles(20000, 1'b0);
    end
    if (!failed) begin
      set_phase(PHASE_HOT_SET);
      run_cycles(20000 + int'(random_below(2000)), 1'b0);
    end
    if (!failed) begin
      run_reset();
      set_phase(PHASE_AFTER_RESET);
      run_cycles(20000, 1'b0);
    end
    if (!failed) begin
      set_phase(PHASE_DRAIN);
      run_cycles(6000, 1'b1);
    end
    if (!failed && cycle > CYCLE_LIMIT) fail("cycle watchdog expired");
    if (!failed) check_coverage();

    $display("cml_mshr_tb seed %0d cycles %0d: alloc %0d attach %0d full-list %0d merge-hold %0d",
             seed, cycle, cover_alloc, cover_attach, cover_list_full_attach, cover_merge_hold);
    $display("  attach-while-claimed %0d", cover_claimed_attach);
    $display("  set-hold %0d stream-hold %0d wbq-fill %0d resp-error %0d ruser %0d late-retire %0d",
             cover_set_hold, cover_stream_hold, cover_wbq_fill, cover_resp_error, cover_ruser,
             cover_late_retire);
    $display("  interleave %0d busy-wait %0d opq-wait %0d fill-stall %0d r-stall %0d",
             cover_interleave, cover_busy_wait, cover_opq_wait, cover_fill_stall, cover_r_stall);
    $display("  resets %0d frees %0d", cover_reset, cover_free);
    $display("  early commits %0d refused %0d wrap %0d wbq %0d error %0d interleaved %0d",
             cover_early_commit, cover_early_refused, cover_early_wrap, cover_early_wbq,
             cover_early_error, cover_early_interleave);
    $display("  early response errors %0d RUSER poison %0d", cover_early_resp, cover_early_ruser);
    $display("  early behind read %0d partial %0d full %0d", cover_early_behind_read,
             cover_early_behind_partial, cover_early_behind_full);
    if (failed) begin
      $display("FAIL cml_mshr_tb: %s", fail_reason);
      $fatal(1, "FAIL cml_mshr_tb: %s", fail_reason);
    end
    $display("PASS cml_mshr_tb");
    clock_running = 1'b0;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
