// Formal harness of the write-back buffer at four entries and two lines.
module cml_wbq_formal
  import cml_pkg::*;
#(
    parameter int unsigned ENTRIES     = 4,
    parameter int unsigned FREE_LINE_W = 1   // lines are drawn from a pool of two
) (
    input logic i_clk,
    input logic i_rst_n,

    // TAG PIPELINE
    input logic [FREE_LINE_W-1:0] i_cam_line,
    input logic                   i_pin_valid,
    input logic                   i_alloc_valid,
    input logic [FREE_LINE_W-1:0] i_alloc_line,

    // DATA UNIT
    input logic     i_evict_valid,
    input wbq_idx_t i_evict_idx,
    input logic     i_evict_beat,

    // MISS TRACKERS
    input logic     i_fwd_valid,
    input wbq_idx_t i_fwd_idx,
    input logic     i_fwd_beat,
    input logic     i_unpin_valid,
    input wbq_idx_t i_unpin_idx,

    // MEMORY SLAVE
    input logic              i_m_awready,
    input logic              i_m_wready,
    input logic              i_m_bvalid,
    input logic [M_ID_W-1:0] i_m_bid,
    input logic [       1:0] i_m_bresp
);

  // DEVICE UNDER TEST
  line_addr_t                     cam_line;
  line_addr_t                     alloc_line;
  logic         [        WBQ_W:0] free_count;
  logic                           cam_hit;
  wbq_idx_t                       cam_idx;
  wbq_idx_t                       alloc_idx;
  logic         [WBQ_ENTRIES-1:0] landed;
  logic                           fwd_ready;
  logic                           fwd_rvalid;
  logic         [     BEAT_W-1:0] fwd_rdata;
  beat_poison_t                   fwd_rpoison;
  logic                           awvalid;
  logic         [     M_ID_W-1:0] awid;
  logic         [     ADDR_W-1:0] awaddr;
  logic         [      LEN_W-1:0] awlen;
  logic         [            2:0] awsize;
  logic         [            1:0] awburst;
  logic                           wvalid;
  logic         [ AXI_DATA_W-1:0] wdata;
  logic         [     STRB_W-1:0] wstrb;
  logic                           wlast;
  beat_poison_t                   wuser;
  logic                           bready;
  logic         [WBQ_ENTRIES-1:0] occupied;
  logic                           b_done_valid;
  wbq_idx_t                       b_done_idx;
  logic                           b_done_err;
  err_event_t                     err;

  assign cam_line   = line_addr_t'(i_cam_line);
  assign alloc_line = line_addr_t'(i_alloc_line);

  // The beat banks and the decoder are cut out in the script, so read data and its error flags
  // are free.
  cml_wbq #(
      .ENTRIES(ENTRIES)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_free_count  (free_count),
      .i_cam_line    (cam_line),
      .o_cam_hit     (cam_hit),
      .o_cam_idx     (cam_idx),
      .i_pin_valid   (i_pin_valid),
      .i_pin_idx     (cam_idx),
      .o_alloc_idx   (alloc_idx),
      .i_alloc_valid (i_alloc_valid),
      .i_alloc_line  (alloc_line),
      .i_evict_valid (i_evict_valid),
      .i_evict_idx   (i_evict_idx),
      .i_evict_beat  (i_evict_beat),
      .i_evict_data  ('0),
      .o_landed      (landed),
      .i_fwd_valid   (i_fwd_valid),
      .i_fwd_idx     (i_fwd_idx),
      .i_fwd_beat    (i_fwd_beat),
      .o_fwd_ready   (fwd_ready),
      .o_fwd_rvalid  (fwd_rvalid),
      .o_fwd_rdata   (fwd_rdata),
      .o_fwd_rpoison (fwd_rpoison),
      .i_unpin_valid (i_unpin_valid),
      .i_unpin_idx   (i_unpin_idx),
      .o_m_awvalid   (awvalid),
      .i_m_awready   (i_m_awready),
      .o_m_awid      (awid),
      .o_m_awaddr    (awaddr),
      .o_m_awlen     (awlen),
      .o_m_awsize    (awsize),
      .o_m_awburst   (awburst),
      .o_m_wvalid    (wvalid),
      .i_m_wready    (i_m_wready),
      .o_m_wdata     (wdata),
      .o_m_wstrb     (wstrb),
      .o_m_wlast     (wlast),
      .o_m_wuser     (wuser),
      .i_m_bvalid    (i_m_bvalid),
      .o_m_bready    (bready),
      .i_m_bid       (i_m_bid),
      .i_m_bresp     (i_m_bresp),
      .o_occupied    (occupied),
      .o_b_done_valid(b_done_valid),
      .o_b_done_idx  (b_done_idx),
      .o_b_done_err  (b_done_err),
      .o_err         (err)
  );

  // RESET
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // RULES OF THE OTHER UNITS
  // The rules read the buffer's own shadow state (pins, beats written, AW and W sent, B seen),
  // so the harness keeps no second copy.
  logic                   fwd_hold_r;
  wbq_idx_t               fwd_idx_r;
  logic                   fwd_beat_r;
  logic                   b_hold_r;
  logic     [ M_ID_W-1:0] bid_r;
  logic     [        1:0] bresp_r;
  logic                   b_take;
  wbq_idx_t               b_idx;
  logic                   pin_ok;
  logic                   evict_ok;
  logic                   fwd_ok;
  logic                   unpin_ok;
  logic                   b_ok;
  logic     [ENTRIES-1:0] waiting_b;  // allocated, B not yet returned

  assign b_take    = i_m_bvalid && bready;
  assign b_idx     = wbq_idx_t'(i_m_bid);
  assign waiting_b = u_dut.valid_r & ~u_dut.b_seen_r;

  always_comb begin
    pin_ok   = 1'b0;
    evict_ok = 1'b0;
    fwd_ok   = 1'b0;
    unpin_ok = 1'b0;
    b_ok     = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (cam_idx == wbq_idx_t'(e)) pin_ok = cam_hit && !u_dut.pinned_r[e];
      if (i_evict_idx == wbq_idx_t'(e)) begin
        evict_ok = waiting_b[e] && !u_dut.beat_in_r[i_evict_beat][e];
      end
      if (i_fwd_idx == wbq_idx_t'(e)) begin
        fwd_ok = u_dut.pinned_r[e] && u_dut.beat_in_r[0][e] && u_dut.beat_in_r[1][e];
      end
      if (i_unpin_idx == wbq_idx_t'(e)) unpin_ok = u_dut.pinned_r[e];
      if (i_m_bid == M_ID_W'(e)) begin
        b_ok = waiting_b[e] && u_dut.aw_done_r[e] && u_dut.w_count_r[e] == 2'd2;
      end
    end
  end

  // A pin comes from a T1 lookup that hit, and one tracker at a time fills from an entry. The
  // tracker reads both beats of a landed entry and then unpins it.
  assume property (@(posedge i_clk) !i_rst_n || !i_pin_valid || pin_ok);
  assume property (@(posedge i_clk) !i_rst_n || !i_alloc_valid || free_count != '0);
  assume property (@(posedge i_clk) !i_rst_n || !i_evict_valid || evict_ok);
  assume property (@(posedge i_clk) !i_rst_n || !i_fwd_valid || fwd_ok);
  assume property (@(posedge i_clk)
    !i_rst_n || !fwd_hold_r || (i_fwd_valid && i_fwd_idx == fwd_idx_r && i_fwd_beat == fwd_beat_r));
  assume property (@(posedge i_clk)
    !i_rst_n || !i_unpin_valid || (unpin_ok && !(i_fwd_valid && i_fwd_idx == i_unpin_idx) &&
    !(i_pin_valid && cam_idx == i_unpin_idx)));

  // The slave answers a write once it has the AW and the whole W burst, and holds B.
  assume property (@(posedge i_clk) !i_rst_n || !i_m_bvalid || b_ok);
  assume property (@(posedge i_clk)
    !i_rst_n || !b_hold_r || (i_m_bvalid && i_m_bid == bid_r && i_m_bresp == bresp_r));

  always_ff @(posedge i_clk) begin
    fwd_idx_r  <= i_fwd_idx;
    fwd_beat_r <= i_fwd_beat;
    bid_r      <= i_m_bid;
    bresp_r    <= i_m_bresp;
    if (!i_rst_n) begin
      fwd_hold_r <= 1'b0;
      b_hold_r   <= 1'b0;
    end else begin
      fwd_hold_r <= i_fwd_valid && !fwd_ready;
      b_hold_r   <= i_m_bvalid && !bready;
    end
  end

  // REACHABILITY
  logic [ENTRIES-1:0] dep_seen_r;  // the entry's AW had to wait for an older B
  logic [ENTRIES-1:0] alloc_mask;

  assign alloc_mask = ENTRIES'(i_alloc_valid) << alloc_idx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) dep_seen_r <= '0;
    else dep_seen_r <= (dep_seen_r | (u_dut.valid_r & u_dut.dep_r)) & ~alloc_mask;
  end

  c_pin_meets_b :
  cover property (@(posedge i_clk) i_rst_n && i_pin_valid && b_take && b_idx == cam_idx);
  c_unpin_frees :
  cover property (@(posedge i_clk)
    i_rst_n && i_unpin_valid && !waiting_b[i_unpin_idx] && !i_alloc_valid);
  c_second_eviction_waits :
  cover property (@(posedge i_clk) i_rst_n && awvalid && i_m_awready && dep_seen_r[wbq_idx_t'(awid)]);
  c_forward :
  cover property (@(posedge i_clk) i_rst_n && fwd_rvalid);
  c_full :
  cover property (@(posedge i_clk) i_rst_n && free_count == '0);
  c_b_error :
  cover property (@(posedge i_clk) i_rst_n && b_take && i_m_bresp != RESP_OKAY);
  c_two_wait_for_b :
  cover property (@(posedge i_clk) i_rst_n && $countones(u_dut.valid_r & u_dut.dep_r) == 2);

endmodule
