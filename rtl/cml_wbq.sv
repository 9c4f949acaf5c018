// Write-back buffer and AXI4 write master.
module cml_wbq
  import cml_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    output logic [WBQ_W:0] o_free_count,

    // LOOKUP AND PIN AT T1
    input  line_addr_t i_cam_line,
    output logic       o_cam_hit,
    output wbq_idx_t   o_cam_idx,
    input  logic       i_pin_valid,
    input  wbq_idx_t   i_pin_idx,

    // ALLOCATE AT W
    output wbq_idx_t   o_alloc_idx,
    input  logic       i_alloc_valid,
    input  line_addr_t i_alloc_line,

    // VICTIM DATA
    input logic                      i_evict_valid,
    input wbq_idx_t                  i_evict_idx,
    input logic                      i_evict_beat,
    input logic     [BEAT_ECC_W-1:0] i_evict_data,

    // FORWARD TO MSHR FILLS
    output logic         [WBQ_ENTRIES-1:0] o_landed,
    input  logic                           i_fwd_valid,
    input  wbq_idx_t                       i_fwd_idx,
    input  logic                           i_fwd_beat,
    output logic                           o_fwd_ready,
    output logic                           o_fwd_rvalid,
    output logic         [     BEAT_W-1:0] o_fwd_rdata,
    output beat_poison_t                   o_fwd_rpoison,
    input  logic                           i_unpin_valid,
    input  wbq_idx_t                       i_unpin_idx,

    // AXI4 MASTER AW
    output logic              o_m_awvalid,
    input  logic              i_m_awready,
    output logic [M_ID_W-1:0] o_m_awid,
    output logic [ADDR_W-1:0] o_m_awaddr,
    output logic [ LEN_W-1:0] o_m_awlen,
    output logic [       2:0] o_m_awsize,
    output logic [       1:0] o_m_awburst,

    // AXI4 MASTER W
    output logic                          o_m_wvalid,
    input  logic                          i_m_wready,
    output logic         [AXI_DATA_W-1:0] o_m_wdata,
    output logic         [    STRB_W-1:0] o_m_wstrb,
    output logic                          o_m_wlast,
    output beat_poison_t                  o_m_wuser,

    // AXI4 MASTER B
    input  logic              i_m_bvalid,
    output logic              o_m_bready,
    input  logic [M_ID_W-1:0] i_m_bid,
    input  logic [       1:0] i_m_bresp,

    // MAINTENANCE TRACKING
    output logic     [WBQ_ENTRIES-1:0] o_occupied,
    output logic                       o_b_done_valid,
    output wbq_idx_t                   o_b_done_idx,
    output logic                       o_b_done_err,

    // ERRORS
    output err_event_t o_err
);

  // SIZES
  localparam int unsigned ENTRY_COUNT_W = WBQ_W + 1;
  localparam int unsigned WBUF_DEPTH = 2;
  localparam int unsigned WBUF_COUNT_W = $clog2(WBUF_DEPTH + 1);
  localparam int unsigned WBUF_W = BEAT_W + WORDS_PER_BEAT + 1 + WBQ_W;

  // ENTRY STATE
  logic [WBQ_ENTRIES-1:0] valid_r;  // allocated
  logic [WBQ_ENTRIES-1:0] fwd_r;  // newest entry of its line, the only one the CAM finds
  logic [WBQ_ENTRIES-1:0] pin_r;
  logic [WBQ_ENTRIES-1:0] landed_r[BEATS];
  logic [WBQ_ENTRIES-1:0] aw_sent_r;
  logic [WBQ_ENTRIES-1:0] w_sent_r;
  logic [WBQ_ENTRIES-1:0] b_done_r;  // B returned while pinned
  logic [WBQ_ENTRIES-1:0] dep_r;  // AW waits for the B of an older entry of the line
  wbq_idx_t dep_idx_r[WBQ_ENTRIES];
  line_addr_t line_r[WBQ_ENTRIES];

  // FREE LIST
  always_comb begin
    o_alloc_idx  = '0;
    o_free_count = '0;
    for (int e = WBQ_ENTRIES - 1; e >= 0; e--) begin
      if (!valid_r[e]) begin
        o_alloc_idx  = wbq_idx_t'(e);
        o_free_count = o_free_count + 1'b1;
      end
    end
  end

  // LINE CAMS
  // The T1 lookup and the allocation each compare against every entry of their line.
  logic     [WBQ_ENTRIES-1:0] cam_match;
  logic     [WBQ_ENTRIES-1:0] older_match;
  logic                       older_hit;
  wbq_idx_t                   older_idx;

  always_comb begin
    o_cam_hit = 1'b0;
    o_cam_idx = '0;
    older_hit = 1'b0;
    older_idx = '0;
    for (int e = 0; e < WBQ_ENTRIES; e++) begin
      cam_match[e]   = valid_r[e] && fwd_r[e] && (line_r[e] == i_cam_line);
      older_match[e] = valid_r[e] && fwd_r[e] && (line_r[e] == i_alloc_line);
      if (cam_match[e]) begin
        o_cam_hit = 1'b1;
        o_cam_idx = wbq_idx_t'(e);
      end
      if (older_match[e]) begin
        older_hit = 1'b1;
        older_idx = wbq_idx_t'(e);
      end
    end
  end

  // B CHANNEL
  logic     b_take;
  wbq_idx_t b_idx;
  logic     err_held_r;

  assign o_m_bready = i_rst_n && !err_held_r;
  assign b_take     = i_m_bvalid && o_m_bready;
  assign b_idx      = i_m_bid[WBQ_W-1:0];

  // AW ORDER
  logic                         aw_take;
  logic                         aw_empty;
  wbq_idx_t                     aw_head;
  logic                         unused_aw_full;
  logic     [ENTRY_COUNT_W-1:0] unused_aw_count;

  cml_fifo #(
      .WIDTH(WBQ_W),
      .DEPTH(WBQ_ENTRIES)
  ) u_aw_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_alloc_valid),
      .i_data (o_alloc_idx),
      .i_pop  (aw_take),
      .o_data (aw_head),
      .o_empty(aw_empty),
      .o_full (unused_aw_full),
      .o_count(unused_aw_count)
  );

  // The head holds the entries behind it until its data has landed and any older entry of its
  // line has its B, so the two writes of a line reach memory in order.
  assign o_m_awvalid = i_rst_n && !aw_empty && landed_r[0][aw_head] && landed_r[1][aw_head]
                     && !dep_r[aw_head];
  assign o_m_awid = M_ID_W'(aw_head);
  assign o_m_awaddr = {line_r[aw_head], OFFSET_W'(0)};
  assign o_m_awlen = LEN_W'(BEATS - 1);
  assign o_m_awsize = AXI_SIZE_32B;
  assign o_m_awburst = BURST_INCR;
  assign aw_take = o_m_awvalid && i_m_awready;

  // W ORDER
  logic                         w_read;
  logic                         w_read_last;
  logic                         w_beat_r;
  logic                         wq_empty;
  wbq_idx_t                     wq_head;
  logic                         unused_wq_full;
  logic     [ENTRY_COUNT_W-1:0] unused_wq_count;

  assign w_read_last = w_read && w_beat_r;

  cml_fifo #(
      .WIDTH(WBQ_W),
      .DEPTH(WBQ_ENTRIES)
  ) u_w_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_take),
      .i_data (aw_head),
      .i_pop  (w_read_last),
      .o_data (wq_head),
      .o_empty(wq_empty),
      .o_full (unused_wq_full),
      .o_count(unused_wq_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) w_beat_r <= 1'b0;
    else if (w_read) w_beat_r <= !w_beat_r;
  end

  // BEAT BANK PORTS
  // Evict writes always win. One read per cycle is granted, a forward before a W beat.
  logic                        fwd_grant;
  logic     [WBUF_COUNT_W-1:0] wbuf_used_r;  // W beats buffered or being read
  logic     [       BEATS-1:0] bank_en;
  logic     [       BEATS-1:0] bank_we;
  wbq_idx_t                    bank_addr                                      [BEATS];
  logic     [  BEAT_ECC_W-1:0] bank_rdata                                     [BEATS];

  assign o_fwd_ready = i_rst_n && !err_held_r && !(i_evict_valid && i_evict_beat == i_fwd_beat);
  assign fwd_grant = i_fwd_valid && o_fwd_ready;
  assign w_read = i_rst_n && !wq_empty && !fwd_grant && !err_held_r
                && (wbuf_used_r != WBUF_COUNT_W'(WBUF_DEPTH))
                && !(i_evict_valid && i_evict_beat == w_beat_r);

  always_comb begin
    for (int b = 0; b < BEATS; b++) begin
      bank_we[b] = i_evict_valid && (i_evict_beat == 1'(b));
      bank_en[b]   = i_rst_n && (bank_we[b] || (fwd_grant && i_fwd_beat == 1'(b))
                                 || (w_read && w_beat_r == 1'(b)));
      bank_addr[b] = bank_we[b] ? i_evict_idx : (fwd_grant ? i_fwd_idx : wq_head);
    end
  end

  for (genvar b = 0; b < BEATS; b++) begin : g_bank
    cml_sram_1p #(
        .DEPTH(WBQ_ENTRIES),
        .WIDTH(BEAT_ECC_W)
    ) u_sram (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_addr[b]),
        .i_wdata(i_evict_data),
        .o_rdata(bank_rdata[b])
    );
  end

  // READ RETURN AND CORRECTION
  logic                      read_valid_r;
  logic                      read_fwd_r;
  logic                      read_bank_r;
  wbq_idx_t                  read_entry_r;
  logic         [BEAT_W-1:0] dec_data;
  beat_poison_t              dec_ce;
  beat_poison_t              dec_ue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) read_valid_r <= 1'b0;
    else read_valid_r <= fwd_grant || w_read;
  end

  always_ff @(posedge i_clk) begin
    read_fwd_r   <= fwd_grant;
    read_bank_r  <= fwd_grant ? i_fwd_beat : w_beat_r;
    read_entry_r <= fwd_grant ? i_fwd_idx : wq_head;
  end

  cml_data_beat_dec u_dec (
      .i_beat(read_bank_r ? bank_rdata[1] : bank_rdata[0]),
      .o_data(dec_data),
      .o_ce  (dec_ce),
      .o_ue  (dec_ue)
  );

  assign o_fwd_rvalid  = read_valid_r && read_fwd_r;
  assign o_fwd_rdata   = dec_data;
  assign o_fwd_rpoison = dec_ue;

  // W OUTPUT BUFFER
  logic                        wbuf_push;
  logic                        wbuf_empty;
  logic                        w_take;
  wbq_idx_t                    w_entry;
  logic     [      WBUF_W-1:0] wbuf_out;
  logic                        unused_wbuf_full;
  logic     [WBUF_COUNT_W-1:0] unused_wbuf_count;

  assign wbuf_push = read_valid_r && !read_fwd_r;

  cml_fifo #(
      .WIDTH(WBUF_W),
      .DEPTH(WBUF_DEPTH)
  ) u_wbuf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (wbuf_push),
      .i_data ({dec_data, dec_ue, read_bank_r, read_entry_r}),
      .i_pop  (w_take),
      .o_data (wbuf_out),
      .o_empty(wbuf_empty),
      .o_full (unused_wbuf_full),
      .o_count(unused_wbuf_count)
  );

  assign o_m_wvalid = i_rst_n && !wbuf_empty;
  assign {o_m_wdata, o_m_wuser, o_m_wlast, w_entry} = wbuf_out;
  assign o_m_wstrb = '1;
  assign w_take = o_m_wvalid && i_m_wready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wbuf_used_r <= '0;
    else begin
      wbuf_used_r <= wbuf_used_r + WBUF_COUNT_W'(w_read) - WBUF_COUNT_W'(w_take);
    end
  end

  // ENTRY UPDATE
  // A pin set in this cycle wins over a B of the same cycle: the entry stays until the unpin.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      fwd_r     <= '0;
      pin_r     <= '0;
      landed_r  <= '{default: '0};
      aw_sent_r <= '0;
      w_sent_r  <= '0;
      b_done_r  <= '0;
      dep_r     <= '0;
    end else begin
      for (int e = 0; e < WBQ_ENTRIES; e++) begin
        logic alloc;
        logic b_here;
        logic pin_next;
        logic b_next;
        alloc = i_alloc_valid && (o_alloc_idx == wbq_idx_t'(e));
        b_here = b_take && (b_idx == wbq_idx_t'(e));
        pin_next = (pin_r[e] || (i_pin_valid && i_pin_idx == wbq_idx_t'(e)))
                 && !(i_unpin_valid && i_unpin_idx == wbq_idx_t'(e));
        b_next = b_done_r[e] || b_here;

        if (alloc) begin
          valid_r[e]     <= 1'b1;
          fwd_r[e]       <= 1'b1;
          pin_r[e]       <= 1'b0;
          landed_r[0][e] <= 1'b0;
          landed_r[1][e] <= 1'b0;
          aw_sent_r[e]   <= 1'b0;
          w_sent_r[e]    <= 1'b0;
          b_done_r[e]    <= 1'b0;
          dep_r[e]       <= older_hit && !b_done_r[older_idx] && !(b_take && b_idx == older_idx);
        end else begin
          pin_r[e]    <= pin_next;
          b_done_r[e] <= b_next;
          if (valid_r[e] && b_next && !pin_next) begin
            valid_r[e] <= 1'b0;
            fwd_r[e]   <= 1'b0;
          end
          if (i_alloc_valid && older_match[e]) fwd_r[e] <= 1'b0;
          if (i_evict_valid && i_evict_idx == wbq_idx_t'(e)) landed_r[i_evict_beat][e] <= 1'b1;
          if (aw_take && aw_head == wbq_idx_t'(e)) aw_sent_r[e] <= 1'b1;
          if (w_take && o_m_wlast && w_entry == wbq_idx_t'(e)) w_sent_r[e] <= 1'b1;
          if (b_take && b_idx == dep_idx_r[e]) dep_r[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      line_r[o_alloc_idx]    <= i_alloc_line;
      dep_idx_r[o_alloc_idx] <= older_idx;
    end
  end

  assign o_landed   = valid_r & landed_r[0] & landed_r[1];
  assign o_occupied = valid_r & ~b_done_r;

  // B DONE AND ERROR EVENTS
  // One decode per cycle can raise a CE or UE event. A B error that meets one is held, with BREADY
  // and new reads stopped, and goes out in a following cycle, so no event is lost.
  err_event_t b_event;
  err_event_t dec_event;
  err_event_t err_held_event_r;
  err_event_t err_r;

  always_comb begin
    b_event         = '0;
    b_event.valid   = b_take && (i_m_bresp != RESP_OKAY);
    b_event.kind    = ERR_WB_RESP;
    b_event.line    = line_r[b_idx];

    dec_event       = '0;
    dec_event.valid = read_valid_r && (dec_ce != '0 || dec_ue != '0);
    dec_event.kind  = (dec_ue != '0) ? ERR_WB_UE : ERR_WB_CE;
    dec_event.line  = line_r[read_entry_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r            <= '0;
      err_held_r       <= 1'b0;
      err_held_event_r <= '0;
      o_b_done_valid   <= 1'b0;
      o_b_done_idx     <= '0;
      o_b_done_err     <= 1'b0;
    end else begin
      o_b_done_valid <= b_take;
      o_b_done_idx   <= b_idx;
      o_b_done_err   <= (i_m_bresp != RESP_OKAY);
      if (dec_event.valid) begin
        err_r <= dec_event;
        if (b_event.valid) begin
          err_held_r       <= 1'b1;
          err_held_event_r <= b_event;
        end
      end else if (err_held_r) begin
        err_r      <= err_held_event_r;
        err_held_r <= 1'b0;
      end else begin
        err_r <= b_event;
      end
    end
  end

  assign o_err = err_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [WBQ_ENTRIES-1:0] same_line_fwd[WBQ_ENTRIES];

  always_comb begin
    for (int e = 0; e < WBQ_ENTRIES; e++) begin
      for (int f = 0; f < WBQ_ENTRIES; f++) begin
        same_line_fwd[e][f] = valid_r[f] && fwd_r[f] && (line_r[f] == line_r[e]);
      end
    end
  end

  for (genvar e = 0; e < WBQ_ENTRIES; e++) begin : g_entry_check
    a_one_fwd_per_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[e] && fwd_r[e] |-> $countones(
        same_line_fwd[e]
    ) == 1);
  end

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_awvalid && !i_m_awready
    |=> o_m_awvalid && $stable(
      {o_m_awid, o_m_awaddr, o_m_awlen, o_m_awsize, o_m_awburst}
  ));
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_wvalid && !i_m_wready
    |=> o_m_wvalid && $stable(
      {o_m_wdata, o_m_wstrb, o_m_wlast, o_m_wuser}
  ));
  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_take |-> valid_r[w_entry] && aw_sent_r[w_entry] && !w_sent_r[w_entry]);
  a_w_in_aw_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_read |-> aw_sent_r[wq_head] && !w_sent_r[wq_head]);
  a_b_for_busy_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_take |-> i_m_bid[M_ID_W-1:WBQ_W] == '0 && valid_r[b_idx] && w_sent_r[b_idx]
               && !b_done_r[b_idx]);
  a_alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !valid_r[o_alloc_idx]);
  a_pin_fwd_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pin_valid |-> valid_r[i_pin_idx] && fwd_r[i_pin_idx] && !pin_r[i_pin_idx]);
  a_unpin_pinned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_unpin_valid |-> valid_r[i_unpin_idx] && pin_r[i_unpin_idx]
                      && !(i_pin_valid && i_pin_idx == i_unpin_idx));
  a_evict_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evict_valid |-> valid_r[i_evict_idx] && !landed_r[i_evict_beat][i_evict_idx]);
  a_fwd_landed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fwd_valid |-> o_landed[i_fwd_idx]);
  a_wbuf_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wbuf_used_r <= WBUF_COUNT_W'(WBUF_DEPTH));
`endif

endmodule
