// Formal harness of the miss trackers at four trackers and four lines in two sets.
module cml_mshr_formal
  import cml_pkg::*;
#(
    parameter int unsigned TRACKERS   = 4,
    parameter int unsigned FREE_SET_W = 1,  // lines are drawn from two sets
    parameter int unsigned FREE_TAG_W = 1   // and two tags per set
) (
    input logic i_clk,
    input logic i_rst_n,

    // TAG PIPELINE
    input logic                      i_issue,
    input logic     [FREE_SET_W-1:0] i_issue_set,
    input logic     [FREE_TAG_W-1:0] i_issue_tag,
    input logic                      i_issue_write,
    input logic                      i_issue_full,
    input logic     [           2:0] i_issue_shape,     // first beat, two beats, WDB entry
    input way_t                      i_issue_way,       // victim way if the pass allocates
    input logic                      i_issue_from_wbq,
    input wbq_idx_t                  i_issue_wbq,
    input logic                      i_long,

    // OTHER UNITS
    input logic         [        OPQ_W:0] i_opq_free,
    input logic                           i_vop_retire_valid,
    input mshr_idx_t                      i_vop_retire_idx,
    input logic                           i_fill_ready,
    input logic                           i_fill_early_taken,
    input logic         [WBQ_ENTRIES-1:0] i_wbq_landed,
    input logic                           i_fwd_ready,
    input logic                           i_m_arready,
    input logic                           i_m_rvalid,
    input logic         [     M_ID_W-1:0] i_m_rid,
    input logic         [            1:0] i_m_rresp,
    input beat_poison_t                   i_m_ruser
);

  localparam int unsigned AGE_W = 3;
  localparam logic [AGE_W-1:0] AGE_T1 = 3'd1;
  localparam logic [AGE_W-1:0] AGE_LONG_HOLD = 3'd2;
  localparam logic [AGE_W-1:0] AGE_W_NORMAL = 3'd3;
  localparam logic [AGE_W-1:0] AGE_W_LONG = 3'd5;

  // PASSES IN FLIGHT
  typedef struct packed {
    logic             valid;
    logic [AGE_W-1:0] age;        // cycles since I
    logic             long_pass;
    line_addr_t       line;
    mshr_req_t        req;
    way_t             way;
    logic             from_wbq;
    wbq_idx_t         wbq;
    logic             hit;        // MSHR CAM hit at T1
    mshr_idx_t        hit_idx;
  } flight_t;

  flight_t     [BUSY_SLOTS-1:0] flight_r;

  // DEVICE UNDER TEST
  line_addr_t                   check_line;
  logic                         check_merge_full;
  logic                         check_set_full;
  logic        [      MSHR_W:0] free_count;
  line_addr_t                   cam_line;
  logic                         cam_hit;
  mshr_idx_t                    cam_idx;
  way_t                         cam_way;
  logic        [      WAYS-1:0] resv_mask;
  mshr_idx_t                    alloc_idx;
  logic                         alloc_valid;
  mshr_alloc_t                  alloc;
  logic                         attach_valid;
  mshr_idx_t                    attach_idx;
  mshr_req_t                    attach_req;
  logic        [BUSY_SLOTS-1:0] busy_valid;
  set_t        [BUSY_SLOTS-1:0] busy_set;
  logic                         stream_valid;
  set_t                         stream_set;
  logic                         op_valid;
  data_op_t                     op;
  logic                         id_release_valid;
  axi_id_t                      id_release_id;
  logic                         fill_valid;
  fill_beat_t                   fill;
  logic                         early_commit_valid;
  mshr_idx_t                    early_commit_idx;
  logic                         fwd_valid;
  wbq_idx_t                     fwd_idx;
  logic                         fwd_beat;
  logic                         unpin_valid;
  wbq_idx_t                     unpin_idx;
  logic                         arvalid;
  logic        [    M_ID_W-1:0] arid;
  logic        [    ADDR_W-1:0] araddr;
  logic        [     LEN_W-1:0] arlen;
  logic        [           2:0] arsize;
  logic        [           1:0] arburst;
  logic                         rready;
  logic                         rlast;
  err_event_t                   err;

  // Fill and forward data are zero, because no property reads them.
  cml_mshr #(
      .TRACKERS(TRACKERS)
  ) u_dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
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
      .i_opq_free          (i_opq_free),
      .o_stream_valid      (stream_valid),
      .o_stream_set        (stream_set),
      .o_op_valid          (op_valid),
      .o_op                (op),
      .o_id_release_valid  (id_release_valid),
      .o_id_release_id     (id_release_id),
      .i_vop_retire_valid  (i_vop_retire_valid),
      .i_vop_retire_idx    (i_vop_retire_idx),
      .o_fill_valid        (fill_valid),
      .o_fill              (fill),
      .i_fill_ready        (i_fill_ready),
      .i_fill_early_taken  (i_fill_early_taken),
      .o_early_commit_valid(early_commit_valid),
      .o_early_commit_idx  (early_commit_idx),
      .i_wbq_landed        (i_wbq_landed),
      .o_fwd_valid         (fwd_valid),
      .o_fwd_idx           (fwd_idx),
      .o_fwd_beat          (fwd_beat),
      .i_fwd_ready         (i_fwd_ready),
      .i_fwd_rvalid        (u_dut.fwd_grant_r),
      .i_fwd_rdata         ('0),
      .i_fwd_rpoison       ('0),
      .o_unpin_valid       (unpin_valid),
      .o_unpin_idx         (unpin_idx),
      .o_m_arvalid         (arvalid),
      .i_m_arready         (i_m_arready),
      .o_m_arid            (arid),
      .o_m_araddr          (araddr),
      .o_m_arlen           (arlen),
      .o_m_arsize          (arsize),
      .o_m_arburst         (arburst),
      .i_m_rvalid          (i_m_rvalid),
      .o_m_rready          (rready),
      .i_m_rid             (i_m_rid),
      .i_m_rdata           ('0),
      .i_m_rresp           (i_m_rresp),
      .i_m_rlast           (rlast),
      .i_m_ruser           (i_m_ruser),
      .o_err               (err)
  );

  // RESET
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // ISSUE CHECK
  // The check answer is registered, so a line may issue only after it has been on the check
  // port for the whole previous cycle. The line may change in any cycle.
  line_addr_t check_line_r;
  logic       check_known_r;
  logic       check_line_kept;

  always_ff @(posedge i_clk) begin
    check_line_r  <= check_line;
    check_known_r <= i_rst_n;
  end

  assign check_line_kept = check_known_r && check_line_r == check_line;

  // PIPELINE MODEL
  // Passes start in even cycles, on a set with no pass in flight and no completion streaming.
  // The CAM is read at T1, and the pass allocates or attaches at its W. A long pass closes the
  // next issue slot.
  logic                        odd_r;
  logic                        long_hold;
  logic       [BUSY_SLOTS-1:0] at_t1;
  logic       [BUSY_SLOTS-1:0] at_w;
  logic                        new_slot;
  logic                        set_hold;
  logic                        credit_hold;
  logic       [           1:0] busy_count;
  line_addr_t                  issue_line;
  mshr_req_t                   issue_req;
  logic                        issue_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) odd_r <= 1'b0;
    else odd_r <= !odd_r;
  end

  always_comb begin
    long_hold  = 1'b0;
    busy_count = '0;
    set_hold   = stream_valid && stream_set == line_set(issue_line);
    for (int k = 0; k < BUSY_SLOTS; k++) begin
      busy_valid[k] = flight_r[k].valid;
      busy_set[k] = line_set(flight_r[k].line);
      at_t1[k] = flight_r[k].valid && flight_r[k].age == AGE_T1;
      at_w[k] = flight_r[k].valid &&
          flight_r[k].age == (flight_r[k].long_pass ? AGE_W_LONG : AGE_W_NORMAL);
      if (flight_r[k].valid && flight_r[k].long_pass && flight_r[k].age == AGE_LONG_HOLD) begin
        long_hold = 1'b1;
      end
      if (flight_r[k].valid) busy_count = busy_count + 1'b1;
      if (flight_r[k].valid && line_set(flight_r[k].line) == line_set(issue_line)) set_hold = 1'b1;
    end
  end

  assign new_slot = flight_r[0].valid && !at_w[0];
  assign issue_line = make_line(tag_t'(i_issue_tag), set_t'(i_issue_set));
  assign check_line = issue_line;
  assign credit_hold = !(i_issue_write && i_issue_full) && 32'(free_count) < 32'(busy_count) + 1;
  assign issue_ok = i_issue && !odd_r && !long_hold && !set_hold && !credit_hold &&
      check_line_kept && !check_merge_full && !check_set_full;

  always_comb begin
    issue_req                  = '0;
    issue_req.is_write         = i_issue_write;
    issue_req.full_line        = i_issue_write && i_issue_full;
    issue_req.burst.first_beat = !i_issue_write && i_issue_shape[1];
    issue_req.burst.two_beats  = i_issue_write || i_issue_shape[0];
    issue_req.burst.len        = LEN_W'(issue_req.burst.two_beats);
    issue_req.id               = axi_id_t'(i_issue_shape);
    issue_req.wdb              = i_issue_write ? wdb_idx_t'(i_issue_shape) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < BUSY_SLOTS; k++) flight_r[k].valid <= 1'b0;
    end else begin
      for (int k = 0; k < BUSY_SLOTS; k++) begin
        flight_r[k].age <= flight_r[k].age + 1'b1;
        if (at_w[k]) flight_r[k].valid <= 1'b0;
        if (at_t1[k]) begin
          flight_r[k].long_pass <= i_long;
          flight_r[k].hit       <= cam_hit;
          flight_r[k].hit_idx   <= cam_idx;
        end
      end
      if (issue_ok) begin
        flight_r[new_slot].valid     <= 1'b1;
        flight_r[new_slot].age       <= AGE_T1;
        flight_r[new_slot].long_pass <= 1'b0;
        flight_r[new_slot].line      <= issue_line;
        flight_r[new_slot].req       <= issue_req;
        flight_r[new_slot].way       <= i_issue_way;
        flight_r[new_slot].from_wbq  <= i_issue_from_wbq;
        flight_r[new_slot].wbq       <= i_issue_wbq;
      end
    end
  end

  // T1 LOOKUP AND W ACTIONS
  // A miss takes the victim way picked at issue, which must not be reserved. Only four
  // trackers exist, so a free way among the sixteen is always there.
  flight_t t1_pass;
  flight_t w_pass;
  logic    w_any;

  always_comb begin
    t1_pass = '0;
    w_pass  = '0;
    w_any   = 1'b0;
    for (int k = 0; k < BUSY_SLOTS; k++) begin
      if (at_t1[k]) t1_pass = flight_r[k];
      if (at_w[k]) begin
        w_pass = flight_r[k];
        w_any  = 1'b1;
      end
    end
  end

  assign cam_line = t1_pass.line;

  assume property (@(posedge i_clk) !i_rst_n || !t1_pass.valid || cam_hit ||
                   !resv_mask[t1_pass.way]);

  always_comb begin
    alloc          = '0;
    alloc.line     = w_pass.line;
    alloc.way      = w_pass.way;
    alloc.from_wbq = w_pass.from_wbq;
    alloc.wbq      = w_pass.wbq;
    alloc.req      = w_pass.req;
  end

  // A full-line write that misses needs no tracker.
  assign alloc_valid  = w_any && !w_pass.hit && !(w_pass.req.is_write && w_pass.req.full_line);
  assign attach_valid = w_any && w_pass.hit;
  assign attach_idx   = w_pass.hit_idx;
  assign attach_req   = w_pass.req;

  // DATA UNIT, MEMORY AND WBQ
  // The rules below read the trackers' own shadow state, so the harness keeps no second copy.
  logic         [WBQ_ENTRIES-1:0] pinned;
  logic         [WBQ_ENTRIES-1:0] landed_r;
  logic                           pin_taken;
  logic                           r_hold_r;
  logic         [     M_ID_W-1:0] rid_r;
  logic         [            1:0] rresp_r;
  beat_poison_t                   ruser_r;
  logic                           r_take;
  logic                           r_ok;

  assign r_take = i_m_rvalid && rready;

  always_comb begin
    pinned    = '0;
    pin_taken = 1'b0;
    r_ok      = 1'b0;
    rlast     = 1'b0;
    for (int e = 0; e < TRACKERS; e++) begin
      if (u_dut.valid_r[e] && u_dut.from_wbq_r[e] && !u_dut.unpinned_r[e]) begin
        pinned[u_dut.wbq_r[e]] = 1'b1;
        if (u_dut.wbq_r[e] == w_pass.wbq) pin_taken = 1'b1;
      end
      if (i_m_rid == M_ID_W'(e)) begin
        r_ok  = u_dut.valid_r[e] && u_dut.ar_done_r[e] && u_dut.r_beats_r[e] != 2'd2;
        rlast = u_dut.r_beats_r[e][0];
      end
    end
  end

  assume property (@(posedge i_clk) !i_rst_n || 32'(i_opq_free) <= OPQ_DEPTH);
  assume property (@(posedge i_clk)
    !i_rst_n || !i_vop_retire_valid ||
    (32'(i_vop_retire_idx) < TRACKERS && u_dut.valid_r[i_vop_retire_idx] &&
     !u_dut.retired_r[i_vop_retire_idx]));
  assume property (@(posedge i_clk) !i_rst_n || !i_m_rvalid || r_ok);
  assume property (@(posedge i_clk)
    !i_rst_n || !r_hold_r ||
    (i_m_rvalid && i_m_rid == rid_r && i_m_rresp == rresp_r && i_m_ruser == ruser_r));
  assume property (@(posedge i_clk) !i_rst_n || (landed_r & ~i_wbq_landed) == '0);

  // One tracker at a time fills from a given WBQ entry, because the pin hides the entry from
  // a second lookup.
  assume property (@(posedge i_clk) !i_rst_n || !alloc_valid || !alloc.from_wbq || !pin_taken);

  always_ff @(posedge i_clk) begin
    rid_r   <= i_m_rid;
    rresp_r <= i_m_rresp;
    ruser_r <= i_m_ruser;
    if (!i_rst_n) begin
      r_hold_r <= 1'b0;
      landed_r <= '0;
    end else begin
      r_hold_r <= i_m_rvalid && !rready;
      landed_r <= i_wbq_landed & pinned;
    end
  end

  // PROOF HELPERS
  // The pipeline model against the trackers: what each pass in flight saw at T1 still holds at
  // its W, because no other pass on its set is in flight, and a pass on a claimed set started
  // no later than the claim.
  logic flight_bad;

  always_comb begin
    int needing;
    flight_bad = 1'b0;
    needing    = 0;
    for (int k = 0; k < BUSY_SLOTS; k++) begin
      if (flight_r[k].valid && !(flight_r[k].req.is_write && flight_r[k].req.full_line)) begin
        needing = needing + 1;
      end
    end
    if (32'(free_count) < needing) flight_bad = 1'b1;
    if (!odd_r && flight_r[0].valid && flight_r[1].valid) flight_bad = 1'b1;
    if (flight_r[0].valid && flight_r[1].valid && line_set(
            flight_r[0].line
        ) == line_set(
            flight_r[1].line
        )) begin
      flight_bad = 1'b1;
    end
    for (int k = 0; k < BUSY_SLOTS; k++) begin
      if (flight_r[k].valid) begin
        if (flight_r[k].age == '0 || flight_r[k].age > AGE_W_LONG ||
            (!flight_r[k].long_pass && flight_r[k].age > AGE_W_NORMAL) ||
            (flight_r[k].age == AGE_T1 && flight_r[k].long_pass) || flight_r[k].age[0] != odd_r ||
            (!flight_r[k].req.is_write &&
             flight_r[k].req.burst.len != LEN_W'(flight_r[k].req.burst.two_beats))) begin
          flight_bad = 1'b1;
        end
        if (stream_valid && line_set(
                flight_r[k].line
            ) == stream_set && 32'(flight_r[k].age) < 32'(u_dut.stream_real_r) + 1) begin
          flight_bad = 1'b1;
        end
        for (int e = 0; e < TRACKERS; e++) begin
          if (u_dut.valid_r[e] && u_dut.line_r[e] == flight_r[k].line &&
              u_dut.count_r[e] >= 3'(MSHR_REQS)) begin
            flight_bad = 1'b1;
          end
          if (flight_r[k].age != AGE_T1) begin
            if (flight_r[k].hit && flight_r[k].hit_idx == mshr_idx_t'(e) &&
                !(u_dut.valid_r[e] && u_dut.line_r[e] == flight_r[k].line)) begin
              flight_bad = 1'b1;
            end
            if (!flight_r[k].hit && u_dut.valid_r[e] &&
                (u_dut.line_r[e] == flight_r[k].line ||
                 line_set(
                    u_dut.line_r[e]
                ) == line_set(
                    flight_r[k].line
                ) && u_dut.way_r[e] == flight_r[k].way)) begin
              flight_bad = 1'b1;
            end
          end
        end
        if (flight_r[k].age != AGE_T1 && flight_r[k].hit && 32'(flight_r[k].hit_idx) >= TRACKERS) begin
          flight_bad = 1'b1;
        end
      end
    end
  end

  l_flights :
  assert property (@(posedge i_clk) !i_rst_n || !flight_bad);

  // Check answer against the trackers
  // Whatever line was on the port in the previous cycle, the answer is its compare against
  // the present trackers. Induction needs this for lines that changed as well.
  logic            last_merge_full;
  logic            last_set_full;
  logic            present_merge_full;
  logic [WAYS-1:0] last_ways;

  always_comb begin
    last_merge_full    = 1'b0;
    present_merge_full = 1'b0;
    last_ways          = '0;
    for (int e = 0; e < TRACKERS; e++) begin
      if (u_dut.valid_r[e] && u_dut.count_r[e] == 3'(MSHR_REQS)) begin
        if (u_dut.line_r[e] == check_line_r) last_merge_full = 1'b1;
        if (u_dut.line_r[e] == check_line) present_merge_full = 1'b1;
      end
      if (u_dut.valid_r[e] && line_set(u_dut.line_r[e]) == line_set(check_line_r)) begin
        last_ways[u_dut.way_r[e]] = 1'b1;
      end
    end
    last_set_full = &last_ways;
  end

  l_check_answer :
  assert property (@(posedge i_clk)
    !i_rst_n || !check_known_r ||
    (check_merge_full == last_merge_full && check_set_full == last_set_full));

  // REACHABILITY
  logic [TRACKERS-1:0] freed_r;  // the tracker has been freed since reset
  logic                fill_fire;
  logic                two_fills;

  always_comb begin
    two_fills = 1'b0;
    for (int e = 0; e < TRACKERS; e++) begin
      if (r_take && !rlast && i_m_rid != M_ID_W'(e) && u_dut.r_beats_r[e] == 2'd1) two_fills = 1'b1;
    end
  end

  assign fill_fire = fill_valid && i_fill_ready;

  // Compare of the check cycle's line in the cycle before, to show the folded attach
  logic merge_full_before_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) freed_r <= '0;
    else freed_r <= freed_r | (u_dut.valid_r & ~u_dut.valid_nxt);
    merge_full_before_r <= present_merge_full;
  end

  c_attach :
  cover property (@(posedge i_clk) i_rst_n && attach_valid);
  c_list_full :
  cover property (@(posedge i_clk) i_rst_n && check_merge_full);
  c_check_sees_attach :
  cover property (@(posedge i_clk)
    i_rst_n && check_line_kept && check_merge_full && !merge_full_before_r);
  c_fill_beat :
  cover property (@(posedge i_clk) i_rst_n && fill_fire);
  c_fill_waits_for_vop :
  cover property (@(posedge i_clk) i_rst_n && u_dut.held_valid && !u_dut.held_may_write);
  c_fills_interleave :
  cover property (@(posedge i_clk) i_rst_n && two_fills);
  c_wbq_fill_done :
  cover property (@(posedge i_clk) i_rst_n && u_dut.finish && u_dut.from_wbq_r[u_dut.stream_idx_r]);
  c_early_commit :
  cover property (@(posedge i_clk) i_rst_n && early_commit_valid);
  c_early_wrap_commit :
  cover property (@(posedge i_clk) i_rst_n && early_commit_valid && u_dut.wrap_r[early_commit_idx]);
  c_early_behind_others :
  cover property (@(posedge i_clk)
    i_rst_n && early_commit_valid && u_dut.stream_pos_r >= 3'd2);
  c_early_refused :
  cover property (@(posedge i_clk) i_rst_n && u_dut.early_refused);
  c_stream_waits_busy :
  cover property (@(posedge i_clk) i_rst_n && stream_valid && u_dut.busy_match);
  c_tracker_reused :
  cover property (@(posedge i_clk) i_rst_n && alloc_valid && freed_r[alloc_idx]);
  c_attach_to_claimed :
  cover property (@(posedge i_clk)
    i_rst_n && attach_valid && stream_valid && u_dut.stream_idx_r == attach_idx);
  c_two_wait_behind_stream :
  cover property (@(posedge i_clk) i_rst_n && stream_valid && $countones(u_dut.stream_ready) >= 2);
  c_all_busy :
  cover property (@(posedge i_clk) i_rst_n && free_count == '0);

endmodule
