// Unit testbench of the write queue against an entry model and a DRAM line store.
module cml_mc_wrq_tb;
  import cml_mc_pkg::*;

  localparam int unsigned LINES = 24;  // line pool, small so that writes meet
  localparam int unsigned POOL_BANKS = 8;
  localparam int unsigned WATCHDOG = 600000;
  localparam int unsigned DRAIN_LIMIT = 6000;
  localparam int unsigned READY_LIMIT = 100;  // cycles of o_wr_ready low with a free entry
  localparam int unsigned DATA_READY_LIMIT = 40;  // cycles from a whole line to o_data_ready
  localparam int unsigned RMW_OFFER_LIMIT = 400;
  localparam int unsigned RSV_W = 128;
  localparam int unsigned COPY_SLOTS = 16;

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
    $display("FAIL cml_mc_wrq_tb: %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endtask

  // DUT
  mc_cfg_t                       cfg;
  logic                          wr_valid;
  wr_req_t                       wr_req;
  logic                          wr_ready;
  logic                          wb_valid;
  wr_req_t                       wb_req;
  logic                          wb_ready;
  logic                          lookup_valid;
  dram_addr_t                    lookup_addr;
  logic                          lookup_count;
  logic                          lookup_hit;
  wrq_idx_t                      lookup_entry;
  logic        [WRQ_ENTRIES-1:0] data_ready;
  logic                          copy_req_valid;
  wrq_idx_t                      copy_req_entry;
  ret_idx_t                      copy_req_slot;
  logic                          copy_valid;
  ret_write_t                    copy;
  logic                          copy_ready;
  logic                          rmw_valid;
  dram_addr_t                    rmw_addr;
  wrq_idx_t                      rmw_entry;
  logic                          rmw_ready;
  logic                          rmw_next_valid;
  dbank_t                        rmw_next_bank;
  logic                          rd_beat_valid;
  rd_beat_t                      rd_beat;
  bank_event_t                   bank_event;
  logic        [     DBANKS-1:0] open_valid;
  row_t        [     DBANKS-1:0] open_row;
  logic        [     DBANKS-1:0] can_act;
  logic        [     DBANKS-1:0] can_pre;
  logic        [     DBANKS-1:0] can_cas;
  q_pick_t                       pick;
  logic        [     DBANKS-1:0] hit_pending;
  logic        [        WRQ_W:0] count;
  q_issue_t                      issue;
  logic                          wr_beat_valid;
  wr_beat_t                      wr_beat;
  logic                          clear_valid;
  dbank_t                        clear_bank;

  cml_mc_wrq u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_wr_valid      (wr_valid),
      .i_wr_req        (wr_req),
      .o_wr_ready      (wr_ready),
      .i_wb_valid      (wb_valid),
      .i_wb_req        (wb_req),
      .o_wb_ready      (wb_ready),
      .i_lookup_valid  (lookup_valid),
      .i_lookup_addr   (lookup_addr),
      .i_lookup_count  (lookup_count),
      .o_lookup_hit    (lookup_hit),
      .o_lookup_entry  (lookup_entry),
      .o_data_ready    (data_ready),
      .i_copy_valid    (copy_req_valid),
      .i_copy_entry    (copy_req_entry),
      .i_copy_slot     (copy_req_slot),
      .o_copy_valid    (copy_valid),
      .o_copy          (copy),
      .i_copy_ready    (copy_ready),
      .o_rmw_valid     (rmw_valid),
      .o_rmw_addr      (rmw_addr),
      .o_rmw_entry     (rmw_entry),
      .i_rmw_ready     (rmw_ready),
      .o_rmw_next_valid(rmw_next_valid),
      .o_rmw_next_bank (rmw_next_bank),
      .i_rd_beat_valid (rd_beat_valid),
      .i_rd_beat       (rd_beat),
      .i_bank_event    (bank_event),
      .i_open_valid    (open_valid),
      .i_open_row      (open_row),
      .i_can_act       (can_act),
      .i_can_pre       (can_pre),
      .i_can_cas       (can_cas),
      .i_write_mode    (1'b1),
      .o_pick          (pick),
      .o_hit_pending   (hit_pending),
      .o_count         (count),
      .i_issue         (issue),
      .o_wr_beat_valid (wr_beat_valid),
      .o_wr_beat       (wr_beat),
      .o_clear_valid   (clear_valid),
      .o_clear_bank    (clear_bank)
  );

  // LINE POOL AND DRAM STORE
  dram_addr_t pool[LINES];
  logic [MC_LINE_W-1:0] mem_data[LINES];
  line_flags_t mem_poison[LINES];
  logic [MC_LINE_W-1:0] gold_data[LINES];  // every accepted write applied in order

  function automatic int pool_index(input dram_addr_t addr);
    for (int i = 0; i < LINES; i++) if (pool[i] == addr) return i;
    return -1;
  endfunction

  function automatic logic [MC_LINE_W-1:0] random_line();
    logic [MC_LINE_W-1:0] line;
    for (int i = 0; i < MC_LINE_W / 32; i++) line[i*32+:32] = $urandom;
    return line;
  endfunction

  function automatic logic [MC_LINE_W-1:0] merge_bytes(input logic [MC_LINE_W-1:0] old,
                                                       input logic [MC_LINE_W-1:0] data,
                                                       input logic [MC_LINE_STRB_W-1:0] sel);
    for (int b = 0; b < MC_LINE_STRB_W; b++) if (sel[b]) old[b*8+:8] = data[b*8+:8];
    return old;
  endfunction

  function automatic line_flags_t words_all(input logic [MC_LINE_STRB_W-1:0] mask);
    line_flags_t flags;
    for (int w = 0; w < MC_LINE_WORDS; w++) flags[w] = &mask[w*8+:8];
    return flags;
  endfunction

  function automatic line_flags_t words_any(input logic [MC_LINE_STRB_W-1:0] mask);
    line_flags_t flags;
    for (int w = 0; w < MC_LINE_WORDS; w++) flags[w] = |mask[w*8+:8];
    return flags;
  endfunction

  // ENTRY MODEL
  // Entries are numbered as in the queue: a new write takes the lowest free entry.
  typedef enum int {
    RMW_NONE,
    RMW_NEED,
    RMW_ASKED
  } rmw_e;

  bit m_held[WRQ_ENTRIES];
  bit m_issued[WRQ_ENTRIES];
  int m_issue_cycle[WRQ_ENTRIES];
  int m_alloc_cycle[WRQ_ENTRIES];
  int m_serial[WRQ_ENTRIES];
  int m_line[WRQ_ENTRIES];
  int m_readers[WRQ_ENTRIES];
  rmw_e m_rmw[WRQ_ENTRIES];
  int m_rmw_since[WRQ_ENTRIES];
  int m_first_read[WRQ_ENTRIES];  // rank of the first read counted while the merge read is due
  int m_complete_since[WRQ_ENTRIES];
  logic [MC_LINE_STRB_W-1:0] m_mask[WRQ_ENTRIES];
  logic [MC_LINE_W-1:0] m_data[WRQ_ENTRIES];
  line_flags_t m_poison[WRQ_ENTRIES];
  int m_versions[WRQ_ENTRIES][$];  // versions of the entry's line, oldest first
  int newest[LINES];  // entry a look-up must find, or -1
  int serial_next = 0;
  int first_read_next = 0;

  // Versions: whole-line snapshots that a copy may return
  logic [MC_LINE_W-1:0] v_data[int];
  line_flags_t v_poison[int];
  bit v_whole[int];
  int version_next = 0;

  function automatic void snapshot(input int e);
    v_data[version_next]   = m_data[e];
    v_poison[version_next] = m_poison[e];
    v_whole[version_next]  = (m_mask[e] == '1);
    m_versions[e].push_back(version_next);
    version_next++;
  endfunction

  function automatic int waiting_entry(input int line);
    for (int e = 0; e < WRQ_ENTRIES; e++)
    if (m_held[e] && !m_issued[e] && m_line[e] == line) return e;
    return -1;
  endfunction

  function automatic int lowest_free();
    for (int e = 0; e < WRQ_ENTRIES; e++) if (!m_held[e]) return e;
    return -1;
  endfunction

  function automatic int held_count();
    int total;
    total = 0;
    for (int e = 0; e < WRQ_ENTRIES; e++) if (m_held[e]) total++;
    return total;
  endfunction

  function automatic int waiting_count();
    int total;
    total = 0;
    for (int e = 0; e < WRQ_ENTRIES; e++) if (m_held[e] && !m_issued[e]) total++;
    return total;
  endfunction

  function automatic bit model_whole(input int e);
    return m_held[e] && m_mask[e] == '1 && m_rmw[e] != RMW_ASKED;
  endfunction

  // Merge read taken next: entries with a counted read in the order of their first one, then
  // the rest oldest first.
  function automatic int model_rmw_next();
    int want;
    want = -1;
    for (int e = 0; e < WRQ_ENTRIES; e++) begin
      if (!m_held[e] || m_rmw[e] != RMW_NEED) continue;
      if (want < 0) want = e;
      else if ((m_readers[e] != 0) != (m_readers[want] != 0)) begin
        if (m_readers[e] != 0) want = e;
      end else if (m_readers[e] != 0) begin
        if (m_first_read[e] < m_first_read[want]) want = e;
      end else if (m_serial[e] < m_serial[want]) begin
        want = e;
      end
    end
    return want;
  endfunction

  // An older entry with a counted read waits behind the next merge read
  function automatic bit model_rmw_reorder(input int want);
    if (want < 0 || m_readers[want] == 0) return 0;
    for (int e = 0; e < WRQ_ENTRIES; e++) begin
      if (m_held[e] && m_rmw[e] == RMW_NEED && m_readers[e] != 0 && m_serial[e] < m_serial[want])
        return 1;
    end
    return 0;
  endfunction

  // BANK MODEL
  logic [DBANKS-1:0] bank_is_open;
  row_t bank_row[DBANKS];

  function automatic bit row_hit(input int e);
    dram_addr_t addr;
    addr = pool[m_line[e]];
    return bank_is_open[addr.bank] && bank_row[addr.bank] == addr.row;
  endfunction

  // KNOBS (percent)
  int write_rate = 0;
  int full_rate = 60;
  int poison_rate = 10;
  int lookup_rate = 0;
  int copy_rate = 50;
  int copy_ready_rate = 80;
  int issue_rate = 0;
  int flag_rate = 60;
  int rmw_ready_rate = 60;
  int event_rate = 10;
  int wra_rate = 30;
  int rmw_delay_max = 30;
  int rmw_gap_max = 0;  // cycles between the two beats of a merge read
  int host_beat_rate = 5;
  int hold_copies = 0;  // copy requests wait
  int forced_line = -1;  // every write goes to this line
  int wb_rate = 0;  // scrub write-backs offered
  int count_rate = 80;  // look-ups that count a reader
  int half_lines = 0;  // writes strobe one half of the line (1), or the lower half (2)

  // Counters
  int writes = 0;
  int merges = 0;
  int partials = 0;
  int lookups = 0;
  int hits = 0;
  int issued_hits = 0;
  int copies = 0;
  int rmw_reads = 0;
  int rmw_poisoned = 0;
  int wr_issues = 0;
  int clears = 0;
  int over_age_picks = 0;
  int full_stalls = 0;
  int merge_into_waiting_rmw = 0;
  int wb_taken_count = 0;
  int wb_held_by_host = 0;  // cycles a write-back waited behind an offered host write
  int wb_withdrawn = 0;  // offers withdrawn because a host write to the line came first
  int wb_over_issued = 0;  // write-backs taken while an issued entry of the line was held
  int uncounted_hits = 0;
  int rmw_reordered = 0;
  int rmw_next_from_pick = 0;  // cycles the next merge read came from the pick  // merge reads taken ahead of an older entry with a counted read

  // STIMULUS STATE
  typedef struct {
    int entry;
    int min_version;
  } read_t;
  read_t counted[$];  // reads counted by a look-up, copy not yet requested

  typedef struct {
    int entry;
    int min_version;
    int slot;
  } copy_t;
  copy_t copy_queue[$];  // copies requested, in order
  int copy_beat = 0;
  bit [COPY_SLOTS-1:0] slot_busy = '0;

  typedef struct {
    int entry;
    int beat0_cycle;
    int beat1_cycle;
    logic [MC_LINE_W-1:0] data;
    line_flags_t poison;
  } rmw_return_t;
  rmw_return_t rmw_returns[$];

  typedef struct {
    int                   due;
    logic                 beat;
    logic [MC_DATA_W-1:0] data;
    beat_flags_t          poison;
  } wr_expect_t;
  wr_expect_t wr_expect[$];
  int clear_expect_bank = -1;

  logic [RSV_W-1:0] bus_rsv = '0;  // bit k: DRAM data bus busy k cycles from now
  bit issue_enable = 0;
  bit wra = 0;
  bank_event_t other_event;
  bit wr_taken = 0;
  bit wb_taken = 0;
  int ready_low_run = 0;
  int wb_low_run = 0;
  int offer_seen_entry = -1;
  int rmw_want = -1;  // model's next merge read, from the state at the start of the cycle
  bit rmw_want_reorder = 0;

  // SCHEDULER SIDE
  // The offer was picked from the flags and bank state of the cycle before, so its command is
  // taken only when its flag is high again and no command touched its bank in that cycle. The
  // scheduler holds every flag of such a bank low, and this keeps a stale ACT, PRE or CAS out.
  // A WR issues only when its two data cycles are free on the DRAM bus.
  logic [DBANKS-1:0] bank_touched_r = '0;
  logic offer_flag;

  always @(posedge clk) begin
    bank_touched_r <= '0;
    if (bank_event.pre && bank_event.all) bank_touched_r <= '1;
    else if (bank_event.act || bank_event.pre) bank_touched_r[bank_event.bank] <= 1'b1;
    if (issue.valid) bank_touched_r[pick.addr.bank] <= 1'b1;
  end

  always_comb begin
    case (pick.need)
      NEED_ACT: offer_flag = can_act[pick.addr.bank];
      NEED_PRE: offer_flag = can_pre[pick.addr.bank];
      default:  offer_flag = can_cas[pick.addr.bank];
    endcase
    offer_flag = offer_flag && !bank_touched_r[pick.addr.bank];
  end

  always_comb begin
    issue = '0;
    bank_event = other_event;
    if (rst_n && issue_enable && pick.valid && offer_flag &&
        (pick.need != NEED_CAS || bus_rsv[3:2] == 2'b00)) begin
      issue.valid = 1'b1;
      issue.entry = pick.entry;
      issue.need  = pick.need;
      bank_event  = '0;
      case (pick.need)
        NEED_ACT: begin
          bank_event.act  = 1'b1;
          bank_event.bank = pick.addr.bank;
          bank_event.row  = pick.addr.row;
        end
        NEED_PRE: begin
          bank_event.pre  = 1'b1;
          bank_event.bank = pick.addr.bank;
        end
        default: begin
          bank_event.pre  = wra;
          bank_event.bank = pick.addr.bank;
        end
      endcase
    end
  end

  always_comb begin
    for (int b = 0; b < DBANKS; b++) begin
      open_valid[b] = bank_is_open[b];
      open_row[b]   = bank_row[b];
    end
  end

  // DRIVERS
  always @(negedge clk) begin
    lookup_valid   <= 1'b0;
    lookup_count   <= 1'b0;
    copy_req_valid <= 1'b0;
    rd_beat_valid  <= 1'b0;
    other_event    <= '0;
    if (rst_n) begin
      drive_write();
      drive_writeback();
      drive_lookup();
      drive_copy_request();
      drive_rd_beat();
      drive_scheduler();
      copy_ready <= ($urandom_range(99) < copy_ready_rate);
      rmw_ready  <= ($urandom_range(99) < rmw_ready_rate);
    end else begin
      wr_valid   <= 1'b0;
      wb_valid   <= 1'b0;
      copy_ready <= 1'b0;
      rmw_ready  <= 1'b0;
      issue_enable = 0;
    end
  end

  task automatic drive_write();
    int line;
    logic [MC_LINE_STRB_W-1:0] strb;
    line_flags_t poison;
    if (wr_valid && !wr_taken) return;  // offer held until taken
    wr_valid <= 1'b0;
    if ($urandom_range(99) >= write_rate) return;
    line = (forced_line >= 0) ? forced_line : $urandom_range(LINES - 1);
    if (half_lines != 0) begin
      strb = (half_lines == 1 && $urandom_range(1) != 0) ?
          {32'hffff_ffff, 32'h0} : {32'h0, 32'hffff_ffff};
    end else if ($urandom_range(99) < full_rate) begin
      strb = '1;
    end else begin
      for (int w = 0; w < MC_LINE_WORDS; w++) begin
        case ($urandom_range(
            3
        ))
          0: strb[w*8+:8] = '0;
          1: strb[w*8+:8] = '1;
          default: strb[w*8+:8] = 8'($urandom);
        endcase
      end
    end
    poison = '0;
    if ($urandom_range(99) < poison_rate) poison = line_flags_t'($urandom);
    wr_valid      <= 1'b1;
    wr_req.addr   <= pool[line];
    wr_req.data   <= random_line();
    wr_req.strb   <= strb;
    wr_req.poison <= poison;
  endtask

  // A write-back is offered only for a line with no unissued entry, and it is withdrawn
  // once a host write to its line has been taken, as the scrub unit does.
  task automatic drive_writeback();
    int line;
    if (wb_valid && !wb_taken) begin
      if (waiting_entry(pool_index(wb_req.addr)) < 0) return;
      wb_withdrawn++;
    end
    wb_valid <= 1'b0;
    if ($urandom_range(99) >= wb_rate) return;
    line = (forced_line >= 0) ? forced_line : $urandom_range(LINES - 1);
    if (waiting_entry(line) >= 0) return;
    wb_valid      <= 1'b1;
    wb_req.addr   <= pool[line];
    wb_req.data   <= random_line();
    wb_req.strb   <= '1;
    wb_req.poison <= ($urandom_range(99) < poison_rate) ? line_flags_t'($urandom) : '0;
  endtask

  task automatic drive_lookup();
    if ($urandom_range(99) >= lookup_rate) return;
    if (counted.size() + copy_queue.size() >= 40) return;
    lookup_valid <= 1'b1;
    lookup_count <= ($urandom_range(99) < count_rate);
    lookup_addr  <= pool[(forced_line>=0)?forced_line : $urandom_range(LINES-1)];
  endtask

  task automatic drive_copy_request();
    int ready[$];
    int pick_index;
    int slot;
    if (hold_copies != 0 || counted.size() == 0 || slot_busy == '1) return;
    if ($urandom_range(99) >= copy_rate) return;
    ready = counted.find_index(item) with (data_ready[item.entry]);
    if (ready.size() == 0) return;
    pick_index = ready[$urandom_range(ready.size()-1)];
    slot = 0;
    while (slot_busy[slot]) slot++;
    slot_busy[slot] = 1;
    copy_req_valid <= 1'b1;
    copy_req_entry <= wrq_idx_t'(counted[pick_index].entry);
    copy_req_slot  <= ret_idx_t'(slot);
    copy_queue.push_back('{counted[pick_index].entry, counted[pick_index].min_version, slot});
    counted.delete(pick_index);
  endtask

  task automatic drive_rd_beat();
    foreach (rmw_returns[i]) begin
      if (rmw_returns[i].beat0_cycle == cycle || rmw_returns[i].beat1_cycle == cycle) begin
        int beat;
        beat = (rmw_returns[i].beat0_cycle == cycle) ? 0 : 1;
        rd_beat_valid <= 1'b1;
        rd_beat.tag.kind <= RD_RMW;
        rd_beat.tag.index <= WRQ_W'(rmw_returns[i].entry);
        rd_beat.beat <= 1'(beat);
        rd_beat.data <= rmw_returns[i].data[beat*MC_DATA_W+:MC_DATA_W];
        rd_beat.poison <= rmw_returns[i].poison[beat*MC_WORDS_PER_BEAT+:MC_WORDS_PER_BEAT];
        rd_beat.corrected <= beat_flags_t'($urandom);
        return;
      end
    end
    // Host read data on a free bus cycle, which the queue must ignore
    if (!bus_rsv[0] && $urandom_range(99) < host_beat_rate) begin
      logic [MC_LINE_W-1:0] line;
      line = random_line();
      rd_beat_valid <= 1'b1;
      rd_beat.tag.kind <= RD_HOST;
      rd_beat.tag.index <= WRQ_W'($urandom_range(15));
      rd_beat.beat <= 1'($urandom);
      rd_beat.data <= line[MC_DATA_W-1:0];
      rd_beat.poison <= beat_flags_t'($urandom);
    end
  endtask

  task automatic drive_scheduler();
    int b;
    for (int i = 0; i < DBANKS; i++) begin
      can_act[i] <= ($urandom_range(99) < flag_rate);
      can_pre[i] <= ($urandom_range(99) < flag_rate);
      can_cas[i] <= ($urandom_range(99) < flag_rate);
    end
    issue_enable = ($urandom_range(99) < issue_rate);
    wra = ($urandom_range(99) < wra_rate);
    // Commands of the read side, when the write queue does not issue
    if ($urandom_range(99) < event_rate) begin
      b = pool[$urandom_range(LINES-1)].bank;
      if ($urandom_range(19) == 0) begin
        other_event.pre <= 1'b1;
        other_event.all <= 1'b1;
      end else if (bank_is_open[b]) begin
        other_event.pre  <= 1'b1;
        other_event.bank <= dbank_t'(b);
      end else begin
        other_event.act  <= 1'b1;
        other_event.bank <= dbank_t'(b);
        other_event.row  <= row_t'($urandom_range(2));
      end
    end
  endtask

  // MONITOR
  // Outputs are compared with the model before this edge's updates are applied to it.
  always @(posedge clk) begin
    wr_taken <= wr_valid && wr_ready;
    wb_taken <= wb_valid && wb_ready;
    if (rst_n) begin
      check_outputs();
      apply_edge();
    end
  end

  task automatic check_outputs();
    int want;

    // Look-up answer
    if (lookup_valid) begin
      int line;
      line = pool_index(lookup_addr);
      want = newest[line];
      if (lookup_hit != (want >= 0) || (want >= 0 && int'(lookup_entry) != want)) begin
        fail($sformatf(
             "look-up of line %0d: hit %0d entry %0d, model %0d",
             line,
             lookup_hit,
             lookup_entry,
             want
             ));
      end
    end

    // Data ready: only for whole lines, and soon after a line is whole
    for (int e = 0; e < WRQ_ENTRIES; e++) begin
      if (data_ready[e] && !model_whole(e)) begin
        fail($sformatf("entry %0d data ready before its line is whole", e));
      end
      if (model_whole(e) && !data_ready[e]) begin
        if (m_complete_since[e] < 0) m_complete_since[e] = cycle;
        else if (cycle - m_complete_since[e] > DATA_READY_LIMIT)
          fail($sformatf("entry %0d whole but not data ready", e));
      end else begin
        m_complete_since[e] = -1;
      end
    end

    // Intake stops only when the queue is full, or for a short while
    if (wr_valid && !wr_ready) begin
      if (held_count() == WRQ_ENTRIES) full_stalls++;
      else ready_low_run++;
      if (ready_low_run > READY_LIMIT) begin
        $display("debug held %0d dut held %b op %0d stage %0d", held_count(), u_dut.held_r,
                 u_dut.op_count, u_dut.stage_r);
        fail("o_wr_ready low with free entries");
      end
    end else begin
      ready_low_run = 0;
    end
    if (held_count() == WRQ_ENTRIES && wr_ready) fail("o_wr_ready high with every entry held");

    // Write-backs: only with no host write offered, into a free entry
    if (wb_ready && wr_valid) fail("o_wb_ready high with a host write offered");
    if (wb_ready && held_count() == WRQ_ENTRIES) fail("o_wb_ready high with every entry held");
    if (wb_valid && wr_valid) wb_held_by_host++;
    if (wb_valid && !wb_ready && !wr_valid && held_count() < WRQ_ENTRIES) wb_low_run++;
    else wb_low_run = 0;
    if (wb_low_run > READY_LIMIT) fail("o_wb_ready low with free entries and no host write");

    // No write to a line whose newest entry is not whole while a counted read waits for it
    if (wr_valid && wr_ready) begin
      want = newest[pool_index(wr_req.addr)];
      if (want >= 0 && m_readers[want] != 0 && !model_whole(want)) begin
        fail($sformatf("write taken into entry %0d while its counted read waits", want));
      end
    end

    // Count of writes not issued
    if (int'(count) != waiting_count()) begin
      fail($sformatf("count %0d, model %0d", count, waiting_count()));
    end

    // Pick
    check_pick();

    // Write data at issue + 2 and issue + 3
    if (wr_expect.size() != 0 && wr_expect[0].due == cycle) begin
      if (!wr_beat_valid) fail("write data beat missing");
      if (wr_beat.beat != wr_expect[0].beat || wr_beat.data !== wr_expect[0].data ||
          wr_beat.poison != wr_expect[0].poison) begin
        fail($sformatf("write data beat %0d differs from the model", wr_expect[0].beat));
      end
      void'(wr_expect.pop_front());
    end else if (wr_beat_valid) begin
      fail("write data beat with no WR");
    end

    // Bank clear one cycle after the WR that leaves its bank empty
    if (clear_valid != (clear_expect_bank >= 0) ||
        (clear_valid && int'(clear_bank) != clear_expect_bank)) begin
      fail($sformatf(
           "clear %0d bank %0d, model bank %0d", clear_valid, clear_bank, clear_expect_bank));
    end
    if (clear_valid) clears++;

    // Copies
    if (copy_valid && copy_ready) check_copy_beat();

    // Read-modify-write request
    if (rmw_valid) begin
      int e;
      e = rmw_entry;
      if (!m_held[e] || m_issued[e] || pool[m_line[e]] != rmw_addr) begin
        fail($sformatf("read-modify-write request for entry %0d that the model does not hold", e));
      end
      if (offer_seen_entry != e) begin
        if (e != rmw_want) begin
          fail($sformatf("read-modify-write of entry %0d offered, model entry %0d", e, rmw_want));
        end
        if (rmw_want_reorder) rmw_reordered++;
        if (m_rmw[e] == RMW_ASKED) fail($sformatf("second read-modify-write of entry %0d", e));
        if (m_rmw[e] == RMW_NONE && m_mask[e] != '1) fail("read-modify-write not needed");
        m_rmw[e] = RMW_ASKED;
        offer_seen_entry = e;
      end
    end

    // Next merge read: the request on offer, or else the model's choice of the last cycle
    begin
      bit     want_valid;
      dbank_t want_bank;
      want_valid = rmw_valid || rmw_want >= 0;
      want_bank  = rmw_valid ? rmw_addr.bank : (rmw_want >= 0) ? pool[m_line[rmw_want]].bank : '0;
      if (rmw_next_valid != want_valid || (want_valid && rmw_next_bank != want_bank)) begin
        fail($sformatf(
             "next merge read %0b bank %0d, model %0b bank %0d",
             rmw_next_valid,
             rmw_next_bank,
             want_valid,
             want_bank
             ));
      end
      if (rmw_next_valid && !rmw_valid) rmw_next_from_pick++;
    end
    for (int e = 0; e < WRQ_ENTRIES; e++) begin
      if (m_held[e] && m_rmw[e] == RMW_NEED && cycle - m_rmw_since[e] > RMW_OFFER_LIMIT)
        fail($sformatf("entry %0d waits for its read-modify-write request", e));
    end
  endtask

  // PICK MODEL
  // The pick made in a cycle is offered in the next one and withdrawn there if its entry is no
  // longer complete. The entry on offer takes no part in the pick made while it is offered.
  int made_entry = -1;  // -1 when no entry was picked
  int made_cycle = -1;
  need_e made_need;
  bit made_last;
  bit made_over;

  // Oldest candidate: entries at the age limit, then row hits, then the rest. A bank with an
  // entry at the age limit takes no CAS from a younger entry.
  task automatic check_pick();
    bit cand[WRQ_ENTRIES];
    bit over[WRQ_ENTRIES];
    bit bank_old[DBANKS];
    bit any_over;
    bit any_hit;
    int want;
    int on_offer;
    int offer;

    // Offer of the previous pick
    on_offer = (made_cycle == cycle - 1) ? made_entry : -1;
    offer = on_offer;
    if (offer >= 0 && !(m_held[offer] && !m_issued[offer] && data_ready[offer])) offer = -1;
    if (pick.valid != (offer >= 0))
      fail($sformatf("pick valid %0d, model entry %0d picked a cycle before", pick.valid, offer));
    if (offer >= 0) begin
      dram_addr_t addr;
      addr = pool[m_line[offer]];
      if (int'(pick.entry) != offer || pick.need != made_need || pick.addr != addr ||
          pick.last_hit != made_last || pick.over_age != made_over || pick.no_dram || pick.kept)
      begin
        fail($sformatf(
             "pick entry %0d need %0d last %0d old %0d line %h, model %0d need %0d last %0d old %0d line %h",
             pick.entry,
             pick.need,
             pick.last_hit,
             pick.over_age,
             pick.addr,
             offer,
             made_need,
             made_last,
             made_over,
             addr
             ));
      end
      if (made_over) over_age_picks++;
    end

    // Pick made in this cycle
    for (int b = 0; b < DBANKS; b++) bank_old[b] = 0;
    for (int e = 0; e < WRQ_ENTRIES; e++) begin
      int age;
      age = cycle - m_alloc_cycle[e];
      if (age > 4095) age = 4095;
      over[e] = m_held[e] && !m_issued[e] && data_ready[e] && age >= int'(cfg.age_limit);
      if (over[e]) bank_old[pool[m_line[e]].bank] = 1;
    end
    any_over = 0;
    any_hit  = 0;
    for (int e = 0; e < WRQ_ENTRIES; e++) begin
      dram_addr_t addr;
      addr = pool[m_line[e]];
      cand[e] = 0;
      if (m_held[e] && !m_issued[e] && data_ready[e] && e != on_offer) begin
        if (row_hit(e)) cand[e] = can_cas[addr.bank] && (over[e] || !bank_old[addr.bank]);
        else if (bank_is_open[addr.bank]) cand[e] = can_pre[addr.bank];
        else cand[e] = can_act[addr.bank];
      end
      if (cand[e] && over[e]) any_over = 1;
      if (cand[e] && row_hit(e)) any_hit = 1;
    end
    want = -1;
    for (int e = 0; e < WRQ_ENTRIES; e++) begin
      if (!cand[e] || (any_over && !over[e]) || (!any_over && any_hit && !row_hit(e))) continue;
      if (want < 0 || m_serial[e] < m_serial[want]) want = e;
    end
    made_entry = want;
    made_cycle = cycle;
    if (want >= 0) begin
      dram_addr_t addr;
      addr = pool[m_line[want]];
      made_need = row_hit(want) ? NEED_CAS : (bank_is_open[addr.bank] ? NEED_PRE : NEED_ACT);
      made_over = over[want];
      made_last = row_hit(want);
      for (int e = 0; e < WRQ_ENTRIES; e++) begin
        if (e != want && m_held[e] && !m_issued[e] && row_hit(
                e
            ) && pool[m_line[e]].bank == addr.bank)
          made_last = 0;
      end
    end
    for (int b = 0; b < DBANKS; b++) begin
      bit pending;
      pending = 0;
      for (int e = 0; e < WRQ_ENTRIES; e++) begin
        if (m_held[e] && !m_issued[e] && row_hit(e) && pool[m_line[e]].bank == dbank_t'(b))
          pending = 1;
      end
      if (hit_pending[b] != pending) fail($sformatf("hit pending of bank %0d wrong", b));
    end
  endtask

  task automatic check_copy_beat();
    int e;
    int beat;
    bit found;
    if (copy_queue.size() == 0) fail("copy beat with no copy requested");
    e = copy_queue[0].entry;
    if (int'(copy.slot) != copy_queue[0].slot || int'(copy.beat) != copy_beat) begin
      fail($sformatf(
           "copy slot %0d beat %0d, model slot %0d beat %0d",
           copy.slot,
           copy.beat,
           copy_queue[0].slot,
           copy_beat
           ));
    end
    beat  = copy_beat;
    found = 0;
    for (int i = 0; i < m_versions[e].size(); i++) begin
      int v;
      v = m_versions[e][i];
      if (v >= copy_queue[0].min_version && v_whole[v] &&
          v_data[v][beat*MC_DATA_W+:MC_DATA_W] === copy.data &&
          v_poison[v][beat*MC_WORDS_PER_BEAT+:MC_WORDS_PER_BEAT] == copy.poison)
        found = 1;
    end
    if (!found)
      fail($sformatf("copy beat %0d of entry %0d matches no version of its line", beat, e));
  endtask

  task automatic apply_edge();
    int release_list[$];
    int alloc_entry;
    int issue_entry;
    int lookup_line;

    // The merge read and releases use the state at the start of the cycle
    rmw_want = model_rmw_next();
    rmw_want_reorder = model_rmw_reorder(rmw_want);
    lookup_line = (lookup_valid && lookup_count) ? pool_index(lookup_addr) : -1;
    for (int e = 0; e < WRQ_ENTRIES; e++) begin
      if (m_held[e] && m_issued[e] && cycle - m_issue_cycle[e] >= 2 && m_readers[e] == 0 &&
          !(lookup_line >= 0 && newest[lookup_line] == e))
        release_list.push_back(e);
    end
    alloc_entry = lowest_free();

    // Look-up: one more reader of the newest entry of the line, when counted
    if (lookup_valid && !lookup_count && newest[pool_index(lookup_addr)] >= 0) uncounted_hits++;
    if (lookup_line >= 0) begin
      lookups++;
      if (newest[lookup_line] >= 0) begin
        int e;
        e = newest[lookup_line];
        if (m_readers[e] == 0 && m_rmw[e] == RMW_NEED) m_first_read[e] = first_read_next++;
        m_readers[e]++;
        counted.push_back('{e, m_versions[e][$]});
        hits++;
        if (m_issued[e]) issued_hits++;
      end
    end

    // Issue
    issue_entry = -1;
    if (issue.valid) begin
      dram_addr_t addr;
      if (int'(issue.entry) != int'(pick.entry)) fail("testbench issued another entry");
      addr = pool[m_line[issue.entry]];
      case (issue.need)
        NEED_ACT: begin
          bank_is_open[addr.bank] = 1;
          bank_row[addr.bank] = addr.row;
        end
        NEED_PRE: bank_is_open[addr.bank] = 0;
        default: begin
          int e;
          e = issue.entry;
          issue_entry = e;
          m_issued[e] = 1;
          m_issue_cycle[e] = cycle;
          mem_data[m_line[e]] = m_data[e];
          mem_poison[m_line[e]] = m_poison[e];
          wr_expect.push_back('{cycle + 2, 1'b0, m_data[e][MC_DATA_W-1:0], m_poison[e][3:0]});
          wr_expect.push_back('{cycle + 3, 1'b1, m_data[e][MC_LINE_W-1:MC_DATA_W], m_poison[e][7:4]
                              });
          bus_rsv[2] = 1;
          bus_rsv[3] = 1;
          if (bank_event.pre) bank_is_open[addr.bank] = 0;
          wr_issues++;
        end
      endcase
    end else if (bank_event.act) begin
      bank_is_open[bank_event.bank] = 1;
      bank_row[bank_event.bank] = bank_event.row;
    end else if (bank_event.pre) begin
      if (bank_event.all) bank_is_open = '0;
      else bank_is_open[bank_event.bank] = 0;
    end

    // Write intake
    if (wr_valid && wr_ready) begin
      int line;
      int e;
      line_flags_t any;
      line_flags_t all;
      line = pool_index(wr_req.addr);
      e = waiting_entry(line);
      if (e == issue_entry) e = -1;
      any = words_any(wr_req.strb);
      all = words_all(wr_req.strb);
      gold_data[line] = merge_bytes(gold_data[line], wr_req.data, wr_req.strb);
      if (e >= 0) begin
        merges++;
        if (m_rmw[e] == RMW_ASKED) merge_into_waiting_rmw++;
      end else begin
        if (alloc_entry < 0) fail("write taken with every entry held");
        e = alloc_entry;
        m_held[e] = 1;
        m_issued[e] = 0;
        m_alloc_cycle[e] = cycle;
        m_serial[e] = serial_next++;
        m_line[e] = line;
        m_readers[e] = 0;
        m_mask[e] = '0;
        m_poison[e] = '0;
        m_data[e] = 'x;
        m_rmw[e] = RMW_NEED;
        m_rmw_since[e] = cycle;
        m_first_read[e] = -1;
        m_versions[e].delete();
        newest[line] = e;
      end
      for (int w = 0; w < MC_LINE_WORDS; w++) begin
        if (any[w]) m_poison[e][w] = wr_req.poison[w] || (m_poison[e][w] && !all[w]);
      end
      m_data[e] = merge_bytes(m_data[e], wr_req.data, wr_req.strb);
      m_mask[e] |= wr_req.strb;
      if (m_mask[e] == '1 && m_rmw[e] == RMW_NEED) m_rmw[e] = RMW_NONE;
      if (m_mask[e] != '1) partials++;
      snapshot(e);
      writes++;
    end

    // Scrub write-back: a new entry for a whole line, never a merge
    if (wb_valid && wb_ready) begin
      int line;
      int e;
      line = pool_index(wb_req.addr);
      if (waiting_entry(line) >= 0) fail("testbench offered a write-back over an unissued entry");
      if (newest[line] >= 0) wb_over_issued++;
      e = alloc_entry;
      if (e < 0) fail("write-back taken with every entry held");
      gold_data[line] = wb_req.data;
      m_held[e] = 1;
      m_issued[e] = 0;
      m_alloc_cycle[e] = cycle;
      m_serial[e] = serial_next++;
      m_line[e] = line;
      m_readers[e] = 0;
      m_mask[e] = '1;
      m_poison[e] = wb_req.poison;
      m_data[e] = wb_req.data;
      m_rmw[e] = RMW_NONE;
      m_versions[e].delete();
      newest[line] = e;
      snapshot(e);
      writes++;
      wb_taken_count++;
    end

    // Read-modify-write: the request takes the line as DRAM holds it now
    if (rmw_valid && rmw_ready) begin
      rmw_return_t item;
      int delay;
      int gap;
      delay = 6 + $urandom_range(rmw_delay_max);
      // One merge read in ten is spread, because a long gap holds the bus for the whole burst
      gap   = ($urandom_range(9) == 0) ? 1 + $urandom_range(rmw_gap_max) : 1;
      for (int k = 0; k <= gap; k++) begin
        if (delay + gap >= RSV_W) fail("DRAM data bus booked too far ahead");
        if (bus_rsv[delay+k]) begin
          delay = delay + k + 1;
          k = -1;
        end
      end
      for (int k = 0; k <= gap; k++) bus_rsv[delay+k] = 1;
      item.entry = rmw_entry;
      item.beat0_cycle = cycle + delay;
      item.beat1_cycle = cycle + delay + gap;
      item.data = mem_data[m_line[rmw_entry]];
      item.poison = mem_poison[m_line[rmw_entry]];
      if (item.poison != 0) rmw_poisoned++;
      rmw_returns.push_back(item);
      offer_seen_entry = -1;
      rmw_reads++;
    end
    if (rd_beat_valid && rd_beat.tag.kind == RD_RMW && rd_beat.beat) begin
      int e;
      int found;
      line_flags_t covered;
      found = -1;
      foreach (rmw_returns[i]) if (rmw_returns[i].beat1_cycle == cycle) found = i;
      if (found < 0) fail("testbench lost a read-modify-write return");
      e = rmw_returns[found].entry;
      covered = words_all(m_mask[e]);
      m_data[e] = merge_bytes(rmw_returns[found].data, m_data[e], m_mask[e]);
      m_poison[e] = m_poison[e] | (rmw_returns[found].poison & ~covered);
      m_mask[e] = '1;
      m_rmw[e] = RMW_NONE;
      snapshot(e);
      rmw_returns.delete(found);
    end

    // Copy beats
    if (copy_valid && copy_ready) begin
      if (copy_beat == 1) begin
        m_readers[copy_queue[0].entry]--;
        slot_busy[copy_queue[0].slot] = 0;
        void'(copy_queue.pop_front());
        copies++;
      end
      copy_beat = 1 - copy_beat;
    end

    // Clear after the WR that leaves its bank with no pending write
    clear_expect_bank = -1;
    if (issue_entry >= 0) begin
      int bank;
      int pending;
      bank = pool[m_line[issue_entry]].bank;
      pending = 0;
      for (int e = 0; e < WRQ_ENTRIES; e++)
      if (m_held[e] && !m_issued[e] && pool[m_line[e]].bank == bank) pending++;
      if (pending == 0) clear_expect_bank = bank;
    end

    // Releases at the end of the cycle
    foreach (release_list[i]) begin
      int e;
      e = release_list[i];
      m_held[e] = 0;
      if (newest[m_line[e]] == e) newest[m_line[e]] = -1;
      m_versions[e].delete();
    end

    bus_rsv = bus_rsv >> 1;
  endtask

  // SEQUENCING
  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic bit idle();
    return held_count() == 0 && counted.size() == 0 && copy_queue.size() == 0 &&
        rmw_returns.size() == 0 && wr_expect.size() == 0 && !wr_valid && !wb_valid;
  endfunction

  task automatic drain(input string phase);
    int start;
    write_rate      = 0;
    wb_rate         = 0;
    count_rate      = 100;
    lookup_rate     = 0;
    hold_copies     = 0;
    copy_rate       = 100;
    copy_ready_rate = 100;
    issue_rate      = 100;
    flag_rate       = 100;
    rmw_ready_rate  = 100;
    forced_line     = -1;
    start           = cycle;
    while (!idle()) begin
      @(posedge clk);
      if (cycle - start > DRAIN_LIMIT) begin
        fail($sformatf("%s did not drain: %0d entries held", phase, held_count()));
      end
    end
    wait_cycles(4);
    for (int line = 0; line < LINES; line++) begin
      if (mem_data[line] !== gold_data[line])
        fail($sformatf("%s: line %0d in DRAM differs", phase, line));
    end
  endtask

  task automatic random_phase(input string name, input int cycles, input int writes_pct,
                              input int full_pct, input int lookups_pct, input int issues_pct,
                              input int flags_pct, input int age);
    write_rate      = writes_pct;
    wb_rate         = writes_pct / 4;
    count_rate      = 80;
    full_rate       = full_pct;
    lookup_rate     = lookups_pct;
    issue_rate      = issues_pct;
    flag_rate       = flags_pct;
    copy_rate       = 50;
    copy_ready_rate = 70;
    rmw_ready_rate  = 60;
    cfg.age_limit   = AGE_W'(age);
    wait_cycles(cycles);
    drain(name);
    $display(
        "%s: %0d writes (%0d merges, %0d partial), %0d look-ups (%0d hits, %0d on issued), %0d copies, %0d RMW reads (%0d poisoned), %0d WR, %0d clears, %0d old picks, %0d full stalls",
        name, writes, merges, partials, lookups, hits, issued_hits, copies, rmw_reads,
        rmw_poisoned, wr_issues, clears, over_age_picks, full_stalls);
  endtask

  // A read counted on entry k waits while k issues and new writes fill every other entry.
  // Entry k must stay held, and the read must still copy the line it looked up.
  task automatic check_reader_holds_entry();
    int k;
    int start;
    hold_copies = 1;
    full_rate   = 100;
    issue_rate  = 0;

    // One entry per pool line, each with a counted read
    for (int line = 0; line < LINES; line++) begin
      forced_line = line;
      write_rate  = 100;
      while (waiting_entry(line) < 0) @(posedge clk);
    end
    write_rate = 0;
    start = cycle;
    for (int line = 0; line < LINES; line++) begin
      while (!data_ready[waiting_entry(
          line
      )]) begin
        @(posedge clk);
        if (cycle - start > 1000) fail("directed lines never became data ready");
      end
    end
    k = waiting_entry(0);
    for (int line = 0; line < LINES; line++) begin
      @(negedge clk);
      forced_line = line;
      lookup_rate = 100;
      @(posedge clk);
      #1;
      lookup_rate = 0;
    end
    wait_cycles(2);
    if (m_readers[k] == 0) fail("directed look-up did not count a reader");

    // Issue them all
    flag_rate = 100;
    issue_rate = 100;
    start = cycle;
    while (waiting_count() != 0) begin
      @(posedge clk);
      if (cycle - start > 2000) fail("entries with readers never issued");
    end
    issue_rate = 0;

    // New writes of the same lines fill the queue
    for (int line = 0; line < LINES && held_count() < WRQ_ENTRIES; line++) begin
      forced_line = line;
      write_rate  = 100;
      while (waiting_entry(line) < 0 && held_count() < WRQ_ENTRIES) @(posedge clk);
    end
    forced_line = 5;
    wait_cycles(20);
    write_rate  = 0;
    forced_line = -1;
    if (held_count() != WRQ_ENTRIES) fail($sformatf("queue holds %0d entries", held_count()));
    if (!m_held[k] || m_line[k] != 0) fail("entry with a reader was given up");
    if (full_stalls == 0) fail("intake did not stop on a full queue");

    // Let the reads copy
    copy_ready_rate = 30;
    hold_copies = 0;
    drain("reader holds entry");
    $display("reader holds entry: entry %0d kept through its WR and a full queue", k);
  endtask

  // Merges into entries that wait for their read-modify-write data.
  task automatic check_merge_during_rmw();
    int start;
    full_rate     = 0;
    rmw_delay_max = 60;
    issue_rate    = 0;
    write_rate    = 60;
    start         = cycle;
    while (merge_into_waiting_rmw < 20) begin
      @(posedge clk);
      if (cycle - start > 20000) fail("no merge met a read-modify-write in flight");
    end
    rmw_delay_max = 30;
    drain("merge during read-modify-write");
    $display("merge during read-modify-write: %0d merges into entries waiting for DRAM data",
             merge_into_waiting_rmw);
  endtask

  task automatic reset_model();
    for (int e = 0; e < WRQ_ENTRIES; e++) begin
      m_held[e] = 0;
      m_issued[e] = 0;
      m_readers[e] = 0;
      m_rmw[e] = RMW_NONE;
      m_first_read[e] = -1;
      m_complete_since[e] = -1;
      m_versions[e].delete();
      m_alloc_cycle[e] = 0;
      m_serial[e] = 0;
      m_line[e] = 0;
    end
    for (int line = 0; line < LINES; line++) newest[line] = -1;
    counted.delete();
    copy_queue.delete();
    copy_beat = 0;
    slot_busy = '0;
    rmw_returns.delete();
    wr_expect.delete();
    clear_expect_bank = -1;
    bus_rsv = '0;
    offer_seen_entry = -1;
    rmw_want = -1;
    rmw_want_reorder = 0;
    bank_is_open = '0;
    ready_low_run = 0;
  endtask

  // Reset with entries at every stage, then a write in the first cycle after reset.
  task automatic check_reset();
    write_rate  = 60;
    full_rate   = 50;
    lookup_rate = 20;
    issue_rate  = 30;
    flag_rate   = 60;
    wait_cycles(300 + $urandom_range(50));
    @(negedge clk);
    rst_n = 1'b0;
    write_rate = 0;
    lookup_rate = 0;
    issue_rate = 0;
    wait_cycles(1);
    #1;
    wr_valid = 1'b0;
    reset_model();
    // DRAM keeps what issued writes left there.
    for (int line = 0; line < LINES; line++) gold_data[line] = mem_data[line];
    wait_cycles(3);
    @(negedge clk);
    #1;
    rst_n = 1'b1;
    wr_valid = 1'b1;
    wr_req.addr = pool[2];
    wr_req.data = random_line();
    wr_req.strb = '1;
    wr_req.poison = '0;
    @(posedge clk);
    #1;
    if (!m_held[0] || m_line[0] != 2) fail("write in the first cycle after reset was lost");
    drain("after reset");
  endtask


  // DIRECTED CASES
  task automatic look_up_line(input int line);
    int e;
    e = newest[line];
    forced_line = line;
    lookup_rate = 100;
    while (m_readers[e] == 0) @(posedge clk);
    #1;
    lookup_rate = 0;
  endtask

  task automatic write_whole_line(input int line);
    int start;
    full_rate   = 100;
    forced_line = line;
    write_rate  = 100;
    while (waiting_entry(line) < 0) @(posedge clk);
    #1;
    write_rate = 0;
    start = cycle;
    while (!data_ready[waiting_entry(
        line
    )]) begin
      @(posedge clk);
      if (cycle - start > 100) fail("directed line never became data ready");
    end
  endtask

  task automatic wait_copied(input int e, input int limit, input string what);
    int start;
    start = cycle;
    while (m_readers[e] != 0) begin
      @(posedge clk);
      if (cycle - start > limit) fail($sformatf("%s: read of entry %0d not copied", what, e));
    end
    $display("%s: read of entry %0d copied after %0d cycles", what, e, cycle - start);
  endtask

  // A forwarded read waits while one-beat writes to its line arrive every cycle. The writes
  // are held at intake, so the entry becomes data ready and the read copies it.
  task automatic check_copy_under_merges();
    int e;
    issue_rate  = 0;
    hold_copies = 1;
    write_whole_line(3);
    e = waiting_entry(3);
    look_up_line(3);
    half_lines = 1;
    write_rate = 100;
    wait_cycles(8);
    hold_copies = 0;
    wait_copied(e, 30, "copy under merges");
    half_lines = 0;
    drain("copy under merges");
  endtask

  // A forwarded read of an issued entry waits for its copy while one-beat writes merge into
  // another line at the full rate. The copy goes ahead of the line writes.
  task automatic check_copy_ahead_of_line_writes();
    int e;
    int start;
    issue_rate  = 0;
    hold_copies = 1;
    write_whole_line(4);
    e = waiting_entry(4);
    look_up_line(4);
    flag_rate = 100;
    issue_rate = 100;
    start = cycle;
    while (!m_issued[e]) begin
      @(posedge clk);
      if (cycle - start > 100) fail("directed entry never issued");
    end
    #1;
    issue_rate = 0;
    write_whole_line(5);
    half_lines = 1;
    write_rate = 100;
    wait_cycles(8);
    hold_copies = 0;
    wait_copied(e, 20, "copy ahead of line writes");
    write_rate = 0;
    half_lines = 0;
    drain("copy ahead of line writes");
  endtask

  // Four partial writes wait for their merge reads, the oldest one offered and held. A read
  // then looks up the youngest, which must be offered next.
  task automatic check_rmw_reader_first();
    int entries[4];
    int start;
    issue_rate     = 0;
    hold_copies    = 1;
    rmw_ready_rate = 0;
    half_lines     = 2;
    wait_cycles(2);
    for (int i = 0; i < 4; i++) begin
      forced_line = 6 + i;
      write_rate  = 100;
      while (waiting_entry(6 + i) < 0) @(posedge clk);
      #1;
      write_rate = 0;
      entries[i] = waiting_entry(6 + i);
    end
    half_lines = 0;
    wait_cycles(4);
    if (!rmw_valid || int'(rmw_entry) != entries[0]) fail("oldest partial write not offered");
    look_up_line(9);
    wait_cycles(2);
    rmw_ready_rate = 100;
    start = cycle;
    while (!rmw_valid || int'(rmw_entry) == entries[0]) begin
      @(posedge clk);
      if (cycle - start > 50) fail("no second read-modify-write offered");
    end
    if (int'(rmw_entry) != entries[3]) begin
      fail($sformatf(
           "read-modify-write of entry %0d offered ahead of entry %0d with a read",
           rmw_entry,
           entries[3]
           ));
    end
    hold_copies = 0;
    wait_copied(entries[3], 200, "read-modify-write with a read first");
    drain("read-modify-write with a read first");
  endtask

  // Six partial writes wait with the oldest one's merge read offered and held. Reads are then
  // counted on the others in an order unlike the entry order, one entry twice. The merge reads
  // must follow the first read of each entry, and the entry without a read must come last.
  task automatic count_read(input int line);
    int e;
    int readers_then;
    e = newest[line];
    readers_then = m_readers[e];
    forced_line = line;
    count_rate = 100;
    lookup_rate = 100;
    while (m_readers[e] == readers_then) @(posedge clk);
    #1;
    lookup_rate = 0;
  endtask

  task automatic check_rmw_first_read_order();
    int entries[6];
    int read_lines[5] = '{22, 19, 23, 20, 19};
    int want[6];
    int seen[$];
    int start;
    issue_rate     = 0;
    hold_copies    = 1;
    rmw_ready_rate = 0;
    half_lines     = 2;
    wait_cycles(2);
    for (int i = 0; i < 6; i++) begin
      forced_line = 18 + i;
      write_rate  = 100;
      while (waiting_entry(18 + i) < 0) @(posedge clk);
      #1;
      write_rate = 0;
      entries[i] = waiting_entry(18 + i);
    end
    half_lines = 0;
    wait_cycles(4);
    if (!rmw_valid || int'(rmw_entry) != entries[0]) fail("oldest partial write not offered");
    foreach (read_lines[i]) begin
      count_read(read_lines[i]);
      wait_cycles($urandom_range(3));
    end
    want = '{entries[0], entries[4], entries[1], entries[5], entries[2], entries[3]};
    rmw_ready_rate = 100;
    start = cycle;
    seen.push_back(entries[0]);
    while (seen.size() < 6) begin
      @(posedge clk);
      if (rmw_valid && int'(rmw_entry) != seen[$]) seen.push_back(int'(rmw_entry));
      if (cycle - start > 400) fail("merge reads of the directed entries not all offered");
    end
    foreach (want[i]) begin
      if (seen[i] != want[i]) begin
        fail($sformatf(
             "merge read %0d went to entry %0d, first-read order wants entry %0d",
             i,
             seen[i],
             want[i]
             ));
      end
    end
    hold_copies = 0;
    drain("merge reads in first-read order");
    $display("merge reads in first-read order: entries %0d %0d %0d %0d %0d %0d", seen[0], seen[1],
             seen[2], seen[3], seen[4], seen[5]);
  endtask

  // Merge reads of which one in ten has its beat 1 up to 21 cycles after beat 0.
  task automatic check_rmw_beat_gap();
    rmw_gap_max = 20;
    random_phase("merge read beats apart", 4000, 50, 30, 20, 40, 60, 128);
    rmw_gap_max = 0;
  endtask

  // Eight partial writes wait with their merge reads held back. The reads are then taken one
  // a cycle and their data lands back to back, while whole-line writes arrive every cycle and
  // issue at once, so write data reads also take the buffer port. Landings must never find the
  // line-write queue full.
  task automatic check_rmw_landing_burst();
    int lines_done;
    issue_rate     = 0;
    rmw_ready_rate = 0;
    half_lines     = 2;
    for (int i = 0; i < 8; i++) begin
      forced_line = 10 + i;
      write_rate  = 100;
      while (waiting_entry(10 + i) < 0) @(posedge clk);
      #1;
      write_rate = 0;
    end
    half_lines  = 0;
    forced_line = -1;
    wait_cycles(4);
    lines_done     = rmw_reads;
    rmw_delay_max  = 0;
    rmw_ready_rate = 100;
    full_rate      = 100;
    write_rate     = 100;
    issue_rate     = 100;
    flag_rate      = 100;
    wait_cycles(80);
    write_rate    = 0;
    rmw_delay_max = 30;
    drain("merge read landing burst");
    $display("merge read landing burst: %0d merge reads landed", rmw_reads - lines_done);
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n          = 1'b0;
    cfg            = '0;
    cfg.age_limit  = AGE_LIMIT_RESET;
    wr_valid       = 1'b0;
    wr_req         = '0;
    wb_valid       = 1'b0;
    wb_req         = '0;
    lookup_valid   = 1'b0;
    lookup_addr    = '0;
    lookup_count   = 1'b0;
    copy_req_valid = 1'b0;
    copy_req_entry = '0;
    copy_req_slot  = '0;
    copy_ready     = 1'b0;
    rmw_ready      = 1'b0;
    rd_beat_valid  = 1'b0;
    rd_beat        = '0;
    other_event    = '0;
    can_act        = '0;
    can_pre        = '0;
    can_cas        = '0;
    for (int b = 0; b < DBANKS; b++) bank_row[b] = '0;

    // Pool: few banks and rows so that lines share banks and rows
    for (int i = 0; i < LINES; i++) begin
      dram_addr_t addr;
      do begin
        addr.bank = dbank_t'(($urandom_range(POOL_BANKS - 1) * 5) % DBANKS);
        addr.row  = row_t'($urandom_range(2));
        addr.col  = col_t'($urandom);
      end while (pool_index(
          addr
      ) >= 0 && pool_index(
          addr
      ) < i);
      pool[i]       = addr;
      mem_data[i]   = random_line();
      mem_poison[i] = ($urandom_range(3) == 0) ? line_flags_t'($urandom) : '0;
      gold_data[i]  = mem_data[i];
    end
    reset_model();
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;

    random_phase("full lines", 4000, 40, 100, 20, 40, 60, 512);
    random_phase("partial lines", 6000, 40, 30, 20, 40, 60, 512);
    random_phase("queue full", 6000, 70, 50, 30, 10, 50, 512);
    random_phase("age limit", 6000, 40, 50, 20, 50, 40, 24);
    check_reader_holds_entry();
    check_merge_during_rmw();
    random_phase("busy", 8000, 60, 40, 40, 60, 80, 64);
    check_reset();
    random_phase("after reset", 4000, 50, 50, 30, 40, 60, 128);
    check_copy_under_merges();
    check_copy_ahead_of_line_writes();
    check_rmw_reader_first();
    check_rmw_first_read_order();
    check_rmw_beat_gap();
    check_rmw_landing_burst();

    if (rmw_poisoned == 0 || issued_hits == 0 || over_age_picks == 0 || clears == 0 ||
        wb_taken_count == 0 || wb_held_by_host == 0 || wb_withdrawn == 0 || wb_over_issued == 0 ||
        uncounted_hits == 0 || rmw_reordered == 0 || rmw_next_from_pick == 0) begin
      fail($sformatf(
           "paths not exercised: %0d poisoned RMW, %0d issued hits, %0d old picks, %0d clears, write-backs %0d taken, %0d held by host writes, %0d withdrawn, %0d over an issued entry, %0d uncounted hits, %0d merge reads out of entry order, %0d next merge reads from the pick",
           rmw_poisoned,
           issued_hits,
           over_age_picks,
           clears,
           wb_taken_count,
           wb_held_by_host,
           wb_withdrawn,
           wb_over_issued,
           uncounted_hits,
           rmw_reordered,
           rmw_next_from_pick
           ));
    end
    $display("write-backs: %0d taken, %0d over an issued entry, %0d withdrawn, %0d uncounted hits",
             wb_taken_count, wb_over_issued, wb_withdrawn, uncounted_hits);
    $display("merge reads taken ahead of an older entry with a counted read: %0d", rmw_reordered);
    $display("next merge read shown from the pick: %0d cycles", rmw_next_from_pick);
    $display("PASS cml_mc_wrq_tb");
    $finish;
  end

endmodule
