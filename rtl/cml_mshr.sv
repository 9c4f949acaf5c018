// Miss trackers, waiting lists, line fills and completion.
module cml_mshr
  import cml_pkg::*;
#(
    parameter int unsigned TRACKERS = MSHRS
) (
    input logic i_clk,
    input logic i_rst_n,

    // ISSUE CHECK
    input  line_addr_t            i_check_line,
    output logic                  o_check_merge_full,
    output logic                  o_check_set_full,
    output logic       [MSHR_W:0] o_free_count,

    // LOOKUP AT T1
    input  line_addr_t            i_cam_line,
    output logic                  o_cam_hit,
    output mshr_idx_t             o_cam_idx,
    output way_t                  o_cam_way,
    output logic       [WAYS-1:0] o_resv_mask,

    // ALLOCATE AND ATTACH AT W
    output mshr_idx_t   o_alloc_idx,
    input  logic        i_alloc_valid,
    input  mshr_alloc_t i_alloc,
    input  logic        i_attach_valid,
    input  mshr_idx_t   i_attach_idx,
    input  mshr_req_t   i_attach_req,

    // PASSES IN FLIGHT AND OP QUEUE SPACE
    input logic [BUSY_SLOTS-1:0] i_busy_valid,
    input set_t [BUSY_SLOTS-1:0] i_busy_set,
    input logic [       OPQ_W:0] i_opq_free,

    // COMPLETION
    output logic     o_stream_valid,
    output set_t     o_stream_set,
    output logic     o_op_valid,
    output data_op_t o_op,
    output logic     o_id_release_valid,
    output axi_id_t  o_id_release_id,

    // VICTIM OP RETIRE
    input logic      i_vop_retire_valid,
    input mshr_idx_t i_vop_retire_idx,

    // FILL BEAT WRITES
    output logic       o_fill_valid,
    output fill_beat_t o_fill,
    input  logic       i_fill_ready,
    input  logic       i_fill_early_taken,

    // EARLY BURST COMMIT
    output logic      o_early_commit_valid,
    output mshr_idx_t o_early_commit_idx,

    // WBQ FORWARD
    input  logic         [WBQ_ENTRIES-1:0] i_wbq_landed,
    output logic                           o_fwd_valid,
    output wbq_idx_t                       o_fwd_idx,
    output logic                           o_fwd_beat,
    input  logic                           i_fwd_ready,
    input  logic                           i_fwd_rvalid,
    input  logic         [     BEAT_W-1:0] i_fwd_rdata,
    input  beat_poison_t                   i_fwd_rpoison,
    output logic                           o_unpin_valid,
    output wbq_idx_t                       o_unpin_idx,

    // AXI4 MASTER AR
    output logic              o_m_arvalid,
    input  logic              i_m_arready,
    output logic [M_ID_W-1:0] o_m_arid,
    output logic [ADDR_W-1:0] o_m_araddr,
    output logic [ LEN_W-1:0] o_m_arlen,
    output logic [       2:0] o_m_arsize,
    output logic [       1:0] o_m_arburst,

    // AXI4 MASTER R
    input  logic                          i_m_rvalid,
    output logic                          o_m_rready,
    input  logic         [    M_ID_W-1:0] i_m_rid,
    input  logic         [AXI_DATA_W-1:0] i_m_rdata,
    input  logic         [           1:0] i_m_rresp,
    input  logic                          i_m_rlast,
    input  beat_poison_t                  i_m_ruser,

    // ERRORS
    output err_event_t o_err
);

  // SIZES
  localparam int unsigned COUNT_W = $clog2(MSHR_REQS + 1);
  localparam int unsigned READ_INFO_W = ID_W + 2;  // ID, first beat, beat count
  localparam int unsigned WRITE_INFO_W = WDB_W + 1;
  localparam int unsigned INFO_W = (READ_INFO_W > WRITE_INFO_W) ? READ_INFO_W : WRITE_INFO_W;
  localparam int unsigned WAIT_W = INFO_W + 1;
  localparam int unsigned BUSY_W = $clog2(BUSY_SLOTS + 1);
  localparam int unsigned HELD_W = MSHR_W + 1 + WORDS_PER_BEAT + 2 + BEAT_W;
  localparam logic [LEN_W-1:0] FILL_LEN = LEN_W'(BEATS - 1);

  // Forward engine states
  localparam logic [1:0] FWD_IDLE = 2'd0;
  localparam logic [1:0] FWD_BEAT0 = 2'd1;
  localparam logic [1:0] FWD_BEAT1 = 2'd2;
  localparam logic [1:0] FWD_LAST = 2'd3;

  // A waiting request is stored in WAIT_W bits: reads keep their ID, first beat and beat count,
  // writes their WDB entry and full-line flag. A read that reaches an MSHR is a supported one, so
  // its AxLEN is 0 or 1 and is rebuilt from the beat count. Unused fields come back as zero.
  function automatic logic [WAIT_W-1:0] pack_request(input mshr_req_t request);
    logic [WAIT_W-1:0] stored;
    stored = '0;
    stored[WAIT_W-1] = request.is_write;
    if (request.is_write) stored[WRITE_INFO_W-1:0] = {request.wdb, request.full_line};
    else stored[READ_INFO_W-1:0] = {request.id, request.burst.first_beat, request.burst.two_beats};
    return stored;
  endfunction

  function automatic mshr_req_t unpack_request(input logic [WAIT_W-1:0] stored);
    mshr_req_t request;
    request = '0;
    request.is_write = stored[WAIT_W-1];
    if (request.is_write) {request.wdb, request.full_line} = stored[WRITE_INFO_W-1:0];
    else begin
      {request.id, request.burst.first_beat, request.burst.two_beats} = stored[READ_INFO_W-1:0];
      request.burst.len = LEN_W'(request.burst.two_beats);
    end
    return request;
  endfunction

  function automatic mshr_idx_t lowest_index(input logic [TRACKERS-1:0] vector);
    mshr_idx_t index;
    index = '0;
    for (int i = TRACKERS - 1; i >= 0; i--) begin
      if (vector[i]) index = mshr_idx_t'(i);
    end
    return index;
  endfunction

  // First requester above the last grant, wrapping round.
  function automatic mshr_idx_t round_robin(input logic [TRACKERS-1:0] request,
                                            input mshr_idx_t last);
    logic [TRACKERS-1:0] above;
    above = request & ({TRACKERS{1'b1}} << ({1'b0, last} + 1'b1));
    return (above != '0) ? lowest_index(above) : lowest_index(request);
  endfunction

  // ENTRY STATE
  logic [TRACKERS-1:0] valid_r;
  logic [TRACKERS-1:0] valid_nxt;
  logic [TRACKERS-1:0] vop_done_r;  // victim op of the allocation has retired
  logic [TRACKERS-1:0] vop_done_nxt;
  logic [TRACKERS-1:0] beat_written_r[BEATS];
  logic [TRACKERS-1:0] beat_written_nxt[BEATS];
  logic [TRACKERS-1:0] fwd_taken_r;  // WBQ forward started
  logic [TRACKERS-1:0] fwd_taken_nxt;
  logic [TRACKERS-1:0] early_r;  // first request is a read returned from the fill
  logic [TRACKERS-1:0] early_nxt;
  logic [TRACKERS-1:0] wrap_r;  // fill burst starts at beat 1
  line_addr_t line_r[TRACKERS];
  way_t way_r[TRACKERS];
  logic [TRACKERS-1:0] from_wbq_r;
  wbq_idx_t wbq_r[TRACKERS];
  logic [COUNT_W-1:0] count_r[TRACKERS];
  logic [WAIT_W-1:0] wait_list_r[TRACKERS][MSHR_REQS];
  logic [MSHR_W:0] free_count_r;
  logic [MSHR_W:0] free_count_nxt;

  // COMPLETION STATE
  logic stream_valid_r;
  logic stream_valid_nxt;
  mshr_idx_t stream_idx_r;
  mshr_idx_t stream_idx_nxt;
  set_t stream_set_r;
  set_t stream_set_nxt;
  logic [COUNT_W-1:0] stream_pos_r;
  logic [COUNT_W-1:0] stream_pos_nxt;
  mshr_idx_t stream_last_r;
  mshr_idx_t stream_last_nxt;
  logic [TRACKERS-1:0] stream_ready;
  logic stream_pick;
  mshr_idx_t stream_pick_idx;
  logic busy_match;
  logic [BUSY_W-1:0] busy_count;
  logic opq_space;
  mshr_req_t stream_req;

  // EVENTS OF THIS CYCLE
  mshr_idx_t alloc_idx;
  logic alloc_from_memory;
  logic fill_fire;
  mshr_idx_t fill_entry;
  logic fill_beat;
  logic fwd_pick;
  mshr_idx_t fwd_pick_idx;
  logic push;
  logic last_push;
  logic commit;
  logic finish;
  logic early_refused;

  // LINE AND SET COMPARES
  logic [TRACKERS-1:0] cam_set_match;
  logic [TRACKERS-1:0] cam_line_match;
  logic [TRACKERS-1:0] check_set_match;
  logic [TRACKERS-1:0] check_line_match;
  logic [TRACKERS-1:0] list_full;
  logic [WAYS-1:0] cam_way_mask;
  logic [WAYS-1:0] check_way_mask;
  way_t cam_way;

  always_comb begin
    cam_way_mask   = '0;
    check_way_mask = '0;
    cam_way        = '0;
    for (int e = 0; e < TRACKERS; e++) begin
      cam_set_match[e]    = valid_r[e] && (line_set(line_r[e]) == line_set(i_cam_line));
      cam_line_match[e]   = valid_r[e] && (line_r[e] == i_cam_line);
      check_set_match[e]  = valid_r[e] && (line_set(line_r[e]) == line_set(i_check_line));
      check_line_match[e] = valid_r[e] && (line_r[e] == i_check_line);
      list_full[e]        = (count_r[e] == COUNT_W'(MSHR_REQS));
      cam_way_mask        = cam_way_mask | ({WAYS{cam_set_match[e]}} & (WAYS'(1) << way_r[e]));
      check_way_mask      = check_way_mask | ({WAYS{check_set_match[e]}} & (WAYS'(1) << way_r[e]));
      cam_way             = cam_way | ({WAY_W{cam_line_match[e]}} & way_r[e]);
    end
  end

  assign o_cam_hit          = |cam_line_match;
  assign o_cam_idx          = lowest_index(cam_line_match);
  assign o_cam_way          = cam_way;
  assign o_resv_mask        = cam_way_mask;
  // ISSUE CHECK
  // The answer is registered, so it is the one for the line of the previous cycle against
  // the state of this cycle. The allocation, attach and finish of the compare cycle take
  // effect at its end, so they are folded in here exactly as the next state will hold them.
  logic [TRACKERS-1:0] check_kept_match;
  logic [TRACKERS-1:0] list_full_nxt;
  logic [    WAYS-1:0] check_way_mask_nxt;
  logic                check_merge_full_r;
  logic                check_set_full_r;

  always_comb begin
    check_way_mask_nxt = '0;
    for (int e = 0; e < TRACKERS; e++) begin
      check_kept_match[e] = check_line_match[e] && !(finish && stream_idx_r == mshr_idx_t'(e));
      list_full_nxt[e] = list_full[e] || (i_attach_valid && i_attach_idx == mshr_idx_t'(e)
          && count_r[e] == COUNT_W'(MSHR_REQS - 1));
      if (check_set_match[e] && !(finish && stream_idx_r == mshr_idx_t'(e))) begin
        check_way_mask_nxt = check_way_mask_nxt | (WAYS'(1) << way_r[e]);
      end
    end
    if (i_alloc_valid && line_set(i_alloc.line) == line_set(i_check_line)) begin
      check_way_mask_nxt = check_way_mask_nxt | (WAYS'(1) << i_alloc.way);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_merge_full_r <= 1'b0;
      check_set_full_r   <= 1'b0;
    end else begin
      check_merge_full_r <= |(check_kept_match & list_full_nxt);
      check_set_full_r   <= &check_way_mask_nxt;
    end
  end

  assign o_check_merge_full = check_merge_full_r;
  assign o_check_set_full   = check_set_full_r;

  // ALLOCATE
  assign alloc_idx          = lowest_index(~valid_r);
  assign o_alloc_idx        = alloc_idx;
  assign o_free_count       = free_count_r;
  assign alloc_from_memory  = i_alloc_valid && !i_alloc.from_wbq;

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      line_r[alloc_idx] <= i_alloc.line;
      way_r[alloc_idx] <= i_alloc.way;
      from_wbq_r[alloc_idx] <= i_alloc.from_wbq;
      wbq_r[alloc_idx] <= i_alloc.wbq;
      wrap_r[alloc_idx]         <= alloc_from_memory && !i_alloc.req.is_write &&
          i_alloc.req.burst.first_beat;
      count_r[alloc_idx] <= COUNT_W'(1);
      wait_list_r[alloc_idx][0] <= pack_request(i_alloc.req);
    end
    if (i_attach_valid) begin
      count_r[i_attach_idx] <= count_r[i_attach_idx] + 1'b1;
      wait_list_r[i_attach_idx][count_r[i_attach_idx]] <= pack_request(i_attach_req);
    end
  end

  // ENTRY CONTROL
  always_comb begin
    valid_nxt        = valid_r;
    vop_done_nxt     = vop_done_r;
    beat_written_nxt = beat_written_r;
    fwd_taken_nxt    = fwd_taken_r;
    early_nxt        = early_r;
    free_count_nxt   = free_count_r;

    if (i_alloc_valid) begin
      valid_nxt[alloc_idx]           = 1'b1;
      vop_done_nxt[alloc_idx]        = 1'b0;
      beat_written_nxt[0][alloc_idx] = 1'b0;
      beat_written_nxt[1][alloc_idx] = 1'b0;
      fwd_taken_nxt[alloc_idx]       = 1'b0;
      early_nxt[alloc_idx]           = !i_alloc.req.is_write;
      free_count_nxt                 = free_count_nxt - 1'b1;
    end
    if (early_refused) early_nxt[fill_entry] = 1'b0;
    if (i_vop_retire_valid) vop_done_nxt[i_vop_retire_idx] = 1'b1;
    if (fill_fire) beat_written_nxt[fill_beat][fill_entry] = 1'b1;
    if (fwd_pick) fwd_taken_nxt[fwd_pick_idx] = 1'b1;
    if (finish) begin
      valid_nxt[stream_idx_r] = 1'b0;
      early_nxt[stream_idx_r] = 1'b0;
      free_count_nxt          = free_count_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r           <= '0;
      vop_done_r        <= '0;
      beat_written_r[0] <= '0;
      beat_written_r[1] <= '0;
      fwd_taken_r       <= '0;
      early_r           <= '0;
      free_count_r      <= (MSHR_W + 1)'(TRACKERS);
    end else begin
      valid_r        <= valid_nxt;
      vop_done_r     <= vop_done_nxt;
      beat_written_r <= beat_written_nxt;
      fwd_taken_r    <= fwd_taken_nxt;
      early_r        <= early_nxt;
      free_count_r   <= free_count_nxt;
    end
  end

  // AR QUEUE
  // An allocation goes straight to the AR register when the queue is empty, so the AR is
  // valid in the cycle after W. The queue holds MSHR indices and can never overflow.
  logic                                arq_push;
  logic                                arq_pop;
  mshr_idx_t                           arq_head;
  logic                                arq_empty;
  logic                                arq_full;
  logic       [$clog2(TRACKERS+1)-1:0] arq_count;
  logic                                ar_load;
  logic                                ar_valid_r;
  logic                                ar_valid_nxt;
  mshr_idx_t                           ar_id_r;
  mshr_idx_t                           ar_id_nxt;
  line_addr_t                          ar_line_r;
  line_addr_t                          ar_line_nxt;
  logic                                ar_wrap_r;
  logic                                ar_wrap_nxt;

  assign ar_load  = !ar_valid_r || i_m_arready;
  assign arq_pop  = ar_load && !arq_empty;
  assign arq_push = alloc_from_memory && !(ar_load && arq_empty);

  cml_fifo #(
      .WIDTH(MSHR_W),
      .DEPTH(TRACKERS)
  ) u_ar_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (arq_push),
      .i_data (alloc_idx),
      .i_pop  (arq_pop),
      .o_data (arq_head),
      .o_empty(arq_empty),
      .o_full (arq_full),
      .o_count(arq_count)
  );

  always_comb begin
    ar_valid_nxt = ar_valid_r;
    ar_id_nxt    = ar_id_r;
    ar_line_nxt  = ar_line_r;
    ar_wrap_nxt  = ar_wrap_r;
    if (ar_load) begin
      ar_valid_nxt = !arq_empty || alloc_from_memory;
      if (!arq_empty) begin
        ar_id_nxt   = arq_head;
        ar_line_nxt = line_r[arq_head];
        ar_wrap_nxt = wrap_r[arq_head];
      end else begin
        ar_id_nxt   = alloc_idx;
        ar_line_nxt = i_alloc.line;
        ar_wrap_nxt = !i_alloc.req.is_write && i_alloc.req.burst.first_beat;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ar_valid_r <= 1'b0;
    else ar_valid_r <= ar_valid_nxt;
  end

  always_ff @(posedge i_clk) begin
    ar_id_r   <= ar_id_nxt;
    ar_line_r <= ar_line_nxt;
    ar_wrap_r <= ar_wrap_nxt;
  end

  assign o_m_arvalid = ar_valid_r;
  assign o_m_arid    = M_ID_W'(ar_id_r);
  // A read that starts at beat 1 gets that beat first from a WRAP burst.
  assign o_m_araddr  = {ar_line_r, ar_wrap_r, {(OFFSET_W - 1) {1'b0}}};
  assign o_m_arlen   = FILL_LEN;
  assign o_m_arsize  = AXI_SIZE_32B;
  assign o_m_arburst = ar_wrap_r ? BURST_WRAP : BURST_INCR;

  // FILL BEAT BUFFER
  // R beats and WBQ forward data share one two-beat buffer, which drives the fill port. The
  // head beat waits there for its victim op, so a late retire stalls every fill behind it.
  logic                      out_of_reset_r;
  logic         [       1:0] fwd_state_r;
  logic         [       1:0] fwd_state_nxt;
  mshr_idx_t                 fwd_entry_r;
  mshr_idx_t                 fwd_entry_nxt;
  wbq_idx_t                  fwd_wbq_r;
  wbq_idx_t                  fwd_wbq_nxt;
  logic                      fwd_rbeat_r;  // beat granted in the previous cycle
  logic                      fwd_rbeat_nxt;
  mshr_idx_t                 fwd_last_r;
  mshr_idx_t                 fwd_last_nxt;
  logic                      r_accept;
  logic                      r_resp_error;
  logic                      r_beat;
  logic                      held_in_valid;
  logic         [HELD_W-1:0] held_in;
  logic                      held_ready;
  logic                      held_valid;
  logic         [HELD_W-1:0] held;
  mshr_idx_t                 held_entry;
  logic                      held_beat;
  beat_poison_t              held_poison;
  logic                      held_resp_error;
  logic                      held_ruser_error;
  logic         [BEAT_W-1:0] held_data;
  logic                      held_may_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_of_reset_r <= 1'b0;
    else out_of_reset_r <= 1'b1;
  end

  assign o_m_rready   = out_of_reset_r && held_ready && (fwd_state_r == FWD_IDLE);
  assign r_accept     = i_m_rvalid && o_m_rready;
  assign r_resp_error = (i_m_rresp != RESP_OKAY);
  assign r_beat       = i_m_rlast ^ wrap_r[MSHR_W'(i_m_rid)];

  // A forward beat arrives only while R is stalled, so the two never meet.
  always_comb begin
    held_in_valid = r_accept || i_fwd_rvalid;
    if (i_fwd_rvalid) begin
      held_in = {fwd_entry_r, fwd_rbeat_r, i_fwd_rpoison, 1'b0, 1'b0, i_fwd_rdata};
    end else begin
      held_in = {
        MSHR_W'(i_m_rid),
        r_beat,
        i_m_ruser | {WORDS_PER_BEAT{r_resp_error}},
        r_resp_error,
        |i_m_ruser,
        i_m_rdata
      };
    end
  end

  cml_skid #(
      .WIDTH(HELD_W)
  ) u_fill_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(held_in_valid),
      .o_ready(held_ready),
      .i_data (held_in),
      .o_valid(held_valid),
      .i_ready(held_may_write && i_fill_ready),
      .o_data (held)
  );

  assign {held_entry, held_beat, held_poison, held_resp_error, held_ruser_error, held_data} = held;

  assign held_may_write = vop_done_r[held_entry];
  assign o_fill_valid = held_valid && held_may_write;
  assign o_fill.set = line_set(line_r[held_entry]);
  assign o_fill.way = way_r[held_entry];
  assign o_fill.beat = held_beat;
  assign o_fill.data = held_data;
  assign o_fill.poison = held_poison;
  assign fill_fire = o_fill_valid && i_fill_ready;

  // EARLY BEATS
  // A beat of the first read goes to R as well. When the data unit has no place for the
  // read's first beat, the read is replayed from the array like a waiting one.
  mshr_req_t first_req;

  assign first_req = unpack_request(wait_list_r[held_entry][0]);
  assign o_fill.early.valid = early_r[held_entry] &&
      (held_beat == first_req.burst.first_beat || first_req.burst.two_beats);
  assign o_fill.early.mshr = held_entry;
  assign o_fill.early.id = first_req.id;
  assign o_fill.early.first_beat = first_req.burst.first_beat;
  assign o_fill.early.two_beats = first_req.burst.two_beats;
  assign early_refused = fill_fire && o_fill.early.valid && !i_fill_early_taken;

  logic unused_first_req;
  assign unused_first_req = ^{first_req.is_write, first_req.wdb, first_req.full_line};
  assign fill_entry = held_entry;
  assign fill_beat = held_beat;

  // FILL ERRORS
  logic       err_valid_r;
  err_kind_e  err_kind_r;
  line_addr_t err_line_r;
  way_t       err_way_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) err_valid_r <= 1'b0;
    else err_valid_r <= fill_fire && (held_resp_error || held_ruser_error);
  end

  always_ff @(posedge i_clk) begin
    err_kind_r <= held_resp_error ? ERR_FILL_RESP : ERR_FILL_POISON;
    err_line_r <= line_r[held_entry];
    err_way_r  <= way_r[held_entry];
  end

  always_comb begin
    o_err       = '0;
    o_err.valid = err_valid_r;
    o_err.kind  = err_kind_r;
    o_err.line  = err_line_r;
    o_err.way   = err_way_r;
  end

  // WBQ FORWARD
  // One WBQ fill at a time. R is stalled from the cycle after the pick, and the first beat is
  // requested only once the buffer is empty, so both returning beats have room.
  logic     [TRACKERS-1:0] fwd_eligible;
  logic                    unpin_valid_r;
  wbq_idx_t                unpin_idx_r;

  always_comb begin
    for (int e = 0; e < TRACKERS; e++) begin
      fwd_eligible[e] = valid_r[e] && from_wbq_r[e] && vop_done_r[e] && !fwd_taken_r[e] &&
          i_wbq_landed[wbq_r[e]];
    end
  end

  assign fwd_pick     = (fwd_state_r == FWD_IDLE) && (fwd_eligible != '0);
  assign fwd_pick_idx = round_robin(fwd_eligible, fwd_last_r);

  assign o_fwd_valid  = ((fwd_state_r == FWD_BEAT0) && !held_valid) || (fwd_state_r == FWD_BEAT1);
  assign o_fwd_idx    = fwd_wbq_r;
  assign o_fwd_beat   = (fwd_state_r == FWD_BEAT1);

  always_comb begin
    fwd_state_nxt = fwd_state_r;
    fwd_entry_nxt = fwd_entry_r;
    fwd_wbq_nxt   = fwd_wbq_r;
    fwd_last_nxt  = fwd_last_r;
    fwd_rbeat_nxt = o_fwd_beat;
    unique case (fwd_state_r)
      FWD_IDLE: begin
        if (fwd_pick) begin
          fwd_state_nxt = FWD_BEAT0;
          fwd_entry_nxt = fwd_pick_idx;
          fwd_wbq_nxt   = wbq_r[fwd_pick_idx];
          fwd_last_nxt  = fwd_pick_idx;
        end
      end
      FWD_BEAT0: if (o_fwd_valid && i_fwd_ready) fwd_state_nxt = FWD_BEAT1;
      FWD_BEAT1: if (i_fwd_ready) fwd_state_nxt = FWD_LAST;
      FWD_LAST:  if (i_fwd_rvalid) fwd_state_nxt = FWD_IDLE;
      default:   fwd_state_nxt = FWD_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_state_r   <= FWD_IDLE;
      fwd_last_r    <= '0;
      unpin_valid_r <= 1'b0;
    end else begin
      fwd_state_r   <= fwd_state_nxt;
      fwd_last_r    <= fwd_last_nxt;
      unpin_valid_r <= (fwd_state_r == FWD_LAST) && i_fwd_rvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    fwd_entry_r <= fwd_entry_nxt;
    fwd_wbq_r   <= fwd_wbq_nxt;
    fwd_rbeat_r <= fwd_rbeat_nxt;
    unpin_idx_r <= fwd_wbq_r;
  end

  assign o_unpin_valid = unpin_valid_r;
  assign o_unpin_idx   = unpin_idx_r;

  // COMPLETION
  // The set is claimed one cycle before the first push can go, so a pass that issued in the
  // claim cycle shows up in i_busy_set before the list is read.

  always_comb begin
    busy_match = 1'b0;
    busy_count = '0;
    for (int k = 0; k < BUSY_SLOTS; k++) begin
      busy_match = busy_match || (i_busy_valid[k] && (i_busy_set[k] == stream_set_r));
      busy_count = busy_count + BUSY_W'(i_busy_valid[k]);
    end
  end

  assign opq_space = (i_opq_free >= (OPQ_W + 1)'({busy_count, 1'b1}));

  always_comb begin
    for (int e = 0; e < TRACKERS; e++) begin
      stream_ready[e] = valid_r[e] && beat_written_r[0][e] && beat_written_r[1][e] &&
          !(stream_valid_r && (stream_idx_r == mshr_idx_t'(e)));
    end
  end

  // An early read is committed to R after every other waiting request has been pushed, in the
  // step that frees the tracker. Its ID hold is released in that step.
  logic ops_left;

  assign ops_left        = (stream_pos_r != count_r[stream_idx_r]);
  assign stream_req      = unpack_request(wait_list_r[stream_idx_r][ops_left?stream_pos_r : '0]);
  assign push            = stream_valid_r && !busy_match && opq_space && ops_left;
  assign last_push       = push && (stream_pos_r + 1'b1 == count_r[stream_idx_r]);
  assign commit          = stream_valid_r && !busy_match && !ops_left;
  assign finish          = (last_push && !early_r[stream_idx_r]) || commit;
  assign stream_pick     = (stream_ready != '0) && (!stream_valid_r || finish);
  assign stream_pick_idx = round_robin(stream_ready, stream_last_r);

  always_comb begin
    stream_valid_nxt = stream_valid_r;
    stream_idx_nxt   = stream_idx_r;
    stream_set_nxt   = stream_set_r;
    stream_pos_nxt   = stream_pos_r;
    stream_last_nxt  = stream_last_r;
    if (stream_pick) begin
      stream_valid_nxt = 1'b1;
      stream_idx_nxt   = stream_pick_idx;
      stream_set_nxt   = line_set(line_r[stream_pick_idx]);
      stream_pos_nxt   = COUNT_W'(early_r[stream_pick_idx]);
      stream_last_nxt  = stream_pick_idx;
    end else if (finish) begin
      stream_valid_nxt = 1'b0;
    end else if (push) begin
      stream_pos_nxt = stream_pos_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_valid_r <= 1'b0;
      stream_last_r  <= '0;
    end else begin
      stream_valid_r <= stream_valid_nxt;
      stream_last_r  <= stream_last_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    stream_idx_r <= stream_idx_nxt;
    stream_set_r <= stream_set_nxt;
    stream_pos_r <= stream_pos_nxt;
  end

  assign o_stream_valid = stream_valid_r;
  assign o_stream_set   = stream_set_r;

  always_comb begin
    o_op       = '0;
    o_op.kind  = !stream_req.is_write ? OP_READ : (stream_req.full_line ? OP_WRITE : OP_RMW);
    o_op.set   = stream_set_r;
    o_op.way   = way_r[stream_idx_r];
    o_op.id    = stream_req.id;
    o_op.burst = stream_req.burst;
    o_op.wdb   = stream_req.wdb;
  end

  assign o_op_valid           = push;
  assign o_id_release_valid   = (push && !stream_req.is_write) || commit;
  assign o_id_release_id      = stream_req.id;

  assign o_early_commit_valid = commit;
  assign o_early_commit_idx   = stream_idx_r;

  // Queue status is not needed beyond the push and pop handshakes.
  logic unused_queue_status;
  assign unused_queue_status = ^{arq_full, arq_count};

  // ASSERTIONS
`ifndef SYNTHESIS
  // Cycles one completion may take: a long pass on the claimed set can still be in flight for
  // five cycles, then the tracker pushes at most MSHR_REQS ops. Round robin puts at most
  // TRACKERS - 1 completions ahead of a filled tracker.
  localparam int unsigned LONG_PASS_W = 5;
  localparam int unsigned STREAM_BOUND = LONG_PASS_W + MSHR_REQS;
  localparam int unsigned FREE_BOUND = TRACKERS * STREAM_BOUND;
  localparam int unsigned BOUND_W = $clog2(FREE_BOUND + 2);
  localparam int unsigned OPQ_ROOM = 2 * BUSY_SLOTS + 1;

  logic [TRACKERS-1:0] alloc_line_match;
  logic [TRACKERS-1:0] alloc_way_match;
  logic line_shared;
  logic count_bad;
  logic attach_room;
  logic stream_line_set;
  logic op_set_busy;
  logic [MSHR_W-1:0] r_entry;
  logic opq_room;
  logic [TRACKERS-1:0] unpinned_r;
  logic [TRACKERS-1:0] retired_r;  // victim op retire seen since the allocation
  logic [TRACKERS-1:0] early_placed_r;  // an early beat of the first read has a place
  logic [TRACKERS-1:0] ar_done_r;
  logic [1:0] r_beats_r[TRACKERS];
  logic ar_bad;
  logic [1:0] fwd_beats_r[TRACKERS];
  logic entry_bad;
  logic queue_bad;
  logic fill_bad;
  logic r_bad;
  logic [BOUND_W-1:0] wait_r[TRACKERS];
  logic late;
  logic stream_bad;
  logic budget_bad;
  logic early_bad;
  logic unused_first_stored;
  logic [3:0] stream_age_r;  // counted cycles since the pick
  logic [2:0] stream_real_r;  // cycles since the pick, up to LONG_PASS_W
  logic ar_hold_r;
  logic [M_ID_W-1:0] ar_id_held_r;
  logic [ADDR_W-1:0] ar_addr_held_r;
  logic fill_hold_r;
  fill_beat_t fill_held_r;
  logic fwd_hold_r;
  wbq_idx_t fwd_idx_held_r;
  logic fwd_beat_held_r;
  logic fwd_grant_r;


  // One waiting-list slot, a tracker and a position, is followed from each arrival until its op
  // is pushed. The slot registers are kept out of reset on purpose, so a proof covers every slot
  // and each simulation run follows a random one.
  mshr_idx_t follow_entry_r;
  logic [COUNT_W-1:0] follow_pos_r;
  logic follow_valid_r;
  mshr_req_t follow_req_r;
  logic arrival;
  logic follow_start;
  logic follow_push;
  logic follow_bad;

  assign r_entry  = MSHR_W'(i_m_rid);
  assign opq_room = 32'(i_opq_free) >= OPQ_ROOM;

  always_comb begin
    logic      [COUNT_W-1:0] arrival_pos;
    mshr_idx_t               arrival_entry;
    logic      [ WAIT_W-1:0] follow_stored;

    arrival       = i_alloc_valid || i_attach_valid;
    follow_stored = pack_request(follow_req_r);
    arrival_entry = i_alloc_valid ? alloc_idx : i_attach_idx;
    arrival_pos   = '0;
    follow_bad    = 1'b0;
    for (int e = 0; e < TRACKERS; e++) begin
      if (i_attach_valid && i_attach_idx == mshr_idx_t'(e)) arrival_pos = count_r[e];
      if (follow_entry_r == mshr_idx_t'(e)) begin
        if (follow_valid_r != (valid_r[e] && follow_pos_r < count_r[e] && !(stream_valid_r &&
            stream_idx_r == follow_entry_r && stream_pos_r > follow_pos_r &&
            !(early_r[e] && follow_pos_r == '0)))) begin
          follow_bad = 1'b1;
        end
        for (int k = 0; k < MSHR_REQS; k++) begin
          if (follow_valid_r && follow_pos_r == COUNT_W'(k)) begin
            if (wait_list_r[e][k] != follow_stored) follow_bad = 1'b1;
          end
        end
      end
    end
    follow_start = arrival && arrival_entry == follow_entry_r && arrival_pos == follow_pos_r;
    follow_push  = (push && stream_idx_r == follow_entry_r && stream_pos_r == follow_pos_r) ||
        (commit && stream_idx_r == follow_entry_r && follow_pos_r == '0);
    if (follow_start && follow_valid_r) follow_bad = 1'b1;
    if (follow_valid_r && !follow_req_r.is_write &&
        follow_req_r.burst.len != LEN_W'(follow_req_r.burst.two_beats)) begin
      follow_bad = 1'b1;
    end

    // The op of the followed request carries what arrived, in its place in the list
    if (follow_push) begin
      if (!follow_valid_r || o_id_release_valid == follow_req_r.is_write) follow_bad = 1'b1;
      if (commit) begin
        if (follow_req_r.is_write || o_id_release_id != follow_req_r.id) follow_bad = 1'b1;
      end else if (follow_req_r.is_write) begin
        if (o_op.kind != (follow_req_r.full_line ? OP_WRITE : OP_RMW) ||
            o_op.wdb != follow_req_r.wdb) begin
          follow_bad = 1'b1;
        end
      end else if (o_op.kind != OP_READ || o_op.id != follow_req_r.id ||
                   o_op.burst.first_beat != follow_req_r.burst.first_beat ||
                   o_op.burst.two_beats != follow_req_r.burst.two_beats ||
                   o_op.burst.len != follow_req_r.burst.len) begin
        follow_bad = 1'b1;
      end
    end
  end

  always_comb begin
    int ahead;
    int remaining;

    op_set_busy = 1'b0;
    for (int k = 0; k < BUSY_SLOTS; k++) begin
      op_set_busy = op_set_busy || (i_busy_valid[k] && (i_busy_set[k] == o_op.set));
    end
    line_shared     = 1'b0;
    count_bad       = 1'b0;
    late            = 1'b0;
    ahead           = 0;
    remaining       = 0;
    stream_bad      = 32'(stream_last_r) >= TRACKERS || 32'(stream_real_r) > LONG_PASS_W;
    budget_bad      = 1'b0;
    attach_room     = 1'b0;
    stream_line_set = 1'b0;
    ar_bad          = o_m_arvalid && i_m_arready && (32'(o_m_arid) >= TRACKERS);
    r_bad           = r_accept && (32'(i_m_rid) >= TRACKERS);
    for (int e = 0; e < TRACKERS; e++) begin
      alloc_line_match[e] = valid_r[e] && (line_r[e] == i_alloc.line);
      alloc_way_match[e] = valid_r[e] && (line_set(line_r[e]) == line_set(i_alloc.line)) &&
          (way_r[e] == i_alloc.way);
      for (int f = e + 1; f < TRACKERS; f++) begin
        if (valid_r[e] && valid_r[f] && line_r[e] == line_r[f]) line_shared = 1'b1;
      end
      if (valid_r[e] && (count_r[e] == '0 || 32'(count_r[e]) > MSHR_REQS)) count_bad = 1'b1;
      // A filled tracker's wait plus the most that its completion can still take, with every
      // tracker between the last pick and this one completing first, stays within the bound
      if (valid_r[e] && beat_written_r[0][e] && beat_written_r[1][e]) begin
        ahead = e - int'(stream_last_r) - 1;
        if (ahead < 0) ahead = ahead + TRACKERS;
        if (stream_valid_r && stream_idx_r == mshr_idx_t'(e)) begin
          remaining = STREAM_BOUND - int'(stream_age_r);
        end else begin
          remaining = (stream_valid_r ? STREAM_BOUND - int'(stream_age_r) : 0) +
              STREAM_BOUND * ahead + STREAM_BOUND;
        end
        if (32'(wait_r[e]) > FREE_BOUND) late = 1'b1;
        if (int'(wait_r[e]) + remaining > FREE_BOUND) budget_bad = 1'b1;
      end
      if (stream_valid_r && stream_idx_r == mshr_idx_t'(e)) begin
        if (32'(stream_age_r) >= STREAM_BOUND || stream_pos_r > count_r[e] ||
            (stream_pos_r == count_r[e] && !early_r[e]) || (early_r[e] && stream_pos_r == '0) ||
            stream_last_r != stream_idx_r ||
            32'(stream_age_r) + 32'(early_r[e]) > 32'(stream_pos_r) + 32'(stream_real_r)) begin
          stream_bad = 1'b1;
        end
      end
      if (i_attach_idx == mshr_idx_t'(e)) begin
        attach_room = valid_r[e] && 32'(count_r[e]) < MSHR_REQS;
      end
      if (stream_idx_r == mshr_idx_t'(e)) stream_line_set = stream_set_r == line_set(line_r[e]);

      // One AR per fill from memory, then its two beats in order
      if (o_m_arvalid && i_m_arready && o_m_arid == M_ID_W'(e)) begin
        if (!(valid_r[e] && !from_wbq_r[e] && !ar_done_r[e] &&
              o_m_araddr == {line_r[e], wrap_r[e], (OFFSET_W - 1)'(0)} &&
              o_m_arburst == (wrap_r[e] ? BURST_WRAP : BURST_INCR))) begin
          ar_bad = 1'b1;
        end
      end
      if (r_accept && i_m_rid == M_ID_W'(e)) begin
        if (!(valid_r[e] && ar_done_r[e] && r_beats_r[e] != 2'd2 && i_m_rlast == r_beats_r[e][0]))
          r_bad = 1'b1;
      end
    end
  end

  // Early and WRAP flags follow the first request
  always_comb begin
    mshr_req_t first_stored;
    early_bad = 1'b0;
    for (int e = 0; e < TRACKERS; e++) begin
      first_stored = unpack_request(wait_list_r[e][0]);
      if (valid_r[e] && ((early_r[e] && first_stored.is_write) || (wrap_r[e] &&
          (from_wbq_r[e] || first_stored.is_write || !first_stored.burst.first_beat)))) begin
        early_bad = 1'b1;
      end

      // A beat of the read that was written while the flag stayed set found a place
      if (valid_r[e] && early_r[e] && !early_placed_r[e] &&
          (beat_written_r[first_stored.burst.first_beat][e] ||
           (first_stored.burst.two_beats && beat_written_r[!first_stored.burst.first_beat][e]))) begin
        early_bad = 1'b1;
      end
    end
    unused_first_stored = ^{first_stored.id, first_stored.wdb, first_stored.full_line};
  end

  // Entry state against the ports, the AR queue and the fill path
  always_comb begin
    mshr_idx_t                slot_entry;
    logic      [  HELD_W-1:0] word;
    logic                     used;
    logic      [         1:0] delivered;
    logic      [         1:0] written;
    logic      [         1:0] held_count  [TRACKERS];
    logic      [         1:0] fwd_pending;
    logic      [    MSHR_W:0] waiting_ar;
    logic      [TRACKERS-1:0] seen;
    int                       pointer;

    entry_bad   = 1'b0;
    queue_bad   = 1'b0;
    fill_bad    = 1'b0;
    waiting_ar  = '0;
    fwd_pending = 2'(fwd_grant_r) + 2'(fwd_state_r == FWD_BEAT1);
    for (int e = 0; e < TRACKERS; e++) held_count[e] = '0;

    // Beats in the fill buffer, main register first
    for (int k = 0; k < 2; k++) begin
      used = (k == 0) ? u_fill_buffer.main_valid_r : u_fill_buffer.spare_valid_r;
      word = (k == 0) ? u_fill_buffer.main_data_r : u_fill_buffer.spare_data_r;
      slot_entry = word[HELD_W-1-:MSHR_W];
      if (used) begin
        for (int e = 0; e < TRACKERS; e++) begin
          if (slot_entry == mshr_idx_t'(e)) begin
            if (word[HELD_W-1-MSHR_W] != (wrap_r[e] ^ (beat_written_r[0][e] ||
                beat_written_r[1][e] || held_count[e] != '0))) begin
              fill_bad = 1'b1;
            end
            held_count[e] = held_count[e] + 1'b1;
          end
        end
        if (32'(slot_entry) >= TRACKERS) fill_bad = 1'b1;
      end
    end
    if (fwd_state_r != FWD_IDLE && fwd_state_r != FWD_BEAT0 &&
        32'(u_fill_buffer.main_valid_r) + 32'(u_fill_buffer.spare_valid_r) + 32'(fwd_pending) > 2) begin
      fill_bad = 1'b1;
    end
    if (fwd_grant_r && !(fwd_state_r == FWD_BEAT1 || fwd_state_r == FWD_LAST)) fill_bad = 1'b1;
    if (fwd_grant_r && fwd_rbeat_r != (fwd_state_r == FWD_LAST)) fill_bad = 1'b1;

    for (int e = 0; e < TRACKERS; e++) begin
      delivered = from_wbq_r[e] ? fwd_beats_r[e] : r_beats_r[e];
      written   = 2'(beat_written_r[0][e]) + 2'(beat_written_r[1][e]);
      if (valid_r[e]) begin
        if (vop_done_r[e] != retired_r[e] || (written != '0 && !vop_done_r[e]) ||
            (beat_written_r[!wrap_r[e]][e] && !beat_written_r[wrap_r[e]][e]) ||
            delivered > 2'd2 ||
            delivered != written + held_count[e] || (from_wbq_r[e] && (ar_done_r[e] ||
            r_beats_r[e] != '0)) || (!from_wbq_r[e] && (fwd_taken_r[e] || fwd_beats_r[e] != '0)) ||
            (r_beats_r[e] != '0 && !ar_done_r[e]) || (unpinned_r[e] && !fwd_taken_r[e]) ||
            (!fwd_taken_r[e] && fwd_beats_r[e] != '0) ||
            (from_wbq_r[e] && beat_written_r[1][e] && !unpinned_r[e])) begin
          entry_bad = 1'b1;
        end

        // Forward progress of the tracker that the engine serves
        if (fwd_state_r != FWD_IDLE && fwd_entry_r == mshr_idx_t'(e)) begin
          if (!from_wbq_r[e] || !fwd_taken_r[e] || unpinned_r[e] || (fwd_state_r == FWD_BEAT0 &&
              (fwd_beats_r[e] != '0 || fwd_grant_r)) || (fwd_state_r == FWD_BEAT1 &&
              fwd_beats_r[e] + 2'(fwd_grant_r) != 2'd1) || (fwd_state_r == FWD_LAST &&
              (fwd_beats_r[e] != 2'd1 || !fwd_grant_r))) begin
            entry_bad = 1'b1;
          end
        end else if (fwd_taken_r[e] && !unpinned_r[e]) begin
          if (fwd_beats_r[e] != 2'd2 || !(unpin_valid_r && fwd_entry_r == mshr_idx_t'(e))) begin
            entry_bad = 1'b1;
          end
        end else if (fwd_taken_r[e] && fwd_beats_r[e] != 2'd2) begin
          entry_bad = 1'b1;
        end
        if (!from_wbq_r[e] && !ar_done_r[e]) waiting_ar = waiting_ar + 1'b1;
        if (ar_valid_r && ar_id_r == mshr_idx_t'(e) && (ar_line_r != line_r[e] ||
                                                         ar_wrap_r != wrap_r[e])) begin
          queue_bad = 1'b1;
        end
      end else if (held_count[e] != '0 || early_r[e]) begin
        entry_bad = 1'b1;
      end
    end
    if (fwd_state_r != FWD_IDLE && (32'(fwd_entry_r) >= TRACKERS || !valid_r[fwd_entry_r])) begin
      entry_bad = 1'b1;
    end
    if (unpin_valid_r && (32'(fwd_entry_r) >= TRACKERS || !valid_r[fwd_entry_r] ||
                          fwd_state_r != FWD_IDLE && fwd_state_r != FWD_BEAT0)) begin
      entry_bad = 1'b1;
    end

    // AR queue and register: every tracker that waits for its AR, each once
    if (32'(waiting_ar) != 32'(arq_count) + 32'(ar_valid_r)) queue_bad = 1'b1;
    if (ar_valid_r && (32'(ar_id_r) >= TRACKERS || !valid_r[ar_id_r] || from_wbq_r[ar_id_r] ||
                       ar_done_r[ar_id_r])) begin
      queue_bad = 1'b1;
    end
    seen = '0;
    for (int k = 0; k < TRACKERS; k++) begin
      pointer = int'(u_ar_queue.head_r) + k;
      if (pointer >= TRACKERS) pointer = pointer - TRACKERS;
      slot_entry = '0;
      for (int p = 0; p < TRACKERS; p++) begin
        if (pointer == p) slot_entry = u_ar_queue.storage[p];
      end
      if (32'(arq_count) > k) begin
        if (32'(slot_entry) >= TRACKERS || !valid_r[slot_entry] || from_wbq_r[slot_entry] ||
            ar_done_r[slot_entry] || (ar_valid_r && ar_id_r == slot_entry)) begin
          queue_bad = 1'b1;
        end
        for (int e = 0; e < TRACKERS; e++) begin
          if (slot_entry == mshr_idx_t'(e)) begin
            if (seen[e]) queue_bad = 1'b1;
            seen[e] = 1'b1;
          end
        end
      end
    end
  end

  // Shadow state and history
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unpinned_r <= '0;
      retired_r <= '0;
      early_placed_r <= '0;
      ar_done_r <= '0;
      ar_hold_r <= 1'b0;
      fill_hold_r <= 1'b0;
      fwd_hold_r <= 1'b0;
      fwd_grant_r <= 1'b0;
      for (int e = 0; e < TRACKERS; e++) wait_r[e] <= '0;
      stream_age_r  <= '0;
      stream_real_r <= '0;
    end else begin
      if (stream_pick) begin
        stream_age_r  <= '0;
        stream_real_r <= '0;
      end else if (stream_valid_r) begin
        if (opq_room && 32'(stream_age_r) < STREAM_BOUND) stream_age_r <= stream_age_r + 1'b1;
        if (32'(stream_real_r) < LONG_PASS_W) stream_real_r <= stream_real_r + 1'b1;
      end

      if (i_alloc_valid) begin
        unpinned_r[alloc_idx] <= 1'b0;
        early_placed_r[alloc_idx] <= 1'b0;
        retired_r[alloc_idx] <= 1'b0;
        ar_done_r[alloc_idx] <= 1'b0;
        r_beats_r[alloc_idx] <= '0;
        fwd_beats_r[alloc_idx] <= '0;
      end
      if (o_m_arvalid && i_m_arready) ar_done_r[o_m_arid] <= 1'b1;
      if (r_accept) r_beats_r[r_entry] <= r_beats_r[r_entry] + 1'b1;
      if (i_fwd_rvalid) fwd_beats_r[fwd_entry_r] <= fwd_beats_r[fwd_entry_r] + 1'b1;
      if (o_unpin_valid) unpinned_r[fwd_entry_r] <= 1'b1;
      if (i_vop_retire_valid) retired_r[i_vop_retire_idx] <= 1'b1;
      if (fill_fire && o_fill.early.valid && i_fill_early_taken) early_placed_r[fill_entry] <= 1'b1;
      ar_hold_r   <= o_m_arvalid && !i_m_arready;
      fill_hold_r <= o_fill_valid && !i_fill_ready;
      fwd_hold_r  <= o_fwd_valid && !i_fwd_ready;
      fwd_grant_r <= o_fwd_valid && i_fwd_ready;

      // Cycles since both beats were written, not counting cycles when the op queue is short
      for (int e = 0; e < TRACKERS; e++) begin
        if (!(valid_r[e] && beat_written_r[0][e] && beat_written_r[1][e])) wait_r[e] <= '0;
        else if (opq_room && 32'(wait_r[e]) <= FREE_BOUND) wait_r[e] <= wait_r[e] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    follow_entry_r <= follow_entry_r;
    follow_pos_r   <= follow_pos_r;
    if (!i_rst_n) follow_valid_r <= 1'b0;
    else if (follow_start) follow_valid_r <= 1'b1;
    else if (follow_push) follow_valid_r <= 1'b0;
    if (follow_start) follow_req_r <= i_alloc_valid ? i_alloc.req : i_attach_req;
  end

  always_ff @(posedge i_clk) begin
    ar_id_held_r    <= o_m_arid;
    ar_addr_held_r  <= o_m_araddr;
    fill_held_r     <= o_fill;
    fwd_idx_held_r  <= o_fwd_idx;
    fwd_beat_held_r <= o_fwd_beat;
  end

  // Ownership of lines and entries
  a_one_tracker_per_line :
  assert property (@(posedge i_clk) !i_rst_n || !line_shared);
  a_cam_one_entry :
  assert property (@(posedge i_clk) !i_rst_n || (cam_line_match & (cam_line_match - 1'b1)) == '0);
  a_check_one_entry :
  assert property (@(posedge i_clk)
    !i_rst_n || (check_line_match & (check_line_match - 1'b1)) == '0);

  // The registered check answer against the old combinational one
  line_addr_t check_line_last_r;
  logic       check_line_known_r;

  always_ff @(posedge i_clk) begin
    check_line_last_r <= i_check_line;
    check_line_known_r <= i_rst_n;
  end

  a_check_answer :
  assert property (@(posedge i_clk)
    !i_rst_n || !check_line_known_r || check_line_last_r != i_check_line
      || o_check_merge_full == |(check_line_match & list_full)
        && o_check_set_full == &check_way_mask);
  a_alloc_new_line :
  assert property (@(posedge i_clk) !i_rst_n || !i_alloc_valid || alloc_line_match == '0);
  a_alloc_free_way :
  assert property (@(posedge i_clk) !i_rst_n || !i_alloc_valid || alloc_way_match == '0);
  a_alloc_free_entry :
  assert property (@(posedge i_clk)
    !i_rst_n || !i_alloc_valid || (free_count_r != '0 && !valid_r[alloc_idx]));
  a_free_count :
  assert property (@(posedge i_clk) !i_rst_n || 32'(free_count_r) == TRACKERS - $countones(
      valid_r
  ));

  // Waiting lists
  a_alloc_or_attach :
  assert property (@(posedge i_clk) !i_rst_n || !(i_alloc_valid && i_attach_valid));
  a_attach_live_entry :
  assert property (@(posedge i_clk) !i_rst_n || !i_attach_valid || attach_room);
  a_list_count :
  assert property (@(posedge i_clk) !i_rst_n || !count_bad);
  a_attach_before_stream :
  assert property (@(posedge i_clk)
    !i_rst_n || !(i_attach_valid && stream_valid_r && i_attach_idx == stream_idx_r) ||
    busy_match);
  a_alloc_read_len :
  assert property (@(posedge i_clk)
    !i_rst_n || !i_alloc_valid || i_alloc.req.is_write ||
    i_alloc.req.burst.len == LEN_W'(i_alloc.req.burst.two_beats));
  a_attach_read_len :
  assert property (@(posedge i_clk)
    !i_rst_n || !i_attach_valid || i_attach_req.is_write ||
    i_attach_req.burst.len == LEN_W'(i_attach_req.burst.two_beats));

  // AR and fill beats
  a_ar_stable :
  assert property (@(posedge i_clk)
    !i_rst_n || !ar_hold_r ||
    (o_m_arvalid && o_m_arid == ar_id_held_r && o_m_araddr == ar_addr_held_r));
  a_ar_once :
  assert property (@(posedge i_clk) !i_rst_n || !ar_bad);
  a_r_known_fill :
  assert property (@(posedge i_clk)
    !i_rst_n || !r_bad && (!r_accept || (!from_wbq_r[r_entry] && !beat_written_r[r_beat][r_entry])));
  a_vop_retire_once :
  assert property (@(posedge i_clk)
    !i_rst_n || !i_vop_retire_valid || (32'(i_vop_retire_idx) < TRACKERS &&
    valid_r[i_vop_retire_idx] && !retired_r[i_vop_retire_idx]));
  a_fill_after_vop :
  assert property (@(posedge i_clk)
    !i_rst_n || !o_fill_valid || (valid_r[fill_entry] && retired_r[fill_entry] &&
    !beat_written_r[fill_beat][fill_entry]));
  a_fill_stable :
  assert property (@(posedge i_clk) !i_rst_n || !fill_hold_r || (o_fill_valid && o_fill == fill_held_r));
  a_fill_buffer_room :
  assert property (@(posedge i_clk) !i_rst_n || !held_in_valid || held_ready);

  // WBQ forwards
  a_fwd_stable :
  assert property (@(posedge i_clk)
    !i_rst_n || !fwd_hold_r ||
    (o_fwd_valid && o_fwd_idx == fwd_idx_held_r && o_fwd_beat == fwd_beat_held_r));
  a_fwd_data_after_grant :
  assert property (@(posedge i_clk) !i_rst_n || !i_fwd_rvalid || fwd_grant_r);
  a_fwd_no_r_clash :
  assert property (@(posedge i_clk) !i_rst_n || !(i_fwd_rvalid && r_accept));
  a_unpin_once :
  assert property (@(posedge i_clk)
    !i_rst_n || !o_unpin_valid || (!unpinned_r[fwd_entry_r] && valid_r[fwd_entry_r]));
  a_unpin_before_free :
  assert property (@(posedge i_clk)
    !i_rst_n || !(finish && from_wbq_r[stream_idx_r]) || unpinned_r[stream_idx_r]);

  // Early reads
  a_early_first_read :
  assert property (@(posedge i_clk) !i_rst_n || !early_bad);
  // A refused first beat clears the flag, so the other beat never opens a place that no commit
  // would drain, and a beat that follows a placed one always joins it.
  a_early_join_placed :
  assert property (@(posedge i_clk)
    !i_rst_n || !(o_fill_valid && o_fill.early.valid && first_req.burst.two_beats &&
    beat_written_r[!held_beat][held_entry]) || early_placed_r[held_entry]);
  a_commit_placed :
  assert property (@(posedge i_clk) !i_rst_n || !commit || early_placed_r[stream_idx_r]);
  a_commit_filled :
  assert property (@(posedge i_clk) !i_rst_n || !commit || (early_r[stream_idx_r] && !o_op_valid));

  // Completion
  a_list_order :
  assert property (@(posedge i_clk) !i_rst_n || !follow_bad);
  a_stream_no_busy_set :
  assert property (@(posedge i_clk) !i_rst_n || !o_op_valid || !op_set_busy);
  a_stream_filled :
  assert property (@(posedge i_clk)
    !i_rst_n || !stream_valid_r || (valid_r[stream_idx_r] && beat_written_r[0][stream_idx_r] &&
    beat_written_r[1][stream_idx_r]));
  a_stream_set :
  assert property (@(posedge i_clk) !i_rst_n || !stream_valid_r || stream_line_set);
  a_entry_state :
  assert property (@(posedge i_clk) !i_rst_n || !entry_bad);
  a_ar_queue :
  assert property (@(posedge i_clk) !i_rst_n || !queue_bad);
  a_fill_buffer :
  assert property (@(posedge i_clk) !i_rst_n || !fill_bad);
  a_stream_in_bound :
  assert property (@(posedge i_clk) !i_rst_n || !stream_bad);
  a_wait_budget :
  assert property (@(posedge i_clk) !i_rst_n || !budget_bad);
  a_free_in_bound :
  assert property (@(posedge i_clk) !i_rst_n || !late);
`endif

endmodule
