// Write-back buffer and AXI4 write master.
module cml_wbq
  import cml_pkg::*;
#(
    parameter int unsigned ENTRIES = WBQ_ENTRIES
) (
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
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned ENTRY_COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned WBUF_DEPTH = 2;
  localparam int unsigned WBUF_COUNT_W = $clog2(WBUF_DEPTH + 1);
  localparam int unsigned WBUF_W = BEAT_W + WORDS_PER_BEAT + 1 + WBQ_W;

  // ENTRY STATE
  logic [ENTRIES-1:0] valid_r;  // allocated
  logic [ENTRIES-1:0] fwd_r;  // newest entry of its line, the only one the CAM finds
  logic [ENTRIES-1:0] pin_r;
  logic [ENTRIES-1:0] landed_r[BEATS];
  logic [ENTRIES-1:0] aw_sent_r;
  logic [ENTRIES-1:0] w_sent_r;
  logic [ENTRIES-1:0] b_done_r;  // B returned while pinned
  logic [ENTRIES-1:0] dep_r;  // AW waits for the B of an older entry of the line
  wbq_idx_t dep_idx_r[ENTRIES];
  line_addr_t line_r[ENTRIES];

  // FREE LIST
  always_comb begin
    o_alloc_idx  = '0;
    o_free_count = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!valid_r[e]) begin
        o_alloc_idx  = wbq_idx_t'(e);
        o_free_count = o_free_count + 1'b1;
      end
    end
  end

  // LINE CAMS
  // The T1 lookup and the allocation each compare against every entry of their line. Only one
  // forwarding entry can hold a line (a_one_fwd_per_line), so each index is an OR of the
  // matching entries' numbers instead of a priority encode, which keeps the lookup shallow.
  logic     [ENTRIES-1:0] cam_match;
  logic     [ENTRIES-1:0] older_match;
  logic                   older_hit;
  wbq_idx_t               older_idx;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      cam_match[e]   = valid_r[e] && fwd_r[e] && (line_r[e] == i_cam_line);
      older_match[e] = valid_r[e] && fwd_r[e] && (line_r[e] == i_alloc_line);
    end
    o_cam_hit = |cam_match;
    older_hit = |older_match;
    for (int b = 0; b < WBQ_W; b++) begin
      o_cam_idx[b] = 1'b0;
      older_idx[b] = 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (((e >> b) & 1) != 0) begin
          o_cam_idx[b] = o_cam_idx[b] | cam_match[e];
          older_idx[b] = older_idx[b] | older_match[e];
        end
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
      .DEPTH(ENTRIES)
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
      .DEPTH(ENTRIES)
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
        .DEPTH(ENTRIES),
        .WIDTH(BEAT_ECC_W)
    ) u_sram (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_addr[b][ENTRY_W-1:0]),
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
      for (int e = 0; e < ENTRIES; e++) begin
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
  // Shadow of each entry, as seen at the ports
  logic [ENTRIES-1:0] was_valid_r;
  logic [ENTRIES-1:0] pinned_r;  // pin taken and not yet given back
  logic [ENTRIES-1:0] beat_in_r[BEATS];  // victim beat written
  logic [ENTRIES-1:0] aw_done_r;
  logic [1:0] w_reads_r[ENTRIES];  // beats read from the banks for W
  logic [1:0] w_count_r[ENTRIES];  // W beats sent
  logic [ENTRIES-1:0] b_seen_r;
  logic [ENTRIES-1:0] older_r[ENTRIES];  // entries allocated before this one
  line_addr_t alloc_line_r[ENTRIES];

  // History for the hold checks
  logic aw_hold_r;
  logic [ADDR_W-1:0] aw_addr_held_r;
  logic [M_ID_W-1:0] aw_id_held_r;
  logic w_hold_r;
  logic [WBUF_W-1:0] w_held_r;

  // Violations
  logic fwd_line_shared;
  logic cam_stale;
  logic cam_missed;
  logic freed_early;
  logic kept_late;
  logic aw_too_early;
  logic aw_out_of_order;
  logic w_out_of_order;
  logic aw_bad;
  logic w_bad;
  logic w_read_bad;
  logic b_bad;
  logic evict_bad;
  logic fwd_bad;
  logic pin_bad;
  logic unpin_bad;
  logic state_bad;
  logic order_bad;
  logic aw_queue_bad;
  logic w_queue_bad;
  logic beats_bad;
  logic same_line_bad;
  logic [WBQ_W:0] w_queue_size;
  logic [1:0] in_flight[ENTRIES];

  always_comb begin
    fwd_line_shared = 1'b0;
    cam_stale       = 1'b0;
    cam_missed      = 1'b0;
    freed_early     = 1'b0;
    kept_late       = 1'b0;
    aw_too_early    = 1'b0;
    aw_out_of_order = 1'b0;
    w_out_of_order  = 1'b0;
    aw_bad          = 1'b0;
    w_bad           = 1'b0;
    w_read_bad      = 1'b0;
    b_bad           = b_take && (32'(i_m_bid) >= ENTRIES);
    evict_bad       = i_evict_valid && (32'(i_evict_idx) >= ENTRIES);
    fwd_bad         = i_fwd_valid && (32'(i_fwd_idx) >= ENTRIES);
    pin_bad         = i_pin_valid && (32'(i_pin_idx) >= ENTRIES);
    unpin_bad       = i_unpin_valid && (32'(i_unpin_idx) >= ENTRIES);
    state_bad       = 1'b0;
    order_bad       = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      for (int f = e + 1; f < ENTRIES; f++) begin
        if (valid_r[e] && fwd_r[e] && valid_r[f] && fwd_r[f] && line_r[e] == line_r[f]) begin
          fwd_line_shared = 1'b1;
        end
      end

      // Entry flags agree with what the ports have seen
      if (valid_r[e]) begin
        if (pin_r[e] != pinned_r[e] || landed_r[0][e] != beat_in_r[0][e] ||
            landed_r[1][e] != beat_in_r[1][e] || aw_sent_r[e] != aw_done_r[e] ||
            b_done_r[e] != b_seen_r[e] || line_r[e] != alloc_line_r[e] ||
            w_sent_r[e] != (w_count_r[e] == 2'd2) || w_count_r[e] > 2'd2 ||
            (w_count_r[e] != '0 && !aw_done_r[e]) || (b_seen_r[e] && w_count_r[e] != 2'd2) ||
            (aw_done_r[e] && !(beat_in_r[0][e] && beat_in_r[1][e]))) begin
          state_bad = 1'b1;
        end
      end else if (pin_r[e] || fwd_r[e] || pinned_r[e] || dep_r[e]) begin
        state_bad = 1'b1;
      end

      // Allocation age is a strict order, and AWs leave in it
      for (int f = 0; f < ENTRIES; f++) begin
        if (valid_r[e] && valid_r[f] && e != f && older_r[e][f] == older_r[f][e]) order_bad = 1'b1;
        if (valid_r[e] && valid_r[f] && older_r[e][f] && aw_done_r[e] && !aw_done_r[f]) begin
          order_bad = 1'b1;
        end
        for (int g = 0; g < ENTRIES; g++) begin
          if (valid_r[e] && valid_r[f] && valid_r[g] && older_r[e][f] && older_r[f][g] &&
              !older_r[e][g]) begin
            order_bad = 1'b1;
          end
        end
      end
      if (valid_r[e] && older_r[e][e]) order_bad = 1'b1;

      // A lookup finds the newest entry of a line that memory does not have yet
      if (o_cam_hit && o_cam_idx != wbq_idx_t'(e) && valid_r[e] && older_r[e][o_cam_idx] &&
          alloc_line_r[e] == i_cam_line) begin
        cam_stale = 1'b1;
      end
      if (o_cam_hit && o_cam_idx == wbq_idx_t'(e) && !(valid_r[e] && alloc_line_r[e] == i_cam_line)) begin
        cam_stale = 1'b1;
      end
      if (!o_cam_hit && valid_r[e] && !b_seen_r[e] && alloc_line_r[e] == i_cam_line)
        cam_missed = 1'b1;

      // An entry is freed after its B with no pin left, and not later
      if (was_valid_r[e] && !valid_r[e] &&
          !(b_seen_r[e] && !pinned_r[e] && aw_done_r[e] && w_count_r[e] == 2'd2)) begin
        freed_early = 1'b1;
      end
      if (valid_r[e] && b_seen_r[e] && !pinned_r[e]) kept_late = 1'b1;

      if (aw_head == wbq_idx_t'(e)) begin
        if (o_m_awvalid && (o_m_awaddr != {alloc_line_r[e], OFFSET_W'(0)})) aw_bad = 1'b1;
        if (aw_take && !(valid_r[e] && !aw_done_r[e])) aw_bad = 1'b1;
        for (int f = 0; f < ENTRIES; f++) begin
          if (aw_take && older_r[e][f] && valid_r[f] && !b_seen_r[f] &&
              alloc_line_r[f] == alloc_line_r[e]) begin
            aw_too_early = 1'b1;
          end
          if (aw_take && older_r[e][f] && valid_r[f] && !aw_done_r[f]) aw_out_of_order = 1'b1;
        end
      end
      if (w_take && w_entry == wbq_idx_t'(e)) begin
        for (int f = 0; f < ENTRIES; f++) begin
          if (older_r[e][f] && valid_r[f] && aw_done_r[f] && w_count_r[f] != 2'd2) begin
            w_out_of_order = 1'b1;
          end
        end
        if (!(valid_r[e] && aw_done_r[e] && w_count_r[e] < 2'd2 &&
              o_m_wlast == w_count_r[e][0] && aw_sent_r[e] && !w_sent_r[e])) begin
          w_bad = 1'b1;
        end
      end
      if (w_read && wq_head == wbq_idx_t'(e)) begin
        if (!(aw_sent_r[e] && !w_sent_r[e] && beat_in_r[w_beat_r][e])) w_read_bad = 1'b1;
      end
      if (b_take && b_idx == wbq_idx_t'(e)) begin
        if (!(valid_r[e] && w_count_r[e] == 2'd2 && !b_seen_r[e] && w_sent_r[e] && !b_done_r[e]))
          b_bad = 1'b1;
      end
      if (i_evict_valid && i_evict_idx == wbq_idx_t'(e)) begin
        if (!valid_r[e] || beat_in_r[i_evict_beat][e]) evict_bad = 1'b1;
      end
      if (i_fwd_valid && i_fwd_idx == wbq_idx_t'(e)) begin
        if (!(pinned_r[e] && beat_in_r[0][e] && beat_in_r[1][e])) fwd_bad = 1'b1;
      end
      if (i_pin_valid && i_pin_idx == wbq_idx_t'(e)) begin
        if (!(valid_r[e] && fwd_r[e] && !pinned_r[e])) pin_bad = 1'b1;
      end
      if (i_unpin_valid && i_unpin_idx == wbq_idx_t'(e)) begin
        if (!pinned_r[e] || (i_pin_valid && i_pin_idx == i_unpin_idx)) unpin_bad = 1'b1;
      end
    end
  end

  // Queue contents and beats in flight
  always_comb begin
    wbq_idx_t slot_entry;
    wbq_idx_t previous;
    logic     slot_bank;
    logic     newer;
    logic     found;
    logic     earlier;
    int       pointer;

    aw_queue_bad  = 1'b0;
    w_queue_bad   = 1'b0;
    beats_bad     = 1'b0;
    same_line_bad = 1'b0;
    newer         = 1'b0;
    found         = 1'b0;
    earlier       = 1'b0;
    w_queue_size  = '0;
    previous      = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      in_flight[e] = '0;
      if (valid_r[e] && aw_done_r[e] && w_reads_r[e] != 2'd2) w_queue_size = w_queue_size + 1'b1;
      if (valid_r[e] && (w_reads_r[e] > 2'd2 || w_count_r[e] > w_reads_r[e] ||
                         (w_reads_r[e] != '0 && !aw_done_r[e]))) begin
        beats_bad = 1'b1;
      end
      for (int f = 0; f < ENTRIES; f++) begin
        if (valid_r[e] && valid_r[f] && older_r[e][f] && w_reads_r[e] != '0 &&
            w_reads_r[f] != 2'd2) begin
          beats_bad = 1'b1;
        end
      end
    end

    // AW queue: every entry waiting for its AW, oldest first
    for (int k = 0; k < ENTRIES; k++) begin
      pointer = int'(u_aw_order.head_r) + k;
      if (pointer >= ENTRIES) pointer = pointer - ENTRIES;
      slot_entry = '0;
      for (int p = 0; p < ENTRIES; p++) begin
        if (pointer == p) slot_entry = u_aw_order.storage[p];
      end
      if (32'(unused_aw_count) > k) begin
        if (32'(slot_entry) >= ENTRIES || !valid_r[slot_entry] || aw_done_r[slot_entry]) begin
          aw_queue_bad = 1'b1;
        end
        if (k > 0 && !older_r[slot_entry][previous]) aw_queue_bad = 1'b1;
      end
      previous = slot_entry;
    end

    // W queue: every entry with its AW sent and a beat still to read, oldest first
    if (unused_wq_count != w_queue_size[ENTRY_COUNT_W-1:0]) w_queue_bad = 1'b1;
    if (wq_empty && w_beat_r) w_queue_bad = 1'b1;
    for (int k = 0; k < ENTRIES; k++) begin
      pointer = int'(u_w_order.head_r) + k;
      if (pointer >= ENTRIES) pointer = pointer - ENTRIES;
      slot_entry = '0;
      for (int p = 0; p < ENTRIES; p++) begin
        if (pointer == p) slot_entry = u_w_order.storage[p];
      end
      if (32'(unused_wq_count) > k) begin
        if (32'(slot_entry) >= ENTRIES || !valid_r[slot_entry] || !aw_done_r[slot_entry] ||
            w_reads_r[slot_entry] == 2'd2 ||
            w_reads_r[slot_entry] != ((k == 0) ? {1'b0, w_beat_r} : 2'd0)) begin
          w_queue_bad = 1'b1;
        end
        if (k > 0 && !older_r[slot_entry][previous]) w_queue_bad = 1'b1;
      end
      previous = slot_entry;
    end

    // Beats read and not yet sent, in the W buffer and then the read stage
    for (int k = 0; k <= WBUF_DEPTH; k++) begin
      logic              used;
      logic [WBUF_W-1:0] word;
      used = 1'b0;
      word = '0;
      if (k < WBUF_DEPTH) begin
        pointer = int'(u_wbuf.head_r) + k;
        if (pointer >= WBUF_DEPTH) pointer = pointer - WBUF_DEPTH;
        for (int p = 0; p < WBUF_DEPTH; p++) begin
          if (pointer == p) word = u_wbuf.storage[p];
        end
        used = 32'(unused_wbuf_count) > k;
      end else if (read_valid_r && !read_fwd_r) begin
        word = {{(BEAT_W + WORDS_PER_BEAT) {1'b0}}, read_bank_r, read_entry_r};
        used = 1'b1;
      end
      slot_entry = word[WBQ_W-1:0];
      slot_bank  = word[WBQ_W];
      if (used) begin
        if (slot_bank != w_count_r[slot_entry][0] + in_flight[slot_entry][0]) beats_bad = 1'b1;
        if (32'(slot_entry) >= ENTRIES || !valid_r[slot_entry] || !aw_done_r[slot_entry]) begin
          beats_bad = 1'b1;
        end
        if (earlier && slot_entry != previous && !older_r[slot_entry][previous]) beats_bad = 1'b1;
        in_flight[slot_entry] = in_flight[slot_entry] + 1'b1;
        previous = slot_entry;
        earlier = 1'b1;
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (valid_r[e] && w_reads_r[e] != w_count_r[e] + in_flight[e]) beats_bad = 1'b1;
    end

    // Entries of one line: the newest is the forwarding one, an older one without its B keeps
    // a newer one without an AW, and an entry whose AW is out has every older B
    for (int e = 0; e < ENTRIES; e++) begin
      for (int f = 0; f < ENTRIES; f++) begin
        if (valid_r[e] && valid_r[f] && older_r[e][f] && line_r[e] == line_r[f]) begin
          if (fwd_r[f]) same_line_bad = 1'b1;
          if (!b_seen_r[f] && aw_done_r[e]) same_line_bad = 1'b1;
          if (!b_seen_r[f] && !dep_r[e] && !aw_done_r[e]) same_line_bad = 1'b1;
        end
      end
      if (valid_r[e] && !fwd_r[e] && !b_seen_r[e]) begin
        newer = 1'b0;
        for (int f = 0; f < ENTRIES; f++) begin
          if (valid_r[f] && older_r[f][e] && line_r[f] == line_r[e]) newer = 1'b1;
        end
        if (!newer) same_line_bad = 1'b1;
      end
      if (valid_r[e] && dep_r[e]) begin
        found = 1'b0;
        for (int f = 0; f < ENTRIES; f++) begin
          if (dep_idx_r[e] == wbq_idx_t'(f) && valid_r[f] && older_r[e][f] && !b_seen_r[f] &&
              line_r[f] == line_r[e] && !aw_done_r[e]) begin
            found = 1'b1;
          end
          if (valid_r[f] && older_r[e][f] && older_r[f][dep_idx_r[e]] && line_r[f] == line_r[e]) begin
            same_line_bad = 1'b1;
          end
        end
        if (!found) same_line_bad = 1'b1;
      end
    end
  end

  // Shadow entries and history
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      was_valid_r  <= '0;
      pinned_r     <= '0;
      beat_in_r[0] <= '0;
      beat_in_r[1] <= '0;
      aw_done_r    <= '0;
      b_seen_r     <= '0;
      aw_hold_r    <= 1'b0;
      w_hold_r     <= 1'b0;
    end else begin
      was_valid_r <= valid_r;
      aw_hold_r   <= o_m_awvalid && !i_m_awready;
      w_hold_r    <= o_m_wvalid && !i_m_wready;
      for (int e = 0; e < ENTRIES; e++) begin
        if (i_pin_valid && i_pin_idx == wbq_idx_t'(e)) pinned_r[e] <= 1'b1;
        if (i_unpin_valid && i_unpin_idx == wbq_idx_t'(e)) pinned_r[e] <= 1'b0;
        if (i_evict_valid && i_evict_idx == wbq_idx_t'(e)) beat_in_r[i_evict_beat][e] <= 1'b1;
        if (aw_take && aw_head == wbq_idx_t'(e)) aw_done_r[e] <= 1'b1;
        if (w_take && w_entry == wbq_idx_t'(e)) w_count_r[e] <= w_count_r[e] + 1'b1;
        if (w_read && wq_head == wbq_idx_t'(e)) w_reads_r[e] <= w_reads_r[e] + 1'b1;
        if (b_take && b_idx == wbq_idx_t'(e)) b_seen_r[e] <= 1'b1;
        if (i_alloc_valid && o_alloc_idx == wbq_idx_t'(e)) begin
          pinned_r[e]     <= 1'b0;
          beat_in_r[0][e] <= 1'b0;
          beat_in_r[1][e] <= 1'b0;
          aw_done_r[e]    <= 1'b0;
          w_count_r[e]    <= '0;
          w_reads_r[e]    <= '0;
          b_seen_r[e]     <= 1'b0;
          older_r[e]      <= valid_r;
          alloc_line_r[e] <= i_alloc_line;
        end else if (i_alloc_valid) begin
          older_r[e][o_alloc_idx] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    aw_addr_held_r <= o_m_awaddr;
    aw_id_held_r   <= o_m_awid;
    w_held_r       <= wbuf_out;
  end

  // Entries and lines
  a_alloc_free_entry :
  assert property (@(posedge i_clk)
    !i_rst_n || !i_alloc_valid || (o_free_count != '0 && !valid_r[o_alloc_idx]));
  a_one_fwd_per_line :
  assert property (@(posedge i_clk) !i_rst_n || !fwd_line_shared);
  a_cam_one_match :
  assert property (@(posedge i_clk)
    !i_rst_n || ($countones(cam_match) <= 1 && $countones(older_match) <= 1));
  a_cam_newest :
  assert property (@(posedge i_clk) !i_rst_n || !cam_stale);
  a_cam_finds_line :
  assert property (@(posedge i_clk) !i_rst_n || !cam_missed);
  a_freed_after_b :
  assert property (@(posedge i_clk) !i_rst_n || !freed_early);
  a_freed_when_done :
  assert property (@(posedge i_clk) !i_rst_n || !kept_late);

  // Other units
  a_pin_fwd_entry :
  assert property (@(posedge i_clk) !i_rst_n || !pin_bad);
  a_unpin_pinned :
  assert property (@(posedge i_clk) !i_rst_n || !unpin_bad);
  a_evict_once :
  assert property (@(posedge i_clk) !i_rst_n || !evict_bad);
  a_fwd_landed :
  assert property (@(posedge i_clk) !i_rst_n || !fwd_bad);

  // AXI write master
  a_aw_hold :
  assert property (@(posedge i_clk)
    !i_rst_n || !aw_hold_r ||
    (o_m_awvalid && o_m_awaddr == aw_addr_held_r && o_m_awid == aw_id_held_r));
  a_aw_once :
  assert property (@(posedge i_clk) !i_rst_n || !aw_bad);
  a_aw_oldest_first :
  assert property (@(posedge i_clk) !i_rst_n || !aw_out_of_order);
  a_aw_after_older_b :
  assert property (@(posedge i_clk) !i_rst_n || !aw_too_early);
  a_w_hold :
  assert property (@(posedge i_clk) !i_rst_n || !w_hold_r || (o_m_wvalid && wbuf_out == w_held_r));
  a_w_two_beats :
  assert property (@(posedge i_clk) !i_rst_n || !w_bad);
  a_w_in_aw_order :
  assert property (@(posedge i_clk) !i_rst_n || !w_out_of_order);
  a_w_read_landed :
  assert property (@(posedge i_clk) !i_rst_n || !w_read_bad);
  a_entry_state :
  assert property (@(posedge i_clk) !i_rst_n || !state_bad);
  a_age_order :
  assert property (@(posedge i_clk) !i_rst_n || !order_bad);
  a_aw_queue_count :
  assert property (@(posedge i_clk) !i_rst_n || 32'(unused_aw_count) == $countones(
      valid_r & ~aw_done_r
  ));
  a_aw_queue :
  assert property (@(posedge i_clk) !i_rst_n || !aw_queue_bad);
  a_w_queue :
  assert property (@(posedge i_clk) !i_rst_n || !w_queue_bad);
  a_beats_in_flight :
  assert property (@(posedge i_clk) !i_rst_n || !beats_bad);
  a_same_line :
  assert property (@(posedge i_clk) !i_rst_n || !same_line_bad);
  a_wbuf_count :
  assert property (@(posedge i_clk)
    !i_rst_n || wbuf_used_r == unused_wbuf_count + WBUF_COUNT_W'(read_valid_r && !read_fwd_r));
  a_wbuf_credit :
  assert property (@(posedge i_clk) !i_rst_n || 32'(wbuf_used_r) <= WBUF_DEPTH);
  a_b_once :
  assert property (@(posedge i_clk) !i_rst_n || !b_bad);
`endif

endmodule
