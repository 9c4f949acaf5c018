// Write queue of one subchannel with its data buffer.
module cml_mc_wrq
  import cml_mc_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input mc_cfg_t i_cfg,

    // HOST WRITES
    input  logic    i_wr_valid,
    input  wr_req_t i_wr_req,
    output logic    o_wr_ready,

    // SCRUB WRITE-BACKS
    input  logic    i_wb_valid,
    input  wr_req_t i_wb_req,
    output logic    o_wb_ready,

    // FORWARDING
    input  logic                         i_lookup_valid,
    input  dram_addr_t                   i_lookup_addr,
    input  logic                         i_lookup_count,  // a hit counts a reader
    output logic                         o_lookup_hit,
    output wrq_idx_t                     o_lookup_entry,
    output logic       [WRQ_ENTRIES-1:0] o_data_ready,
    input  logic                         i_copy_valid,
    input  wrq_idx_t                     i_copy_entry,
    input  ret_idx_t                     i_copy_slot,
    output logic                         o_copy_valid,
    output ret_write_t                   o_copy,
    input  logic                         i_copy_ready,

    // READ-MODIFY-WRITE
    output logic       o_rmw_valid,
    output dram_addr_t o_rmw_addr,
    output wrq_idx_t   o_rmw_entry,
    input  logic       i_rmw_ready,
    output logic       o_rmw_next_valid,  // a merge read is requested or due
    output dbank_t     o_rmw_next_bank,
    input  logic       i_rd_beat_valid,
    input  rd_beat_t   i_rd_beat,

    // SCHEDULER
    input  bank_event_t              i_bank_event,
    input  logic        [DBANKS-1:0] i_open_valid,
    input  row_t        [DBANKS-1:0] i_open_row,
    input  logic        [DBANKS-1:0] i_can_act,
    input  logic        [DBANKS-1:0] i_can_pre,
    input  logic        [DBANKS-1:0] i_can_cas,
    input  logic                     i_write_mode,
    output q_pick_t                  o_pick,
    output logic        [DBANKS-1:0] o_hit_pending,
    output logic        [   WRQ_W:0] o_count,
    input  q_issue_t                 i_issue,

    // WRITE DATA TO THE DFI UNIT
    output logic     o_wr_beat_valid,
    output wr_beat_t o_wr_beat,

    // BANK CLEARS
    output logic   o_clear_valid,
    output dbank_t o_clear_bank
);

  localparam int unsigned OP_DEPTH = 4;
  localparam int unsigned OP_COUNT_W = $clog2(OP_DEPTH + 1);
  localparam int unsigned READERS_W = 6;  // host reads queued plus copies in flight stay below 64
  localparam int unsigned PENDING_W = WRQ_W;

  // ENTRY STATE
  logic [WRQ_ENTRIES-1:0] held_r;
  logic [WRQ_ENTRIES-1:0] issued_r;
  logic [WRQ_ENTRIES-1:0] newest_r;  // newest entry of its line, the one a look-up finds
  dram_addr_t addr_r[WRQ_ENTRIES];
  logic [MC_LINE_STRB_W-1:0] mask_r[WRQ_ENTRIES];
  line_flags_t poison_r[WRQ_ENTRIES];
  logic [WRQ_ENTRIES-1:0] rmw_need_r;  // partial, read not yet requested
  logic [WRQ_ENTRIES-1:0] rmw_wait_r;  // read requested, data not yet merged
  logic [READERS_W-1:0] readers_r[WRQ_ENTRIES];
  logic [WRQ_ENTRIES-1:0] data_read_r;  // write data taken from the buffer
  logic [WRQ_ENTRIES-1:0] row_hit_r;
  logic [WRQ_ENTRIES-1:0] bank_open_r;
  logic [WRQ_W:0] count_r;
  logic [PENDING_W-1:0] pending_r[DBANKS];

  logic [WRQ_ENTRIES-1:0] mask_full;
  logic [WRQ_ENTRIES-1:0] waiting;
  logic [WRQ_ENTRIES-1:0] data_ready;
  logic [WRQ_ENTRIES-1:0] complete;
  dbank_t entry_bank[WRQ_ENTRIES];

  always_comb begin
    for (int e = 0; e < WRQ_ENTRIES; e++) begin
      mask_full[e]  = mask_r[e] == '1;
      entry_bank[e] = addr_r[e].bank;
    end
  end

  // BUFFER SIGNALS
  logic                          op_push;
  wrq_idx_t                      op_entry;
  logic                          op_read;
  logic     [MC_LINE_STRB_W-1:0] op_sel;
  logic     [     MC_LINE_W-1:0] op_data;
  logic     [    OP_COUNT_W-1:0] op_count;
  logic     [   WRQ_ENTRIES-1:0] op_pending;
  logic                          wr_read_valid;
  wrq_idx_t                      wr_read_entry;
  logic                          copy_done;
  wrq_idx_t                      copy_done_entry;

  assign waiting    = held_r & ~issued_r;
  assign data_ready = held_r & mask_full & ~rmw_wait_r & ~op_pending;
  assign complete   = data_ready & ~issued_r;

  // ISSUE
  logic   issue_cas;
  dbank_t issue_bank;

  assign issue_cas  = i_issue.valid && i_issue.need == NEED_CAS;
  assign issue_bank = addr_r[i_issue.entry].bank;

  // READ-MODIFY-WRITE DATA
  // Beat 0 waits in a register until beat 1 comes, which can be many cycles later when the
  // PHY spreads the burst. Intake is held off all that time, so the merge and a host write
  // never meet on the line-write queue in one cycle.
  logic                        rmw_beat;
  logic                        rmw_land;
  logic                        stage_r;
  wrq_idx_t                    stage_entry_r;
  logic        [MC_DATA_W-1:0] stage_data_r;
  beat_flags_t                 stage_poison_r;
  wrq_idx_t                    land_entry;
  line_flags_t                 land_poison;
  line_flags_t                 land_cover;

  assign rmw_beat = i_rd_beat_valid && i_rd_beat.tag.kind == RD_RMW;
  assign rmw_land = rmw_beat && i_rd_beat.beat;
  assign land_entry = i_rd_beat.tag.index;
  assign land_poison = {i_rd_beat.poison, stage_poison_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= 1'b0;
    end else begin
      if (rmw_beat) stage_r <= !i_rd_beat.beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rmw_beat && !i_rd_beat.beat) begin
      stage_entry_r  <= i_rd_beat.tag.index;
      stage_data_r   <= i_rd_beat.data;
      stage_poison_r <= i_rd_beat.poison;
    end
  end

  always_comb begin
    for (int w = 0; w < MC_LINE_WORDS; w++) land_cover[w] = &mask_r[land_entry][w*8+:8];
  end

  // LINE WRITE SPACE
  // Every merge read that has been requested owns a slot of the line-write queue until its
  // data lands, because the landing pushes without a check and write data and copy reads can
  // keep the port busy for many cycles. A new merge read needs a slot beyond the one that an
  // intake in the same cycle may take.
  logic                  rmw_load;
  logic [OP_COUNT_W-1:0] rmw_out_r;  // merge reads requested, data not yet pushed
  logic [  OP_COUNT_W:0] op_claimed;
  logic                  op_room;
  logic                  rmw_room;

  assign op_claimed = (OP_COUNT_W + 1)'(op_count) + (OP_COUNT_W + 1)'(rmw_out_r);
  assign op_room = op_count < OP_COUNT_W'(OP_DEPTH - 2) && op_claimed < (OP_COUNT_W + 1)'(OP_DEPTH);
  assign rmw_room = op_claimed < (OP_COUNT_W + 1)'(OP_DEPTH - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rmw_out_r <= '0;
    end else begin
      rmw_out_r <= rmw_out_r + OP_COUNT_W'(rmw_load) - OP_COUNT_W'(rmw_land);
    end
  end

  // INTAKE
  // A write merges into the unissued entry of its line. An entry that issues in this cycle
  // no longer takes merges, and the write gets a new entry instead.
  logic                             free_any;
  logic        [   WRQ_ENTRIES-1:0] free_first;
  wrq_idx_t                         free_entry;
  logic                             host_accept;
  logic                             wb_accept;
  logic                             accept;
  wr_req_t                          in_req;
  logic        [   WRQ_ENTRIES-1:0] line_match;
  logic        [   WRQ_ENTRIES-1:0] merge_match;
  logic                             merge;
  wrq_idx_t                         merge_entry;
  wrq_idx_t                         target;
  logic                             alloc;
  logic        [MC_LINE_STRB_W-1:0] old_mask;
  line_flags_t                      old_poison;
  line_flags_t                      word_any;
  line_flags_t                      word_all;

  always_comb begin
    free_first = '0;
    free_entry = '0;
    for (int e = WRQ_ENTRIES - 1; e >= 0; e--) begin
      if (!held_r[e]) begin
        free_first = '0;
        free_first[e] = 1'b1;
        free_entry = wrq_idx_t'(e);
      end
    end
  end

  // A write to a line whose newest entry has a counted reader waits while that entry's data
  // is not ready. Otherwise a stream of merges could keep the copy out for as long as it lasts.
  logic [WRQ_ENTRIES-1:0] has_reader;
  logic                   reader_hold;

  // A write-back goes in only in a cycle without a host write, so the two share the intake
  // and its line compare.
  assign in_req = i_wr_valid ? i_wr_req : i_wb_req;

  always_comb begin
    for (int e = 0; e < WRQ_ENTRIES; e++) begin
      line_match[e] = held_r[e] && addr_r[e] == in_req.addr;
      has_reader[e] = readers_r[e] != '0;
    end
  end

  assign reader_hold = (line_match & newest_r & has_reader & ~data_ready) != '0;

  assign free_any = !(&held_r);
  assign o_wr_ready = i_rst_n && free_any && op_room && !stage_r && !reader_hold;
  assign o_wb_ready = i_rst_n && free_any && op_room && !stage_r && !i_wr_valid;
  assign host_accept = i_wr_valid && o_wr_ready;
  assign wb_accept = i_wb_valid && o_wb_ready;
  assign accept = host_accept || wb_accept;

  // The scheduler's issue comes late in the cycle, so the merge and the new entry are both
  // worked out without it, and the issue only picks one of them at the end. The issue can
  // name only the entry on offer, which is the one unissued entry of its line if the line
  // matches at all.
  logic merge_lost;

  always_comb begin
    merge_entry = '0;
    for (int e = 0; e < WRQ_ENTRIES; e++) begin
      merge_match[e] = i_wr_valid && line_match[e] && !issued_r[e];
      if (merge_match[e]) merge_entry |= wrq_idx_t'(e);
    end
  end

  assign merge_lost = issue_cas && merge_match[i_issue.entry];
  assign merge      = merge_match != '0 && !merge_lost;
  assign alloc      = accept && !merge;
  assign target     = merge ? merge_entry : free_entry;

  // Mask and poison for a merge and for a new entry
  logic        [MC_LINE_STRB_W-1:0] merge_mask;
  line_flags_t                      merge_poison;
  line_flags_t                      alloc_poison;
  logic                             merge_keeps;

  always_comb begin
    old_mask   = mask_r[merge_entry];
    old_poison = poison_r[merge_entry];
    merge_mask = old_mask | in_req.strb;
    for (int w = 0; w < MC_LINE_WORDS; w++) begin
      word_any[w] = |in_req.strb[w*8+:8];
      word_all[w] = &in_req.strb[w*8+:8];
      merge_poison[w] = word_any[w] ? in_req.poison[w] || (old_poison[w] && !word_all[w]) :
          old_poison[w];
      alloc_poison[w] = word_any[w] && in_req.poison[w];
    end
    merge_keeps = (old_mask & ~in_req.strb) != '0;
  end

  // LINE WRITES
  always_comb begin
    op_push  = accept || rmw_land;
    op_entry = target;
    op_read  = merge && merge_keeps;
    op_sel   = in_req.strb;
    op_data  = in_req.data;
    if (rmw_land) begin
      op_entry = land_entry;
      op_read  = mask_r[land_entry] != '0;
      op_sel   = ~mask_r[land_entry];
      op_data  = {i_rd_beat.data, stage_data_r};
    end
  end

  // LOOK-UP
  logic [WRQ_ENTRIES-1:0] lookup_match;
  logic [WRQ_ENTRIES-1:0] reader_add;

  always_comb begin
    o_lookup_entry = '0;
    for (int e = 0; e < WRQ_ENTRIES; e++) begin
      lookup_match[e] = held_r[e] && newest_r[e] && addr_r[e] == i_lookup_addr;
      if (lookup_match[e]) o_lookup_entry |= wrq_idx_t'(e);
    end
  end

  assign o_lookup_hit = lookup_match != '0;
  assign reader_add   = (i_lookup_valid && i_lookup_count) ? lookup_match : '0;

  // FREE
  // An entry leaves once its write data has been read and every counted read has copied it.
  // A look-up hit in the same cycle keeps it.
  logic [WRQ_ENTRIES-1:0] release_now;

  always_comb begin
    for (int e = 0; e < WRQ_ENTRIES; e++) begin
      release_now[e] = held_r[e] && issued_r[e] && data_read_r[e] && readers_r[e] == '0 &&
          !reader_add[e];
    end
  end

  // READ-MODIFY-WRITE REQUEST
  logic     rmw_pick_valid;
  wrq_idx_t rmw_pick_entry;
  logic     rmw_valid_r;
  wrq_idx_t rmw_entry_r;

  assign rmw_load = rmw_pick_valid && rmw_room && (!rmw_valid_r || i_rmw_ready);

  logic [WRQ_ENTRIES-1:0] rmw_need_nxt;

  always_comb begin
    rmw_need_nxt = rmw_need_r;
    if (rmw_load) rmw_need_nxt[rmw_pick_entry] = 1'b0;
    if (accept && merge && merge_mask == '1) rmw_need_nxt[merge_entry] = 1'b0;
    if (alloc) rmw_need_nxt[free_entry] = in_req.strb != '1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rmw_valid_r <= 1'b0;
    end else if (!rmw_valid_r || i_rmw_ready) begin
      rmw_valid_r <= rmw_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rmw_load) begin
      rmw_entry_r <= rmw_pick_entry;
      o_rmw_addr  <= addr_r[rmw_pick_entry];
    end
  end

  assign o_rmw_valid = rmw_valid_r;
  assign o_rmw_entry = rmw_entry_r;

  // Next merge read
  // The bank shown is that of the request register as it will be in the next cycle, or else
  // that of the pick, which holds until the request is loaded.
  logic   rmw_valid_nxt;
  dbank_t rmw_bank_nxt;
  logic   rmw_next_valid_r;
  dbank_t rmw_next_bank_r;

  assign rmw_valid_nxt = (!rmw_valid_r || i_rmw_ready) ? rmw_load : rmw_valid_r;
  assign rmw_bank_nxt  = rmw_load ? entry_bank[rmw_pick_entry] : o_rmw_addr.bank;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rmw_next_valid_r <= 1'b0;
      rmw_next_bank_r  <= '0;
    end else begin
      rmw_next_valid_r <= rmw_valid_nxt || rmw_pick_valid;
      if (rmw_valid_nxt) rmw_next_bank_r <= rmw_bank_nxt;
      else if (rmw_pick_valid) rmw_next_bank_r <= entry_bank[rmw_pick_entry];
    end
  end

  assign o_rmw_next_valid = rmw_next_valid_r;
  assign o_rmw_next_bank  = rmw_next_bank_r;

  // ENTRY UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r      <= '0;
      issued_r    <= '0;
      newest_r    <= '0;
      rmw_need_r  <= '0;
      rmw_wait_r  <= '0;
      data_read_r <= '0;
      for (int e = 0; e < WRQ_ENTRIES; e++) readers_r[e] <= '0;
    end else begin
      for (int e = 0; e < WRQ_ENTRIES; e++) begin
        readers_r[e] <= readers_r[e] + READERS_W'(reader_add[e]) -
            READERS_W'(copy_done && copy_done_entry == wrq_idx_t'(e));
      end

      if (issue_cas) issued_r[i_issue.entry] <= 1'b1;
      if (wr_read_valid) data_read_r[wr_read_entry] <= 1'b1;
      held_r <= held_r & ~release_now;

      rmw_need_r <= rmw_need_nxt;
      if (rmw_load) rmw_wait_r[rmw_pick_entry] <= 1'b1;
      if (rmw_land) rmw_wait_r[land_entry] <= 1'b0;

      // A free entry's other state is not read, so it is loaded by every write taken
      if (accept) begin
        issued_r[free_entry]    <= 1'b0;
        data_read_r[free_entry] <= 1'b0;
        rmw_wait_r[free_entry]  <= 1'b0;
      end
      if (alloc) begin
        held_r[free_entry] <= 1'b1;
        newest_r           <= (newest_r & ~line_match) | free_first;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      addr_r[free_entry]   <= in_req.addr;
      mask_r[free_entry]   <= in_req.strb;
      poison_r[free_entry] <= alloc_poison;
    end
    if (accept && merge) begin
      mask_r[merge_entry]   <= merge_mask;
      poison_r[merge_entry] <= merge_poison;
    end
    if (rmw_land) begin
      mask_r[land_entry]   <= '1;
      poison_r[land_entry] <= poison_r[land_entry] | (land_poison & ~land_cover);
    end
  end

  // ROW STATE
  // A write taken in this cycle sees the bank event of this cycle.
  function automatic logic [1:0] row_state(input logic open, input logic hit, input dbank_t bank,
                                           input row_t row);
    logic [1:0] state;
    state = {open, hit};
    if (i_bank_event.act && i_bank_event.bank == bank) begin
      state = {1'b1, i_bank_event.row == row};
    end else if (i_bank_event.pre && (i_bank_event.all || i_bank_event.bank == bank)) begin
      state = 2'b00;
    end
    return state;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_hit_r   <= '0;
      bank_open_r <= '0;
    end else begin
      for (int e = 0; e < WRQ_ENTRIES; e++) begin
        {bank_open_r[e], row_hit_r[e]} <=
            row_state(bank_open_r[e], row_hit_r[e], addr_r[e].bank, addr_r[e].row);
      end
      if (accept) begin
        {bank_open_r[free_entry], row_hit_r[free_entry]} <= row_state(
            i_open_valid[in_req.addr.bank],
            i_open_valid[in_req.addr.bank] && i_open_row[in_req.addr.bank] == in_req.addr.row,
            in_req.addr.bank,
            in_req.addr.row
        );
      end
    end
  end

  // COUNTS AND CLEARS
  // A bank clear goes out in the cycle after the write that leaves its bank with no pending
  // write. A write taken for the same bank in the issue cycle keeps the bank pending.
  logic [PENDING_W-1:0] issue_pending_next;

  assign issue_pending_next = pending_r[issue_bank] - 1'b1 +
      PENDING_W'(alloc && in_req.addr.bank == issue_bank);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r       <= '0;
      o_clear_valid <= 1'b0;
      o_clear_bank  <= '0;
      for (int b = 0; b < DBANKS; b++) pending_r[b] <= '0;
    end else begin
      count_r <= count_r + (WRQ_W + 1)'(alloc) - (WRQ_W + 1)'(issue_cas);
      for (int b = 0; b < DBANKS; b++) begin
        pending_r[b] <= pending_r[b] + PENDING_W'(alloc && in_req.addr.bank == dbank_t'(b)) -
            PENDING_W'(issue_cas && issue_bank == dbank_t'(b));
      end
      o_clear_valid <= issue_cas && issue_pending_next == '0;
      if (issue_cas) o_clear_bank <= issue_bank;
    end
  end

  assign o_count      = count_r;
  assign o_data_ready = data_ready;

  // PICK
  logic     pick_valid;
  wrq_idx_t pick_entry;
  need_e    pick_need;
  logic     pick_over_age;
  logic     pick_last_hit;

  cml_mc_wrq_pick u_pick (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_age_limit    (i_cfg.age_limit),
      .i_alloc_valid  (accept),
      .i_alloc_entry  (free_entry),
      .i_merge_valid  (host_accept && merge_match != '0),
      .i_merge_entry  (merge_entry),
      .i_held         (held_r),
      .i_waiting      (waiting),
      .i_complete     (complete),
      .i_row_hit      (row_hit_r),
      .i_bank_open    (bank_open_r),
      .i_bank         (entry_bank),
      .i_rmw_need     (rmw_need_r),
      .i_has_reader   (has_reader),
      .i_reader_add   (reader_add),
      .i_rmw_load     (rmw_load),
      .i_can_act      (i_can_act),
      .i_can_pre      (i_can_pre),
      .i_can_cas      (i_can_cas),
      .o_pick_valid   (pick_valid),
      .o_pick_entry   (pick_entry),
      .o_pick_need    (pick_need),
      .o_pick_over_age(pick_over_age),
      .o_pick_last_hit(pick_last_hit),
      .o_hit_pending  (o_hit_pending),
      .o_rmw_valid    (rmw_pick_valid),
      .o_rmw_entry    (rmw_pick_entry)
  );

  always_comb begin
    o_pick          = '0;
    o_pick.valid    = pick_valid;
    o_pick.entry    = pick_entry;
    o_pick.need     = pick_need;
    o_pick.addr     = addr_r[pick_entry];
    o_pick.last_hit = pick_last_hit;
    o_pick.over_age = pick_over_age;
  end

  // DATA BUFFER
  cml_mc_wrq_buf #(
      .OP_DEPTH(OP_DEPTH)
  ) u_buf (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_op_push        (op_push),
      .i_op_entry       (op_entry),
      .i_op_read        (op_read),
      .i_op_sel         (op_sel),
      .i_op_data        (op_data),
      .o_op_count       (op_count),
      .o_op_pending     (op_pending),
      .i_issue_valid    (issue_cas),
      .i_issue_entry    (i_issue.entry),
      .i_issue_poison   (poison_r[i_issue.entry]),
      .o_wr_read_valid  (wr_read_valid),
      .o_wr_read_entry  (wr_read_entry),
      .o_wr_beat_valid  (o_wr_beat_valid),
      .o_wr_beat        (o_wr_beat),
      .i_copy_valid     (i_copy_valid),
      .i_copy_entry     (i_copy_entry),
      .i_copy_slot      (i_copy_slot),
      .i_data_ready     (data_ready),
      .i_poison         (poison_r),
      .o_copy_valid     (o_copy_valid),
      .o_copy           (o_copy),
      .i_copy_ready     (i_copy_ready),
      .o_copy_done      (copy_done),
      .o_copy_done_entry(copy_done_entry)
  );

  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_write_mode, i_rd_beat.corrected};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [WRQ_ENTRIES-1:0] line_twice;
  logic [WRQ_ENTRIES-1:0] bank_match;
  logic [  PENDING_W-1:0] pending_seen[DBANKS];

  always_comb begin
    line_twice = '0;
    for (int e = 0; e < WRQ_ENTRIES; e++) begin
      for (int j = 0; j < WRQ_ENTRIES; j++) begin
        if (e != j && waiting[e] && waiting[j] && addr_r[e] == addr_r[j]) line_twice[e] = 1'b1;
      end
    end
    for (int b = 0; b < DBANKS; b++) begin
      pending_seen[b] = '0;
      for (int e = 0; e < WRQ_ENTRIES; e++) begin
        if (waiting[e] && addr_r[e].bank == dbank_t'(b)) pending_seen[b] += 1'b1;
      end
    end
    for (int e = 0; e < WRQ_ENTRIES; e++)
    bank_match[e] = waiting[e] && addr_r[e].bank == issue_bank;
  end

  a_rmw_wait_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rmw_wait_r & ~held_r) == '0);

  // No entry is written again while a read still has to copy it.
  a_no_reuse_with_readers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> readers_r[free_entry] == '0);
  a_release_no_readers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (release_now & ~issued_r) == '0);
  a_one_waiting_entry_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_twice == '0);
  a_lookup_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lookup_match));
  a_merge_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(merge_match));
  a_readers_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_lookup_valid && i_lookup_count && o_lookup_hit && readers_r[o_lookup_entry] == '1));
  a_copy_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      copy_done |-> readers_r[copy_done_entry] != '0);
  a_copy_ready_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_copy_valid |-> held_r[i_copy_entry] && readers_r[i_copy_entry] != '0);
  a_issue_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_cas |-> complete[i_issue.entry]);
  a_issue_not_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue.valid |-> waiting[i_issue.entry]);
  a_clear_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_cas && issue_pending_next == '0 |->
      (bank_match & ~(WRQ_ENTRIES'(1) << i_issue.entry)) == '0);
  a_pending_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_cas |-> pending_r[issue_bank] != '0);
  a_count_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(issue_cas && !alloc && count_r == '0) &&
      !(alloc && !issue_cas && 32'(count_r) == WRQ_ENTRIES));
  a_rmw_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_r && rmw_beat |-> rmw_land && land_entry == stage_entry_r);
  a_merge_not_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && merge |-> !has_reader[merge_entry] || data_ready[merge_entry]);
  a_rmw_land_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rmw_land |-> stage_r && rmw_wait_r[land_entry] && waiting[land_entry]);
  a_rmw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rmw_valid && !i_rmw_ready |=> o_rmw_valid && $stable(
      o_rmw_entry
  ) && $stable(
      o_rmw_addr
  ));
  a_rmw_next_is_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rmw_valid |-> o_rmw_next_valid && o_rmw_next_bank == o_rmw_addr.bank);
  a_rmw_next_after_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rmw_pick_valid |=> o_rmw_next_valid);
  a_op_claimed_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(op_claimed) <= OP_DEPTH);
  a_rmw_land_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rmw_land |-> rmw_out_r != '0);
  a_no_wr_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_wr_ready && !o_wb_ready);

  // Write-backs
  a_wb_no_waiting_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wb_accept |-> (line_match & waiting) == '0);
  a_wb_not_merged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_accept |-> alloc && !merge);
  a_wb_whole_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_accept |-> i_wb_req.strb == '1);
  a_wb_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wb_accept && host_accept));
  for (genvar b = 0; b < DBANKS; b++) begin : g_pending_check
    a_pending_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r[b] == pending_seen[b]);
  end
`endif

endmodule
