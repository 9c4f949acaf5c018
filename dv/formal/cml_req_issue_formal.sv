// Formal harness of the pass issue stage.
module cml_req_issue_formal
  import cml_pkg::*;
#(
    parameter int unsigned IDS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // SOURCES
    input logic                     i_ar_valid,
    input logic                     i_ar_error,
    input logic   [$clog2(IDS)-1:0] i_ar_id,
    input logic                     i_ar_set,
    input logic   [            1:0] i_ar_tag,
    input burst_t                   i_ar_burst,
    input logic                     i_ar_next_valid,
    input logic                     i_ar_next_error,
    input logic   [$clog2(IDS)-1:0] i_ar_next_id,
    input logic                     i_ar_next_set,
    input logic   [            1:0] i_ar_next_tag,
    input burst_t                   i_ar_next_burst,
    input logic                     i_aw_valid,
    input logic                     i_aw_error,
    input logic   [$clog2(IDS)-1:0] i_aw_id,
    input logic                     i_aw_set,
    input logic                     i_aw_full_line,
    input logic                     i_aw_next_valid,
    input logic                     i_aw_next_error,
    input logic   [$clog2(IDS)-1:0] i_aw_next_id,
    input logic                     i_aw_next_set,
    input logic                     i_aw_next_full_line,
    input logic                     i_maint_valid,        // sequencer offer
    input logic                     i_maint_invalidate,
    input logic                     i_maint_set,

    // PIPELINE
    input logic                   i_slot_open,
    input logic [ BUSY_SLOTS-1:0] i_busy_valid,
    input logic [ BUSY_SLOTS-1:0] i_busy_set,
    input logic                   i_stream_valid,
    input logic                   i_stream_set,
    input logic                   i_merge_full,
    input logic                   i_set_full,
    input logic                   i_miss,
    input logic                   i_release,
    input logic [$clog2(IDS)-1:0] i_release_id,
    input logic [       MSHR_W:0] i_mshr_free,
    input logic [        WBQ_W:0] i_wbq_free,
    input logic [        OPQ_W:0] i_opq_free,
    input logic                   i_b_credit
);

  localparam int unsigned ID_INDEX_W = $clog2(IDS);

  // Lines of two sets and four tags
  function automatic line_addr_t make_test_line(input logic set, input logic [1:0] tag);
    line_addr_t line;
    line = '0;
    line[INDEX_POS] = set;
    line[INDEX_POS+SET_W+:2] = tag;
    return line;
  endfunction

  function automatic set_t make_test_set(input logic set);
    set_t value;
    value = '0;
    value[0] = set;
    return value;
  endfunction

  pass_t                       ar_pass;
  pass_t                       ar_next_pass;
  pass_t                       aw_pass;
  pass_t                       aw_next_pass;
  maint_req_t                  maint;
  logic                        ar_pop;
  logic                        aw_pop;
  logic                        maint_head_valid_r;
  maint_req_t                  maint_head_r;
  logic                        maint_pop;
  logic                        slot_free;
  logic                        pass_valid;
  pass_t                       pass;
  set_t       [BUSY_SLOTS-1:0] busy_set;
  line_addr_t                  check_line;
  logic                        merge_full_r;
  logic                        set_full_r;
  logic                        rd_miss_valid;
  axi_id_t                     rd_miss_id;

  always_comb begin
    ar_pass                 = '0;
    ar_pass.kind            = i_ar_error ? PASS_READ_ERR : PASS_READ;
    ar_pass.line            = make_test_line(i_ar_set, i_ar_tag);
    ar_pass.id              = axi_id_t'(i_ar_id);
    ar_pass.burst           = i_ar_burst;

    ar_next_pass            = '0;
    ar_next_pass.kind       = i_ar_next_error ? PASS_READ_ERR : PASS_READ;
    ar_next_pass.line       = make_test_line(i_ar_next_set, i_ar_next_tag);
    ar_next_pass.id         = axi_id_t'(i_ar_next_id);
    ar_next_pass.burst      = i_ar_next_burst;

    aw_pass                 = '0;
    aw_pass.kind            = i_aw_error ? PASS_WRITE_ERR : PASS_WRITE;
    aw_pass.line            = make_test_line(i_aw_set, 2'd0);
    aw_pass.id              = axi_id_t'(i_aw_id);
    aw_pass.burst.two_beats = 1'b1;
    aw_pass.burst.len       = LEN_W'(1);
    aw_pass.full_line       = i_aw_full_line && !i_aw_error;

    aw_next_pass            = '0;
    aw_next_pass.kind       = i_aw_next_error ? PASS_WRITE_ERR : PASS_WRITE;
    aw_next_pass.line       = make_test_line(i_aw_next_set, 2'd0);
    aw_next_pass.id         = axi_id_t'(i_aw_next_id);
    aw_next_pass.burst      = aw_pass.burst;
    aw_next_pass.full_line  = i_aw_next_full_line && !i_aw_next_error;

    maint                   = '0;
    maint.invalidate        = i_maint_invalidate;
    maint.set               = make_test_set(i_maint_set);

    for (int slot = 0; slot < BUSY_SLOTS; slot++) busy_set[slot] = make_test_set(i_busy_set[slot]);
  end

  cml_req_issue #(
      .IDS(IDS)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ar_valid        (i_ar_valid),
      .i_ar_pass         (ar_pass),
      .i_ar_next_valid   (i_ar_next_valid),
      .i_ar_next_pass    (ar_next_pass),
      .o_ar_pop          (ar_pop),
      .i_aw_valid        (i_aw_valid),
      .i_aw_pass         (aw_pass),
      .i_aw_next_valid   (i_aw_next_valid),
      .i_aw_next_pass    (aw_next_pass),
      .o_aw_pop          (aw_pop),
      .i_maint_valid     (maint_head_valid_r),
      .i_maint           (maint_head_r),
      .i_maint_next_valid(i_maint_valid),
      .i_maint_next      (maint),
      .o_maint_pop       (maint_pop),
      .i_slot_free       (slot_free),
      .o_pass_valid      (pass_valid),
      .o_pass            (pass),
      .i_busy_valid      (i_busy_valid),
      .i_busy_set        (busy_set),
      .i_stream_valid    (i_stream_valid),
      .i_stream_set      (make_test_set(i_stream_set)),
      .o_mshr_check_line (check_line),
      .i_mshr_merge_full (merge_full_r),
      .i_mshr_set_full   (set_full_r),
      .i_rd_miss_valid   (rd_miss_valid),
      .i_rd_miss_id      (rd_miss_id),
      .i_id_release_valid(i_release),
      .i_id_release_id   (axi_id_t'(i_release_id)),
      .i_mshr_free       (i_mshr_free),
      .i_wbq_free        (i_wbq_free),
      .i_opq_free        (i_opq_free),
      .i_b_credit        (i_b_credit)
  );

  // RESET
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // QUEUE HEADS
  // A head keeps its fields until it is popped. The AR and AW heads are registers in front of
  // FIFOs, so a popped head is replaced by the entry behind it when there is one, and that entry
  // keeps its fields until the head leaves.
  logic  ar_head_kept_r;
  pass_t ar_head_r;
  logic  ar_next_kept_r;
  pass_t ar_next_last_r;
  logic  aw_head_kept_r;
  pass_t aw_head_r;
  logic  aw_next_kept_r;
  pass_t aw_next_last_r;

  always_ff @(posedge i_clk) begin
    ar_head_r      <= ar_pop ? ar_next_pass : ar_pass;
    ar_next_last_r <= ar_next_pass;
    aw_head_r      <= aw_pop ? aw_next_pass : aw_pass;
    aw_next_last_r <= aw_next_pass;
    if (!i_rst_n) begin
      ar_head_kept_r <= 1'b0;
      ar_next_kept_r <= 1'b0;
      aw_head_kept_r <= 1'b0;
      aw_next_kept_r <= 1'b0;
    end else begin
      ar_head_kept_r <= ar_pop ? i_ar_next_valid : i_ar_valid;
      ar_next_kept_r <= i_ar_next_valid && !ar_pop;
      aw_head_kept_r <= aw_pop ? i_aw_next_valid : i_aw_valid;
      aw_next_kept_r <= i_aw_next_valid && !aw_pop;
    end
  end

  assume property (@(posedge i_clk) !i_rst_n || i_ar_valid || !i_ar_next_valid);
  assume property (@(posedge i_clk)
    !i_rst_n || !ar_head_kept_r || i_ar_valid && ar_pass == ar_head_r);
  assume property (@(posedge i_clk)
    !i_rst_n || !ar_next_kept_r || i_ar_next_valid && ar_next_pass == ar_next_last_r);
  assume property (@(posedge i_clk)
    !i_rst_n || !aw_head_kept_r || i_aw_valid && aw_pass == aw_head_r);
  assume property (@(posedge i_clk)
    !i_rst_n || !aw_next_kept_r || i_aw_next_valid && aw_next_pass == aw_next_last_r);

  // MAINTENANCE STEP REGISTER
  // Built as in the front end. The sequencer holds its offer until the register takes it.
  logic       maint_load;
  logic       maint_accept;
  logic       maint_offer_stall_r;
  maint_req_t maint_offer_last_r;

  assign maint_load   = !maint_head_valid_r || maint_pop;
  assign maint_accept = i_maint_valid && maint_load;

  always_ff @(posedge i_clk) begin
    if (maint_accept) maint_head_r <= maint;
    maint_offer_last_r <= maint;
    if (!i_rst_n) begin
      maint_head_valid_r  <= 1'b0;
      maint_offer_stall_r <= 1'b0;
    end else begin
      if (maint_load) maint_head_valid_r <= i_maint_valid;
      maint_offer_stall_r <= i_maint_valid && !maint_accept;
    end
  end

  assume property (@(posedge i_clk)
    !i_rst_n || !maint_offer_stall_r || i_maint_valid && maint == maint_offer_last_r);

  // TRACKER CHECK
  // The trackers register their answer for the line of the previous cycle. Their state is not
  // modelled here, so the answer is free, and it is clear after a reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_full_r <= 1'b0;
      set_full_r   <= 1'b0;
    end else begin
      merge_full_r <= i_merge_full;
      set_full_r   <= i_set_full;
    end
  end

  // TAG PIPELINE
  // Slots open in even cycles of the unit's own phase. A read can miss at T1, the cycle after
  // its issue, and its ID is released later by the MSHR that took it.
  logic    t1_read_r;
  axi_id_t t1_id_r;

  assign slot_free     = !u_dut.odd_r && i_slot_open;
  assign rd_miss_valid = t1_read_r && i_miss;
  assign rd_miss_id    = t1_id_r;

  always_ff @(posedge i_clk) begin
    t1_id_r <= pass.id;
    if (!i_rst_n) t1_read_r <= 1'b0;
    else t1_read_r <= pass_valid && pass.kind inside {PASS_READ, PASS_READ_ERR};
  end

  assume property (@(posedge i_clk) !i_rst_n || !i_release || u_dut.pending_r[i_release_id]);

  // CANDIDATE
  // A candidate can wait several cycles in its register, so induction needs to know that it
  // still matches its source while it waits.
  localparam int unsigned WAIT_W = $clog2(ID_WAIT_DEPTH);

  logic  [WAIT_W-1:0] cand_index;
  pass_t              wait_cand_pass;
  pass_t              maint_cand_pass;
  logic               wait_cand_older;

  assign cand_index = u_dut.cand_wait_idx_r;

  always_comb begin
    wait_cand_pass       = '0;
    wait_cand_pass.kind  = u_dut.wait_entry_r[cand_index].error ? PASS_READ_ERR : PASS_READ;
    wait_cand_pass.line  = u_dut.wait_entry_r[cand_index].line;
    wait_cand_pass.id    = u_dut.wait_entry_r[cand_index].id;
    wait_cand_pass.burst = u_dut.wait_entry_r[cand_index].burst;

    maint_cand_pass      = '0;
    maint_cand_pass.kind = maint_head_r.invalidate ? PASS_CLEAN_INV : PASS_CLEAN;
    maint_cand_pass.line = make_line('0, maint_head_r.set);
    maint_cand_pass.way  = maint_head_r.way;

    wait_cand_older      = 1'b0;
    for (int entry = 0; entry < ID_WAIT_DEPTH; entry++) begin
      if (WAIT_W'(entry) < cand_index && u_dut.wait_valid_r[entry]
          && u_dut.wait_entry_r[entry].id == u_dut.cand_pass_r.id) begin
        wait_cand_older = 1'b1;
      end
    end
  end

  a_cand_ar :
  assert property (@(posedge i_clk)
    !i_rst_n || !(u_dut.cand_valid_r && u_dut.cand_source_r == 2'd0)
      || ar_head_kept_r && ar_head_r == u_dut.cand_pass_r);
  a_cand_wait :
  assert property (@(posedge i_clk)
    !i_rst_n || !(u_dut.cand_valid_r && u_dut.cand_source_r == 2'd1)
      || u_dut.wait_valid_r[cand_index] && wait_cand_pass == u_dut.cand_pass_r
        && !wait_cand_older);
  a_cand_aw :
  assert property (@(posedge i_clk)
    !i_rst_n || !(u_dut.cand_valid_r && u_dut.cand_source_r == 2'd2)
      || aw_head_kept_r && aw_head_r == u_dut.cand_pass_r);
  a_cand_maint :
  assert property (@(posedge i_clk)
    !i_rst_n || !(u_dut.cand_valid_r && u_dut.cand_source_r == 2'd3)
      || maint_head_valid_r && maint_cand_pass == u_dut.cand_pass_r);

  // The trackers assume that every pass issues on the line they answered for.
  line_addr_t answer_line_r;
  logic       answer_known_r;

  always_ff @(posedge i_clk) begin
    answer_line_r  <= check_line;
    answer_known_r <= i_rst_n;
  end

  a_issue_line_answered :
  assert property (@(posedge i_clk)
    !i_rst_n || !pass_valid || answer_known_r && answer_line_r == pass.line);

  // REACHABILITY
  // Two issues from one source two cycles apart show that its next entry was picked in the
  // cycle its candidate left.
  logic [3:0] source_issue;
  logic [3:0] source_issue_r;
  logic [3:0] source_issue_last_r;

  always_comb begin
    source_issue = '0;
    source_issue[u_dut.cand_source_r] = pass_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      source_issue_r      <= '0;
      source_issue_last_r <= '0;
    end else begin
      source_issue_r      <= source_issue;
      source_issue_last_r <= source_issue_r;
    end
  end

  c_wait_full_held :
  cover property (@(posedge i_clk) i_rst_n && u_dut.wait_full && i_ar_valid && u_dut.ar_blocked);
  c_wait_overtaken :
  cover property (@(posedge i_clk) i_rst_n && u_dut.wait_remove && u_dut.cand_wait_idx_r != '0);
  c_follow_behind_two :
  cover property (@(posedge i_clk)
    i_rst_n && u_dut.follow_start && u_dut.divert && u_dut.held_reads_r[i_ar_id] == 3'd2);
  c_follow_issued :
  cover property (@(posedge i_clk)
    i_rst_n && u_dut.follow_id_issue && u_dut.follow_ahead_r == '0 && u_dut.wait_remove);
  c_issue_after_release :
  cover property (@(posedge i_clk)
    i_rst_n && pass_valid && pass.kind == PASS_READ && u_dut.cand_source_r == 2'd1
      && !u_dut.pending_r[pass.id[ID_INDEX_W-1:0]] && u_dut.miss_wait_r == '0);
  c_set_held :
  cover property (@(posedge i_clk)
    i_rst_n && u_dut.check_cycle && slot_free && u_dut.set_hold && !i_stream_valid);
  c_stream_held :
  cover property (@(posedge i_clk)
    i_rst_n && u_dut.check_cycle && slot_free && u_dut.set_hold && i_busy_valid == '0);
  c_tracker_held :
  cover property (@(posedge i_clk) i_rst_n && u_dut.issue_early && u_dut.mshr_hold);
  c_ar_next_picked :
  cover property (@(posedge i_clk)
    i_rst_n && pass_valid && u_dut.cand_source_r == 2'd0 && u_dut.cand_load
      && u_dut.pick_source == 2'd0);
  c_ar_back_to_back :
  cover property (@(posedge i_clk) i_rst_n && source_issue_last_r[0] && source_issue[0]);
  c_wait_next_picked :
  cover property (@(posedge i_clk)
    i_rst_n && u_dut.wait_remove && u_dut.cand_load && u_dut.pick_source == 2'd1
      && u_dut.wait_next_idx > u_dut.cand_wait_idx_r);
  c_wait_older_picked :
  cover property (@(posedge i_clk)
    i_rst_n && u_dut.wait_remove && u_dut.cand_load && u_dut.pick_source == 2'd1
      && u_dut.wait_next_idx < u_dut.cand_wait_idx_r);
  c_wait_back_to_back :
  cover property (@(posedge i_clk) i_rst_n && source_issue_last_r[1] && source_issue[1]);
  c_aw_next_picked :
  cover property (@(posedge i_clk)
    i_rst_n && aw_pop && u_dut.cand_load && u_dut.pick_source == 2'd2);
  c_aw_back_to_back :
  cover property (@(posedge i_clk) i_rst_n && source_issue_last_r[2] && source_issue[2]);
  c_maint_next_picked :
  cover property (@(posedge i_clk)
    i_rst_n && maint_pop && u_dut.cand_load && u_dut.pick_source == 2'd3);
  c_maint_back_to_back :
  cover property (@(posedge i_clk) i_rst_n && source_issue_last_r[3] && source_issue[3]);
  c_write_issue :
  cover property (@(posedge i_clk) i_rst_n && aw_pop);
  c_maint_issue :
  cover property (@(posedge i_clk) i_rst_n && maint_pop);

endmodule
