// Cover points of the slice, bound into every cml_llc instance.
module cml_cover_points
  import cml_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // SLAVE PORT
    input logic              i_s_arvalid,
    input logic              i_s_arready,
    input logic [ADDR_W-1:0] i_s_araddr,
    input logic [ LEN_W-1:0] i_s_arlen,
    input logic [       2:0] i_s_arsize,
    input logic [       1:0] i_s_arburst,
    input logic              i_s_arlock,
    input logic              i_s_awvalid,
    input logic              i_s_awready,
    input logic [ADDR_W-1:0] i_s_awaddr,
    input logic [ LEN_W-1:0] i_s_awlen,
    input logic [       2:0] i_s_awsize,
    input logic [       1:0] i_s_awburst,
    input logic              i_s_awlock,
    input logic              i_s_rvalid,
    input logic              i_s_rready,
    input logic              i_s_rlast,
    input logic              i_s_bvalid,
    input logic              i_s_bready,

    // MASTER PORT
    input logic                      i_m_rvalid,
    input logic                      i_m_rready,
    input logic         [M_ID_W-1:0] i_m_rid,
    input logic         [       1:0] i_m_rresp,
    input logic                      i_m_rlast,
    input beat_poison_t              i_m_ruser,
    input logic                      i_m_bvalid,
    input logic                      i_m_bready,
    input logic         [M_ID_W-1:0] i_m_bid,
    input logic         [       1:0] i_m_bresp,

    // BANK HINTS
    input logic          [   PEERS-1:0] i_peer_valid,
    input bank_t         [   PEERS-1:0] i_peer_bank,
    input logic          [CHANNELS-1:0] i_clear_valid,
    input channel_bank_t [CHANNELS-1:0] i_clear_bank,

    // TOP-LEVEL NETS
    input logic                            i_init_done,
    input logic                            i_slot_free,
    input logic                            i_pass_valid,
    input pass_t                           i_pass,
    input logic                            i_merge_full,
    input logic                            i_set_full,
    input logic          [       MSHR_W:0] i_mshr_free,
    input logic          [        WBQ_W:0] i_wbq_free,
    input logic          [        OPQ_W:0] i_opq_free,
    input logic                            i_pin_valid,
    input wbq_idx_t                        i_pin_idx,
    input logic          [WBQ_ENTRIES-1:0] i_landed,
    input logic                            i_wbq_alloc_valid,
    input logic                            i_maint_valid,
    input logic                            i_maint_done_valid,
    input maint_result_t                   i_maint_result,
    input err_event_t    [ERR_SOURCES-1:0] i_err,

    // ISSUE STAGE
    input logic       i_check_cycle,
    input logic       i_uses_mshr_check,
    input logic       i_needs_mshr,
    input logic       i_needs_wbq,
    input logic [1:0] i_busy_count,
    input logic       i_wait_full,
    input logic       i_ar_head_valid,
    input logic       i_ar_head_blocked,

    // TAG PIPELINE
    input logic        i_pipe_odd,
    input logic        i_x_valid,
    input logic  [1:0] i_x_step,
    input logic        i_x_hit,
    input pass_t       i_x_pass,

    // DATA ARRAY
    input logic         i_head_valid,
    input data_op_t     i_head_op,
    input logic         i_step1_valid,
    input data_op_t     i_step1_op,
    input logic         i_rmw_hold,
    input logic         i_corr_valid,
    input op_kind_e     i_corr_kind,
    input beat_poison_t i_dec_ce,
    input beat_poison_t i_dec_ue,
    input beat_poison_t i_merged_poison,

    // MISS TRACKERS AND WRITE-BACK BUFFER
    input logic i_held_valid,
    input logic i_held_may_write,
    input logic i_older_hit,
    input logic i_older_b_pending,

    // REGISTERS
    input logic        i_event_any,
    input logic [ 1:0] i_event_count,
    input logic        i_event_ce,
    input logic        i_event_ue,
    input logic        i_log_valid,
    input logic [15:0] i_ce_count,
    input logic [15:0] i_ue_count,
    input logic        i_cleanall_busy
);

  // TRANSFERS IN FLIGHT
  logic        ar_take;
  logic        aw_take;
  logic        r_last_take;
  logic        b_take;
  logic [15:0] reads_open_r;
  logic [15:0] writes_open_r;

  assign ar_take     = i_s_arvalid && i_s_arready;
  assign aw_take     = i_s_awvalid && i_s_awready;
  assign r_last_take = i_s_rvalid && i_s_rready && i_s_rlast;
  assign b_take      = i_s_bvalid && i_s_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_open_r  <= '0;
      writes_open_r <= '0;
    end else begin
      reads_open_r  <= reads_open_r + 16'(ar_take) - 16'(r_last_take);
      writes_open_r <= writes_open_r + 16'(aw_take) - 16'(b_take);
    end
  end

  // FILL BEATS ON THE MASTER R CHANNEL
  logic              m_r_take;
  logic              fill_open_r;
  logic [M_ID_W-1:0] fill_open_id_r;

  assign m_r_take = i_m_rvalid && i_m_rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fill_open_r <= 1'b0;
    else if (m_r_take && !fill_open_r && !i_m_rlast) fill_open_r <= 1'b1;
    else if (m_r_take && i_m_rlast && i_m_rid == fill_open_id_r) fill_open_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (m_r_take && !fill_open_r) fill_open_id_r <= i_m_rid;
  end

  // UNSUPPORTED REQUEST KINDS
  typedef struct packed {
    logic fixed;
    logic reserved;
    logic size;
    logic len;
    logic wrap;
    logic incr_cross;
  } odd_kind_t;

  function automatic odd_kind_t odd_kind(input logic [ADDR_W-1:0] addr, input logic [LEN_W-1:0] len,
                                         input logic [2:0] size, input logic [1:0] burst);
    odd_kind_t kind;
    kind.fixed      = burst == BURST_FIXED;
    kind.reserved   = burst == 2'd3;
    kind.size       = size != AXI_SIZE_32B;
    kind.len        = len > LEN_W'(1);
    kind.wrap       = burst == BURST_WRAP && (len == '0 || addr[4:0] != '0);
    kind.incr_cross = burst == BURST_INCR && len == LEN_W'(1) && addr[5];
    return kind;
  endfunction

  odd_kind_t ar_kind;
  odd_kind_t aw_kind;

  assign ar_kind = odd_kind(i_s_araddr, i_s_arlen, i_s_arsize, i_s_arburst);
  assign aw_kind = odd_kind(i_s_awaddr, i_s_awlen, i_s_awsize, i_s_awburst);

  // REQUEST ORDER AND ISSUE
  logic step1_ends_bank1;
  logic head_wrap_beat1;

  assign step1_ends_bank1 = i_step1_valid && i_step1_op.kind == OP_READ
      && (i_step1_op.burst.two_beats ? !i_step1_op.burst.first_beat : i_step1_op.burst.first_beat);
  assign head_wrap_beat1 = i_head_valid && i_head_op.kind == OP_READ
      && i_head_op.burst.first_beat && i_head_op.burst.two_beats;

  cp_wrap_beat1_after_incr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) head_wrap_beat1 && step1_ends_bank1);

  // The slot opens in even cycles and x_step 0 is T2, the cycle after T1.
  cp_same_id_hit_behind_hit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_x_valid && i_x_step == 2'd0 && i_x_hit && i_x_pass.kind == PASS_READ
    && i_pass_valid && i_pass.kind == PASS_READ && i_pass.id == i_x_pass.id);

  cp_long_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_init_done && !i_pipe_odd && !i_slot_free && i_check_cycle);

  cp_id_wait_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wait_full && i_ar_head_valid && i_ar_head_blocked);

  // HOLDS AND CREDITS
  cp_merge_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_check_cycle && i_uses_mshr_check && i_merge_full);

  cp_set_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_check_cycle && i_uses_mshr_check && i_set_full);

  cp_mshr_credit_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_check_cycle && i_needs_mshr && 32'(i_mshr_free) < 32'(i_busy_count) + 1);

  cp_wbq_credit_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_check_cycle && i_needs_wbq && 32'(i_wbq_free) < 32'(i_busy_count) + 1);

  cp_opq_credit_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_check_cycle && 32'(i_opq_free) < 2 * 32'(i_busy_count) + 3);

  // FILLS, FORWARDS AND WRITE-BACKS
  cp_fill_held_by_victim_op :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_held_valid && !i_held_may_write && !i_m_rready);

  cp_fill_interleave :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    m_r_take && fill_open_r && i_m_rid != fill_open_id_r);

  cp_forward_before_landed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pin_valid && !i_landed[i_pin_idx]);

  cp_pin_b_same_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pin_valid && i_m_bvalid && i_m_bready && i_m_bid[WBQ_W-1:0] == i_pin_idx);

  cp_second_eviction_same_line :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wbq_alloc_valid && i_older_hit && i_older_b_pending);

  cp_rmw_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_head_valid && i_rmw_hold);

  // ERRORS
  function automatic logic err_seen(input err_event_t [ERR_SOURCES-1:0] events,
                                    input err_kind_e kind);
    logic seen;
    seen = 1'b0;
    for (int source = 0; source < ERR_SOURCES; source++) begin
      if (events[source].valid && events[source].kind == kind) seen = 1'b1;
    end
    return seen;
  endfunction

  cp_tag_ce :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) err_seen(i_err, ERR_TAG_CE));

  cp_tag_ue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) err_seen(i_err, ERR_TAG_UE));

  cp_data_ce :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_corr_valid && i_corr_kind == OP_READ && i_dec_ce != '0);

  cp_data_ue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_corr_valid && i_corr_kind == OP_READ && i_dec_ue != '0);

  cp_poison_partial_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_corr_valid && i_corr_kind == OP_RMW && i_merged_poison != '0);

  cp_poison_full_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_corr_valid && i_corr_kind == OP_RMW && (i_dec_ue & ~i_merged_poison) != '0);

  cp_fill_resp_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) m_r_take && i_m_rresp != RESP_OKAY);

  cp_fill_ruser :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) m_r_take && i_m_ruser != '0);

  cp_wb_ce :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) err_seen(i_err, ERR_WB_CE));

  cp_wb_ue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) err_seen(i_err, ERR_WB_UE));

  cp_wb_bresp_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_m_bvalid && i_m_bready && i_m_bresp != RESP_OKAY);

  cp_err_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_event_any && (i_log_valid || i_event_count > 2'd1));

  cp_err_count_saturate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_event_ce && i_ce_count == '1) || (i_event_ue && i_ue_count == '1));

  // MAINTENANCE AND HINTS
  cp_maint_retry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_maint_done_valid && i_maint_result.retry);

  cp_cleanall_with_misses :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cleanall_busy && i_maint_valid && i_mshr_free != (MSHR_W + 1)'(MSHRS));

  logic peer_clear_same_bank;

  always_comb begin
    peer_clear_same_bank = 1'b0;
    for (int peer = 0; peer < PEERS; peer++) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (i_peer_valid[peer] && i_clear_valid[channel]
            && i_peer_bank[peer] == {2'(channel), i_clear_bank[channel]}) begin
          peer_clear_same_bank = 1'b1;
        end
      end
    end
  end

  cp_peer_clear_same_bank :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) peer_clear_same_bank);

  // UNSUPPORTED AND EXCLUSIVE REQUESTS
  cp_unsupported_each_kind_rd_fixed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ar_take && ar_kind.fixed);
  cp_unsupported_each_kind_rd_reserved :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ar_take && ar_kind.reserved);
  cp_unsupported_each_kind_rd_size :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ar_take && ar_kind.size);
  cp_unsupported_each_kind_rd_len :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ar_take && ar_kind.len);
  cp_unsupported_each_kind_rd_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ar_take && ar_kind.wrap);
  cp_unsupported_each_kind_rd_incr_cross :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ar_take && ar_kind.incr_cross);
  cp_unsupported_each_kind_wr_fixed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) aw_take && aw_kind.fixed);
  cp_unsupported_each_kind_wr_reserved :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) aw_take && aw_kind.reserved);
  cp_unsupported_each_kind_wr_size :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) aw_take && aw_kind.size);
  cp_unsupported_each_kind_wr_len :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) aw_take && aw_kind.len);
  cp_unsupported_each_kind_wr_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) aw_take && aw_kind.wrap);
  cp_unsupported_each_kind_wr_incr_cross :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) aw_take && aw_kind.incr_cross);

  cp_exclusive_rd :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ar_take && i_s_arlock);
  cp_exclusive_wr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) aw_take && i_s_awlock);

  // RESETS
  // Each one needs i_rst_n sampled high in the cycle before, so the random state ahead of the
  // first reset edge never counts.
  cp_reset_mid_r :
  cover property (@(posedge i_clk) (i_rst_n && reads_open_r != '0) ##1 !i_rst_n);

  cp_reset_mid_w :
  cover property (@(posedge i_clk) (i_rst_n && writes_open_r != '0) ##1 !i_rst_n);

  cp_reset_in_init :
  cover property (@(posedge i_clk) (i_rst_n && !i_init_done) ##1 !i_rst_n);

endmodule

// The internal events are taken by hierarchical name from the units below cml_llc, so a
// renamed signal in u_req_in.u_issue, u_tag_pipe, u_data, u_mshr, u_wbq or u_csr shows up
// here as an elaboration error.
bind cml_llc cml_cover_points u_cover_points (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_s_arvalid       (i_s_arvalid),
    .i_s_arready       (o_s_arready),
    .i_s_araddr        (i_s_araddr),
    .i_s_arlen         (i_s_arlen),
    .i_s_arsize        (i_s_arsize),
    .i_s_arburst       (i_s_arburst),
    .i_s_arlock        (i_s_arlock),
    .i_s_awvalid       (i_s_awvalid),
    .i_s_awready       (o_s_awready),
    .i_s_awaddr        (i_s_awaddr),
    .i_s_awlen         (i_s_awlen),
    .i_s_awsize        (i_s_awsize),
    .i_s_awburst       (i_s_awburst),
    .i_s_awlock        (i_s_awlock),
    .i_s_rvalid        (o_s_rvalid),
    .i_s_rready        (i_s_rready),
    .i_s_rlast         (o_s_rlast),
    .i_s_bvalid        (o_s_bvalid),
    .i_s_bready        (i_s_bready),
    .i_m_rvalid        (i_m_rvalid),
    .i_m_rready        (o_m_rready),
    .i_m_rid           (i_m_rid),
    .i_m_rresp         (i_m_rresp),
    .i_m_rlast         (i_m_rlast),
    .i_m_ruser         (i_m_ruser),
    .i_m_bvalid        (i_m_bvalid),
    .i_m_bready        (o_m_bready),
    .i_m_bid           (i_m_bid),
    .i_m_bresp         (i_m_bresp),
    .i_peer_valid      (i_peer_valid),
    .i_peer_bank       (i_peer_bank),
    .i_clear_valid     (i_clear_valid),
    .i_clear_bank      (i_clear_bank),
    .i_init_done       (init_done),
    .i_slot_free       (slot_free),
    .i_pass_valid      (pass_valid),
    .i_pass            (pass),
    .i_merge_full      (mshr_merge_full),
    .i_set_full        (mshr_set_full),
    .i_mshr_free       (mshr_free),
    .i_wbq_free        (wbq_free),
    .i_opq_free        (opq_free),
    .i_pin_valid       (wbq_pin_valid),
    .i_pin_idx         (wbq_pin_idx),
    .i_landed          (wbq_landed),
    .i_wbq_alloc_valid (wbq_alloc_valid),
    .i_maint_valid     (maint_valid),
    .i_maint_done_valid(maint_done_valid),
    .i_maint_result    (maint_result),
    .i_err             (err),
    .i_check_cycle     (u_req_in.u_issue.check_cycle),
    .i_uses_mshr_check (u_req_in.u_issue.uses_mshr_check),
    .i_needs_mshr      (u_req_in.u_issue.needs_mshr),
    .i_needs_wbq       (u_req_in.u_issue.needs_wbq),
    .i_busy_count      (u_req_in.u_issue.busy_count),
    .i_wait_full       (u_req_in.u_issue.wait_full),
    .i_ar_head_valid   (u_req_in.u_issue.i_ar_valid),
    .i_ar_head_blocked (u_req_in.u_issue.ar_blocked),
    .i_pipe_odd        (u_tag_pipe.odd_r),
    .i_x_valid         (u_tag_pipe.x_valid_r),
    .i_x_step          (u_tag_pipe.x_step_r),
    .i_x_hit           (u_tag_pipe.x_hit_r),
    .i_x_pass          (u_tag_pipe.x_pass_r),
    .i_head_valid      (u_data.head_valid),
    .i_head_op         (u_data.head_op),
    .i_step1_valid     (u_data.stage_valid_r[1]),
    .i_step1_op        (u_data.stage_op_r[1]),
    .i_rmw_hold        (u_data.rmw_hold),
    .i_corr_valid      (u_data.corr_valid),
    .i_corr_kind       (u_data.corr_kind),
    .i_dec_ce          (u_data.dec_ce),
    .i_dec_ue          (u_data.dec_ue),
    .i_merged_poison   (u_data.merged_poison),
    .i_held_valid      (u_mshr.held_valid),
    .i_held_may_write  (u_mshr.held_may_write),
    .i_older_hit       (u_wbq.older_hit),
    .i_older_b_pending (!u_wbq.b_done_r[u_wbq.older_idx]),
    .i_event_any       (u_csr.event_any),
    .i_event_count     (u_csr.event_count),
    .i_event_ce        (u_csr.event_ce),
    .i_event_ue        (u_csr.event_ue),
    .i_log_valid       (u_csr.log_valid_r),
    .i_ce_count        (u_csr.ce_count_r),
    .i_ue_count        (u_csr.ue_count_r),
    .i_cleanall_busy   (u_csr.cleanall_busy)
);
