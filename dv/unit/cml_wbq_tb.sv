// Unit testbench of the write-back buffer against an entry model and a memory slave.
module cml_wbq_tb;
  import cml_pkg::*;

  localparam int unsigned CODE_W = WORD_W + WORD_CHECK_W;
  localparam int unsigned HAMMING_W = WORD_CHECK_W - 1;
  localparam int unsigned LINES = 10;  // line pool, small so that lines meet
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned DRAIN_LIMIT = 4000;

  // CLOCK, RESET, WATCHDOG
  logic clk = 1'b0;
  logic rst_n;
  int   cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog expired");
  end

  task automatic fail(input string reason);
    $display("FAIL cml_wbq_tb: %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endtask

  // DUT
  logic         [        WBQ_W:0] free_count;
  line_addr_t                     cam_line;
  logic                           cam_hit;
  wbq_idx_t                       cam_idx;
  logic                           pin_valid;
  wbq_idx_t                       pin_idx;
  wbq_idx_t                       alloc_idx;
  logic                           alloc_valid;
  line_addr_t                     alloc_line;
  logic                           evict_valid;
  wbq_idx_t                       evict_idx;
  logic                           evict_beat;
  logic         [ BEAT_ECC_W-1:0] evict_data;
  logic         [WBQ_ENTRIES-1:0] landed;
  logic                           fwd_valid;
  wbq_idx_t                       fwd_idx;
  logic                           fwd_beat;
  logic                           fwd_ready;
  logic                           fwd_rvalid;
  logic         [     BEAT_W-1:0] fwd_rdata;
  beat_poison_t                   fwd_rpoison;
  logic                           unpin_valid;
  wbq_idx_t                       unpin_idx;
  logic                           awvalid;
  logic                           awready;
  logic         [     M_ID_W-1:0] awid;
  logic         [     ADDR_W-1:0] awaddr;
  logic         [      LEN_W-1:0] awlen;
  logic         [            2:0] awsize;
  logic         [            1:0] awburst;
  logic                           wvalid;
  logic                           wready;
  logic         [ AXI_DATA_W-1:0] wdata;
  logic         [     STRB_W-1:0] wstrb;
  logic                           wlast;
  beat_poison_t                   wuser;
  logic                           bvalid;
  logic                           bready;
  logic         [     M_ID_W-1:0] bid;
  logic         [            1:0] bresp;
  logic         [WBQ_ENTRIES-1:0] occupied;
  logic                           b_done_valid;
  wbq_idx_t                       b_done_idx;
  logic                           b_done_err;
  err_event_t                     err;

  cml_wbq u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .o_free_count  (free_count),
      .i_cam_line    (cam_line),
      .o_cam_hit     (cam_hit),
      .o_cam_idx     (cam_idx),
      .i_pin_valid   (pin_valid),
      .i_pin_idx     (pin_idx),
      .o_alloc_idx   (alloc_idx),
      .i_alloc_valid (alloc_valid),
      .i_alloc_line  (alloc_line),
      .i_evict_valid (evict_valid),
      .i_evict_idx   (evict_idx),
      .i_evict_beat  (evict_beat),
      .i_evict_data  (evict_data),
      .o_landed      (landed),
      .i_fwd_valid   (fwd_valid),
      .i_fwd_idx     (fwd_idx),
      .i_fwd_beat    (fwd_beat),
      .o_fwd_ready   (fwd_ready),
      .o_fwd_rvalid  (fwd_rvalid),
      .o_fwd_rdata   (fwd_rdata),
      .o_fwd_rpoison (fwd_rpoison),
      .i_unpin_valid (unpin_valid),
      .i_unpin_idx   (unpin_idx),
      .o_m_awvalid   (awvalid),
      .i_m_awready   (awready),
      .o_m_awid      (awid),
      .o_m_awaddr    (awaddr),
      .o_m_awlen     (awlen),
      .o_m_awsize    (awsize),
      .o_m_awburst   (awburst),
      .o_m_wvalid    (wvalid),
      .i_m_wready    (wready),
      .o_m_wdata     (wdata),
      .o_m_wstrb     (wstrb),
      .o_m_wlast     (wlast),
      .o_m_wuser     (wuser),
      .i_m_bvalid    (bvalid),
      .o_m_bready    (bready),
      .i_m_bid       (bid),
      .i_m_bresp     (bresp),
      .o_occupied    (occupied),
      .o_b_done_valid(b_done_valid),
      .o_b_done_idx  (b_done_idx),
      .o_b_done_err  (b_done_err),
      .o_err         (err)
  );

  // SECDED REFERENCE
  // Written from the code definition: data bits fill the codeword positions that are not powers
  // of two, check bit j covers the positions with bit j set, and the top bit is overall parity.
  function automatic logic [WORD_CHECK_W-1:0] ref_check(input logic [WORD_W-1:0] data);
    logic        [        127:0] codeword;
    logic        [HAMMING_W-1:0] hamming;
    int unsigned                 next_bit;
    codeword = '0;
    next_bit = 0;
    for (int unsigned position = 1; next_bit < WORD_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        codeword[position] = data[next_bit];
        next_bit++;
      end
    end
    for (int unsigned j = 0; j < HAMMING_W; j++) begin
      hamming[j] = 1'b0;
      for (int unsigned position = 1; position < 128; position++) begin
        if (((position >> j) & 1) != 0) hamming[j] ^= codeword[position];
      end
    end
    return {(^data) ^ (^hamming), hamming};
  endfunction

  function automatic logic [WORD_W-1:0] ref_decode(input logic [CODE_W-1:0] code, output bit ce,
                                                   output bit ue);
    logic        [   WORD_W-1:0] data;
    logic        [HAMMING_W-1:0] syndrome;
    bit                          odd;
    int unsigned                 next_bit;
    data     = code[WORD_W-1:0];
    syndrome = code[WORD_W+:HAMMING_W] ^ ref_check(data) [HAMMING_W-1:0];
    odd      = ^code;
    ce       = 0;
    ue       = 0;
    if (odd && syndrome <= HAMMING_W'(WORD_W + HAMMING_W)) begin
      ce       = 1;
      next_bit = 0;
      for (int unsigned position = 1; next_bit < WORD_W; position++) begin
        if ((position & (position - 1)) != 0) begin
          if (position == int'(syndrome)) data[next_bit] = !data[next_bit];
          next_bit++;
        end
      end
    end else if (odd || syndrome != '0) begin
      ue = 1;
    end
    return data;
  endfunction

  // Stored beats are four {check, data} words, word 0 in the low bits.
  function automatic logic [BEAT_ECC_W-1:0] encode_beat(input logic [BEAT_W-1:0] data,
                                                        input beat_poison_t poison);
    logic [BEAT_ECC_W-1:0] beat;
    for (int w = 0; w < WORDS_PER_BEAT; w++) begin
      logic [WORD_CHECK_W-1:0] check;
      check = ref_check(data[w*WORD_W+:WORD_W]);
      if (poison[w]) check ^= POISON_FLIP;
      beat[w*CODE_W+:CODE_W] = {check, data[w*WORD_W+:WORD_W]};
    end
    return beat;
  endfunction

  function automatic logic [BEAT_W-1:0] decode_beat(
      input logic [BEAT_ECC_W-1:0] beat, output beat_poison_t ce, output beat_poison_t ue);
    logic [BEAT_W-1:0] data;
    for (int w = 0; w < WORDS_PER_BEAT; w++) begin
      bit word_ce;
      bit word_ue;
      data[w*WORD_W+:WORD_W] = ref_decode(beat[w*CODE_W+:CODE_W], word_ce, word_ue);
      ce[w] = word_ce;
      ue[w] = word_ue;
    end
    return data;
  endfunction

  // ENTRY MODEL
  line_addr_t pool_line[LINES];
  bit m_valid[WBQ_ENTRIES];
  bit m_fwd[WBQ_ENTRIES];
  bit m_pin[WBQ_ENTRIES];
  bit m_bdone[WBQ_ENTRIES];
  bit m_aw[WBQ_ENTRIES];
  int m_dep[WBQ_ENTRIES];  // older entry whose B must come first
  int m_serial[WBQ_ENTRIES];  // allocation number
  line_addr_t m_line[WBQ_ENTRIES];
  bit [BEATS-1:0] m_landed[WBQ_ENTRIES];
  bit [BEATS-1:0] m_sent[WBQ_ENTRIES];  // evict beats driven
  logic [BEAT_ECC_W-1:0] m_raw[WBQ_ENTRIES][BEATS];
  int alloc_serial = 0;
  int b_serial_done[int];  // allocation numbers whose B came back

  // Memory: newest data written per line, and the allocation it came from.
  logic [LINE_DATA_W-1:0] mem_data[line_addr_t];
  int mem_serial[line_addr_t];
  logic [LINE_DATA_W-1:0] newest_data[line_addr_t];
  int newest_serial[line_addr_t];

  function automatic int model_free_count();
    int count;
    count = 0;
    for (int e = 0; e < WBQ_ENTRIES; e++) if (!m_valid[e]) count++;
    return count;
  endfunction

  function automatic int model_lowest_free();
    for (int e = 0; e < WBQ_ENTRIES; e++) if (!m_valid[e]) return e;
    return -1;
  endfunction

  function automatic int model_cam(input line_addr_t line);
    for (int e = 0; e < WBQ_ENTRIES; e++) if (m_valid[e] && m_fwd[e] && m_line[e] == line) return e;
    return -1;
  endfunction

  // KNOBS
  int alloc_rate = 0;  // percent of cycles
  int evict_rate = 60;
  int pin_rate = 20;
  int aw_ready_rate = 100;
  int w_ready_rate = 100;
  int b_delay_max = 10;
  int b_error_rate = 0;  // per mille
  int flip_rate = 0;  // per mille of evict beats with flipped bits
  int inject_rate = 0;  // per mille of cycles with a backdoor flip
  int held_b_entry = -1;  // B of this entry waits for release
  int forced_cam = -1;  // pool line looked up by a directed step
  int force_alloc_line = -1;
  bit forced_pin = 0;

  // Counters
  int allocs = 0;
  int aw_seen = 0;
  int w_beats_seen = 0;
  int b_seen = 0;
  int b_errors = 0;
  int fwd_beats = 0;
  int pins = 0;
  int ce_events = 0;
  int ue_events = 0;
  int resp_events = 0;
  int injected = 0;
  int pin_b_same_cycle = 0;
  int b_error_held = 0;  // cover point: a B error met a decode event and was held

  // Expected error events, matched in any order because a B error may be held back.
  typedef struct {
    err_kind_e  kind;
    line_addr_t line;
  } err_t;
  err_t expect_err[$];

  // An event can also come before the beat it belongs to leaves on W, so unmatched events wait in
  // their own list.
  err_t early_err [$];

  function automatic void expect_event(input err_kind_e kind, input line_addr_t line);
    foreach (early_err[i]) begin
      if (early_err[i].kind == kind && early_err[i].line == line) begin
        early_err.delete(i);
        return;
      end
    end
    expect_err.push_back('{kind, line});
  endfunction

  function automatic void expect_decode_events(input line_addr_t line, input beat_poison_t ce,
                                               input beat_poison_t ue);
    if (ue != 0) expect_event(ERR_WB_UE, line);
    else if (ce != 0) expect_event(ERR_WB_CE, line);
  endfunction

  // TRACKER MODEL
  // One pin per line at a time. A pinned entry is read once landed, both beats, then unpinned.
  typedef struct {
    int             entry;
    bit [BEATS-1:0] read;
    int             unpin_at;
  } tracker_t;
  tracker_t trackers              [$];
  bit       fwd_busy = 0;
  int       fwd_expect_entry = -1;
  int       fwd_expect_beat = 0;

  // MEMORY SLAVE STATE
  int       aw_order              [$];  // entries whose AW was taken, in order, for W
  int       w_beat = 0;
  typedef struct {
    int entry;
    int due;
  } b_item_t;
  b_item_t b_todo[$];
  logic [LINE_DATA_W-1:0] w_line;

  // DRIVERS
  // Every input changes on the falling edge from the model state of the last rising edge.
  always @(negedge clk) begin
    alloc_valid <= 1'b0;
    evict_valid <= 1'b0;
    pin_valid   <= 1'b0;
    unpin_valid <= 1'b0;
    if (rst_n) begin
      int cam_pick;

      // Allocation at W
      if (force_alloc_line >= 0) begin
        alloc_valid <= 1'b1;
        alloc_line  <= pool_line[force_alloc_line];
      end else if (alloc_rate > 0 && $urandom_range(
              99
          ) < alloc_rate && model_free_count() > 0) begin
        alloc_valid <= 1'b1;
        alloc_line  <= pool_line[$urandom_range(LINES-1)];
      end

      // Victim beats, beat 0 before beat 1 of an entry
      if ($urandom_range(99) < evict_rate) begin
        int candidates[$];
        candidates.delete();
        for (int e = 0; e < WBQ_ENTRIES; e++)
        if (m_valid[e] && m_sent[e] != 2'b11) candidates.push_back(e);
        if (candidates.size() != 0) begin
          int                    e;
          int                    beat;
          logic [BEAT_ECC_W-1:0] raw;
          e    = candidates[$urandom_range(candidates.size() - 1)];
          beat = m_sent[e][0] ? 1 : 0;
          raw  = m_raw[e][beat];
          if (flip_rate > 0 && $urandom_range(999) < flip_rate) raw = flip_clean_word(raw);
          m_raw[e][beat]  = raw;
          m_sent[e][beat] = 1;
          evict_valid <= 1'b1;
          evict_idx   <= wbq_idx_t'(e);
          evict_beat  <= 1'(beat);
          evict_data  <= raw;
        end
      end

      // T1 lookup, pinning a hit that no tracker holds
      cam_pick = (forced_cam >= 0) ? forced_cam : $urandom_range(LINES);
      cam_line <= (cam_pick < LINES) ? pool_line[cam_pick] : line_addr_t'({$urandom, $urandom});
      if (cam_pick < LINES) begin
        int hit;
        hit = model_cam(pool_line[cam_pick]);
        if (hit >= 0 && !m_pin[hit] && !line_tracked(
                pool_line[cam_pick]
            ) && (forced_pin || (forced_cam < 0 && $urandom_range(
                99
            ) < pin_rate))) begin
          pin_valid <= 1'b1;
          pin_idx   <= wbq_idx_t'(hit);
        end
      end

      // Forward requests and unpins
      drive_trackers();

      // Memory ready signals
      awready <= ($urandom_range(99) < aw_ready_rate);
      wready  <= ($urandom_range(99) < w_ready_rate);
      drive_b();

      if (inject_rate > 0 && $urandom_range(999) < inject_rate) inject_random();
    end else begin
      fwd_valid <= 1'b0;
      bvalid    <= 1'b0;
    end
  end

  function automatic bit line_tracked(input line_addr_t line);
    foreach (trackers[i]) if (m_line[trackers[i].entry] == line) return 1;
    return 0;
  endfunction

  function automatic logic [BEAT_ECC_W-1:0] flip_clean_word(input logic [BEAT_ECC_W-1:0] raw);
    int w;
    int first;
    bit ce;
    bit ue;
    w = $urandom_range(WORDS_PER_BEAT - 1);
    void'(ref_decode(raw[w*CODE_W+:CODE_W], ce, ue));
    if (ce || ue) return raw;
    first = $urandom_range(CODE_W - 1);
    raw[w*CODE_W+first] = !raw[w*CODE_W+first];
    if ($urandom_range(2) == 0) begin
      int second;
      second = (first + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
      raw[w*CODE_W+second] = !raw[w*CODE_W+second];
    end
    injected++;
    return raw;
  endfunction

  // Backdoor flips go only into entries that have landed and that nothing will read before the
  // next rising edge: no AW yet, no tracker.
  task automatic inject_random();
    int e;
    int beat;
    logic [BEAT_ECC_W-1:0] raw;
    e = $urandom_range(WBQ_ENTRIES - 1);
    beat = $urandom_range(1);
    if (!m_valid[e] || m_landed[e] != 2'b11 || m_aw[e] || m_pin[e]) return;
    raw = flip_clean_word(m_raw[e][beat]);
    m_raw[e][beat] = raw;
    if (beat == 0) u_dut.g_bank[0].u_sram.g_flops.memory[e] = raw;
    else u_dut.g_bank[1].u_sram.g_flops.memory[e] = raw;
  endtask

  task automatic drive_trackers();
    if (fwd_valid && !fwd_ready_seen) return;  // request still waiting for its grant
    fwd_valid <= 1'b0;
    foreach (trackers[i]) begin
      int e;
      e = trackers[i].entry;
      if (m_landed[e] == 2'b11 && trackers[i].read != 2'b11 && !fwd_busy) begin
        int beat;
        beat = trackers[i].read[0] ? 1 : (trackers[i].read[1] ? 0 : $urandom_range(1));
        fwd_valid <= 1'b1;
        fwd_idx   <= wbq_idx_t'(e);
        fwd_beat  <= 1'(beat);
        fwd_busy = 1;
        return;
      end
    end
    foreach (trackers[i]) begin
      if (trackers[i].read == 2'b11 && trackers[i].unpin_at >= 0 && cycle >= trackers[i].unpin_at) begin
        unpin_valid <= 1'b1;
        unpin_idx   <= wbq_idx_t'(trackers[i].entry);
        trackers[i].unpin_at = -1;
        return;
      end
    end
  endtask

  bit fwd_ready_seen;

  task automatic drive_b();
    if (bvalid && !b_taken_seen) return;
    bvalid <= 1'b0;
    if (b_todo.size() != 0) begin
      int ready[$];
      ready = b_todo.find_index(item) with (item.due <= cycle && item.entry != held_b_entry);
      if (ready.size() != 0) begin
        int pick;
        pick = ready[$urandom_range(ready.size()-1)];
        bvalid <= 1'b1;
        bid    <= M_ID_W'(b_todo[pick].entry);
        bresp  <= ($urandom_range(999) < b_error_rate) ? RESP_SLVERR : RESP_OKAY;
        b_todo.delete(pick);
      end
    end
  endtask

  bit b_taken_seen;

  // MONITOR
  // Outputs are compared with the model before this edge's updates are applied to it.
  int b_done_expect[$];
  bit b_done_err_expect[$];

  always @(posedge clk) begin
    fwd_ready_seen <= fwd_valid && fwd_ready;
    if (rst_n && u_dut.err_held_r && !u_dut.o_m_bready) b_error_held++;
    b_taken_seen <= bvalid && bready;
    if (rst_n) begin
      check_outputs();
      apply_edge();
    end
  end

  task automatic check_outputs();
    int hit;
    if (int'(free_count) != model_free_count()) begin
      fail($sformatf("free count %0d, model %0d", free_count, model_free_count()));
    end
    if (model_free_count() > 0 && int'(alloc_idx) != model_lowest_free()) begin
      fail($sformatf("alloc index %0d, lowest free is %0d", alloc_idx, model_lowest_free()));
    end
    hit = model_cam(cam_line);
    if (cam_hit != (hit >= 0) || (hit >= 0 && int'(cam_idx) != hit)) begin
      fail($sformatf("CAM hit %0d index %0d, model %0d", cam_hit, cam_idx, hit));
    end
    for (int e = 0; e < WBQ_ENTRIES; e++) begin
      if (landed[e] != (m_valid[e] && m_landed[e] == 2'b11))
        fail($sformatf("landed[%0d] wrong", e));
      if (occupied[e] != (m_valid[e] && !m_bdone[e])) fail($sformatf("occupied[%0d] wrong", e));
    end
    if (wvalid && wstrb != '1) fail("W strobes not all set");

    // B done pulses come one cycle after the B
    if (b_done_valid) begin
      if (b_done_expect.size() == 0) fail("B done pulse with no B");
      if (int'(b_done_idx) != b_done_expect[0] || b_done_err != b_done_err_expect[0]) begin
        fail($sformatf(
             "B done entry %0d err %0d, expected %0d err %0d",
             b_done_idx,
             b_done_err,
             b_done_expect[0],
             b_done_err_expect[0]
             ));
      end
      void'(b_done_expect.pop_front());
      void'(b_done_err_expect.pop_front());
    end else if (b_done_expect.size() != 0) begin
      fail("B done pulse missing");
    end

    // Forward data, one cycle after the grant
    if (fwd_rvalid != (fwd_expect_entry >= 0)) fail("forward data valid at the wrong cycle");
    if (fwd_expect_entry >= 0) begin
      beat_poison_t              ce;
      beat_poison_t              ue;
      logic         [BEAT_W-1:0] want;
      want = decode_beat(m_raw[fwd_expect_entry][fwd_expect_beat], ce, ue);
      if (fwd_rpoison != ue) fail("forward poison differs from the model");
      for (int w = 0; w < WORDS_PER_BEAT; w++) begin
        if (!ue[w] && fwd_rdata[w*WORD_W+:WORD_W] !== want[w*WORD_W+:WORD_W]) begin
          fail($sformatf("forward data word %0d differs from the model", w));
        end
      end
      expect_decode_events(m_line[fwd_expect_entry], ce, ue);
      fwd_beats++;
    end

    // Error events
    if (err.valid) begin
      int found;
      found = -1;
      foreach (expect_err[i]) begin
        if (found < 0 && expect_err[i].kind == err.kind && expect_err[i].line == err.line)
          found = i;
      end
      if (err.way != '0) fail("write-back error event with a way");
      if (found < 0) early_err.push_back('{err.kind, err.line});
      else expect_err.delete(found);
      case (err.kind)
        ERR_WB_CE: ce_events++;
        ERR_WB_UE: ue_events++;
        default:   resp_events++;
      endcase
    end
  endtask

  task automatic apply_edge();
    int take_entry;
    int alloc_entry;

    alloc_entry = model_lowest_free();

    // Forward grant
    fwd_expect_entry = -1;
    if (fwd_valid && fwd_ready) begin
      fwd_expect_entry = fwd_idx;
      fwd_expect_beat  = fwd_beat;
      foreach (trackers[i]) begin
        if (trackers[i].entry == int'(fwd_idx)) begin
          trackers[i].read[fwd_beat] = 1;
          if (trackers[i].read == 2'b11) trackers[i].unpin_at = cycle + 1 + $urandom_range(6);
        end
      end
      fwd_busy = 0;
    end

    // AW
    if (awvalid && awready) begin
      int want;
      want = -1;
      for (int e = 0; e < WBQ_ENTRIES; e++) begin
        if (m_valid[e] && !m_aw[e] && (want < 0 || m_serial[e] < m_serial[want])) want = e;
      end
      if (int'(awid) != want)
        fail($sformatf("AW for entry %0d, oldest waiting is %0d", awid, want));
      if (awaddr != {m_line[want], OFFSET_W'(0)} || awlen != 1 || awsize != AXI_SIZE_32B
          || awburst != BURST_INCR) begin
        fail("AW payload differs from the model");
      end
      if (m_landed[want] != 2'b11) fail("AW before the entry's data landed");
      if (m_dep[want] >= 0 && !b_serial_done.exists(m_dep[want])) begin
        fail("AW of a line's newer entry before the older entry's B");
      end
      m_aw[want] = 1;
      aw_order.push_back(want);
      aw_seen++;
    end

    // W
    if (wvalid && wready) begin
      int                        e;
      beat_poison_t              ce;
      beat_poison_t              ue;
      logic         [BEAT_W-1:0] want;
      if (aw_order.size() == 0) fail("W beat before its AW");
      e = aw_order[0];
      want = decode_beat(m_raw[e][w_beat], ce, ue);
      if (wuser != ue) fail($sformatf("W poison %b, model %b", wuser, ue));
      for (int w = 0; w < WORDS_PER_BEAT; w++) begin
        if (!ue[w] && wdata[w*WORD_W+:WORD_W] !== want[w*WORD_W+:WORD_W]) begin
          fail($sformatf("W data word %0d of entry %0d differs from the model", w, e));
        end
      end
      if (wlast != (w_beat == 1)) fail("WLAST on the wrong beat");
      expect_decode_events(m_line[e], ce, ue);
      w_line[w_beat*BEAT_W+:BEAT_W] = wdata;
      w_beats_seen++;
      if (w_beat == 1) begin
        void'(aw_order.pop_front());
        mem_data[m_line[e]]   = w_line;
        mem_serial[m_line[e]] = m_serial[e];
        b_todo.push_back('{e, cycle + $urandom_range(b_delay_max)});
      end
      w_beat = 1 - w_beat;
    end

    // B, then pins and unpins of this edge
    take_entry = -1;
    if (bvalid && bready) begin
      take_entry = bid;
      if (!m_valid[take_entry] || m_bdone[take_entry]) fail("B for an idle entry");
      m_bdone[take_entry] = 1;
      b_serial_done[m_serial[take_entry]] = 1;
      b_done_expect.push_back(take_entry);
      b_done_err_expect.push_back(bresp != RESP_OKAY);
      if (bresp != RESP_OKAY) begin
        expect_event(ERR_WB_RESP, m_line[take_entry]);
        b_errors++;
      end
      b_seen++;
    end
    if (pin_valid) begin
      m_pin[pin_idx] = 1;
      trackers.push_back('{int'(pin_idx), 2'b00, -1});
      if (take_entry == int'(pin_idx)) pin_b_same_cycle++;
      pins++;
    end
    if (unpin_valid) begin
      m_pin[unpin_idx] = 0;
      foreach (trackers[i]) begin
        if (trackers[i].entry == int'(unpin_idx)) begin
          trackers.delete(i);
          break;
        end
      end
    end
    for (int e = 0; e < WBQ_ENTRIES; e++) begin
      if (m_valid[e] && m_bdone[e] && !m_pin[e]) begin
        m_valid[e] = 0;
        m_fwd[e]   = 0;
      end
    end

    // Victim beats
    if (evict_valid) m_landed[evict_idx][evict_beat] = 1;

    // Allocation: the newest entry of a line takes over forwarding
    if (alloc_valid) begin
      int e;
      int older;
      e = alloc_entry;
      older = model_cam(alloc_line);
      if (older >= 0) m_fwd[older] = 0;
      m_valid[e]  = 1;
      m_fwd[e]    = 1;
      m_pin[e]    = 0;
      m_bdone[e]  = 0;
      m_aw[e]     = 0;
      m_landed[e] = 0;
      m_sent[e]   = 0;
      m_line[e]   = alloc_line;
      m_dep[e]    = (older >= 0 && !m_bdone[older]) ? m_serial[older] : -1;
      m_serial[e] = alloc_serial;
      alloc_serial++;
      for (int beat = 0; beat < BEATS; beat++) begin
        logic [BEAT_W-1:0] data;
        for (int i = 0; i < BEAT_W / 32; i++) data[i*32+:32] = $urandom;
        m_raw[e][beat] =
            encode_beat(data, ($urandom_range(19) == 0) ? beat_poison_t'($urandom) : '0);
        newest_data[alloc_line][beat*BEAT_W+:BEAT_W] = data;
      end
      newest_serial[alloc_line] = m_serial[e];
      allocs++;
    end
  endtask

  // SEQUENCING
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit idle();
    for (int e = 0; e < WBQ_ENTRIES; e++) if (m_valid[e]) return 0;
    return trackers.size() == 0 && b_todo.size() == 0 && aw_order.size() == 0;
  endfunction

  task automatic drain(input string phase);
    int start;
    alloc_rate    = 0;
    aw_ready_rate = 100;
    w_ready_rate  = 100;
    inject_rate   = 0;
    held_b_entry  = -1;
    forced_cam    = -1;
    forced_pin    = 0;
    start         = cycle;
    while (!idle()) begin
      @(posedge clk);
      if (cycle - start > DRAIN_LIMIT) begin
        fail($sformatf("%s did not drain: %0d entries busy", phase, WBQ_ENTRIES - model_free_count()
             ));
      end
    end
    wait_cycles(6);
    if (expect_err.size() != 0)
      fail($sformatf("%s: %0d error events missing", phase, expect_err.size()));
    if (early_err.size() != 0)
      fail($sformatf("%s: %0d error events not expected", phase, early_err.size()));
    check_memory(phase);
  endtask

  // Every line in memory holds the data of its newest eviction.
  task automatic check_memory(input string phase);
    foreach (newest_serial[line]) begin
      if (!mem_serial.exists(line) || mem_serial[line] != newest_serial[line]) begin
        fail($sformatf("%s: line %h in memory is not from its newest eviction", phase, line));
      end
    end
  endtask

  function automatic int entry_of(input int pool);
    return model_cam(pool_line[pool]);
  endfunction

  // Allocate one entry of a pool line at the next falling edge.
  task automatic alloc_one(input int pool);
    @(posedge clk);
    #1;
    force_alloc_line = pool;
    @(posedge clk);
    #1;
    force_alloc_line = -1;
  endtask


  // Pin and B in one cycle, B one cycle after the pin, and B one cycle before the lookup.
  task automatic check_pin_race();
    int e;
    pin_rate = 0;
    for (int offset = -1; offset <= 1; offset++) begin
      alloc_one(0);
      e = entry_of(0);
      held_b_entry = e;
      while (!m_aw[e] || !b_queued(e)) @(posedge clk);
      // B is released so that it is driven offset cycles after the pinning lookup
      @(posedge clk);
      #1;
      forced_cam = 0;
      forced_pin = 1;
      if (offset <= 0) held_b_entry = -1;
      if (offset < 0) begin
        forced_cam = -1;
        forced_pin = 0;
        @(posedge clk);
        #1;
        forced_cam = 0;
        forced_pin = 1;
      end
      @(posedge clk);
      #1;
      forced_cam   = -1;
      forced_pin   = 0;
      held_b_entry = -1;
      drain($sformatf("pin race %0d", offset));
    end
    if (pin_b_same_cycle == 0) fail("no pin met a B in the same cycle");
    pin_rate = 20;
  endtask

  function automatic bit b_queued(input int e);
    foreach (b_todo[i]) if (b_todo[i].entry == e && b_todo[i].due <= cycle) return 1;
    return 0;
  endfunction

  // A second eviction of a line takes a new entry, which alone forwards, and its AW waits for
  // the B of the older entry. A miss between the two pins the older entry.
  task automatic check_second_eviction();
    int first;
    int second;
    aw_ready_rate = 0;
    alloc_one(1);
    first = entry_of(1);
    while (m_landed[first] != 2'b11) @(posedge clk);
    @(posedge clk);
    #1;
    forced_cam = 1;
    forced_pin = 1;
    @(posedge clk);
    #1;
    forced_cam = -1;
    forced_pin = 0;
    if (!m_pin[first]) fail("directed pin of the first entry did not happen");
    alloc_one(1);
    second = entry_of(1);
    if (second == first) fail("second eviction reused the first entry");
    while (m_landed[second] != 2'b11) @(posedge clk);
    held_b_entry  = first;
    aw_ready_rate = 100;
    wait_cycles(40);
    if (m_aw[second]) fail("newer entry sent its AW before the older entry's B");
    if (!m_aw[first]) fail("older entry never sent its AW");
    held_b_entry = -1;
    drain("second eviction");
    if (mem_serial[pool_line[1]] != newest_serial[pool_line[1]]) fail("older data landed last");
  endtask

  task automatic random_phase(input string name, input int cycles, input int rate, input int aw,
                              input int w, input int b_delay);
    alloc_rate    = rate;
    aw_ready_rate = aw;
    w_ready_rate  = w;
    b_delay_max   = b_delay;
    inject_rate   = 5;
    wait_cycles(cycles);
    drain(name);
    $display("%s: %0d allocs, %0d AW, %0d W beats, %0d B (%0d errors), %0d pins, %0d fwd beats",
             name, allocs, aw_seen, w_beats_seen, b_seen, b_errors, pins, fwd_beats);
  endtask

  task automatic reset_model();
    for (int e = 0; e < WBQ_ENTRIES; e++) begin
      m_valid[e] = 0;
      m_fwd[e]   = 0;
      m_pin[e]   = 0;
      m_bdone[e] = 0;
      m_aw[e]    = 0;
      m_landed[e] = 0;
      m_sent[e]  = 0;
      m_dep[e]   = -1;
    end
    trackers.delete();
    b_todo.delete();
    aw_order.delete();
    expect_err.delete();
    early_err.delete();
    b_done_expect.delete();
    b_done_err_expect.delete();
    w_beat = 0;
    fwd_busy = 0;
    fwd_expect_entry = -1;
    mem_data.delete();
    mem_serial.delete();
    newest_data.delete();
    newest_serial.delete();
  endtask

  // Reset with entries at every stage, then an allocation in the first cycle after reset.
  task automatic check_reset();
    alloc_rate = 60;
    aw_ready_rate = 60;
    b_delay_max = 20;
    wait_cycles(150 + $urandom_range(40));
    @(negedge clk);
    alloc_rate = 0;
    rst_n = 1'b0;
    reset_model();
    wait_cycles(3);
    #1;
    rst_n = 1'b1;
    force_alloc_line = 2;
    @(posedge clk);
    #1;
    force_alloc_line = -1;
    if (m_valid[0] != 1) fail("allocation in the first cycle after reset was lost");
    drain("after reset");
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n          = 1'b0;
    fwd_valid      = 1'b0;
    bvalid         = 1'b0;
    awready        = 1'b1;
    wready         = 1'b1;
    cam_line       = '0;
    alloc_line     = '0;
    fwd_ready_seen = 0;
    b_taken_seen   = 0;
    for (int i = 0; i < LINES; i++) pool_line[i] = line_addr_t'({$urandom, $urandom});
    reset_model();
    wait_cycles(5);
    #1;
    rst_n = 1'b1;

    // fill every entry, then let them drain
    alloc_rate = 100;
    aw_ready_rate = 0;
    wait_cycles(40);
    if (model_free_count() != 0) fail("could not fill the buffer");
    drain("full buffer");

    check_pin_race();
    check_second_eviction();

    flip_rate = 50;
    random_phase("random, open", 15000, 30, 100, 100, 4);
    random_phase("random, AW and W stalls", 15000, 50, 40, 50, 10);
    b_error_rate = 300;
    flip_rate = 400;
    random_phase("random, B errors and long B", 15000, 60, 80, 70, 40);
    b_error_rate = 5;
    flip_rate = 50;
    pin_rate = 60;
    random_phase("random, many forwards", 15000, 50, 70, 70, 8);
    check_reset();
    random_phase("random, after reset", 10000, 50, 70, 70, 8);

    if (b_error_held == 0) fail("no B error ever met a decode event");
    if (injected == 0 || ce_events == 0 || ue_events == 0 || resp_events == 0) begin
      fail($sformatf(
           "error paths not exercised: %0d injected, %0d CE, %0d UE, %0d resp",
           injected,
           ce_events,
           ue_events,
           resp_events
           ));
    end
    $display("events: %0d CE, %0d UE, %0d B error; %0d pins met a B in their cycle", ce_events,
             ue_events, resp_events, pin_b_same_cycle);
    $display("B errors held behind a decode event: %0d cycles", b_error_held);
    $display("PASS cml_wbq_tb");
    $finish;
  end

endmodule
