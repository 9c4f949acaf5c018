// Pass issue: read ID hold, ID wait buffer, round robin, holds and credits.
module cml_req_issue
  import cml_pkg::*;
#(
    parameter int unsigned IDS = 1 << ID_W  // pending-miss bits, indexed by the low ID bits
) (
    input logic i_clk,
    input logic i_rst_n,

    // SOURCES
    input  logic       i_ar_valid,
    input  pass_t      i_ar_pass,
    input  logic       i_ar_next_valid,  // entry behind the AR head
    input  pass_t      i_ar_next_pass,
    output logic       o_ar_pop,
    input  logic       i_aw_valid,
    input  pass_t      i_aw_pass,
    input  logic       i_aw_next_valid,     // write behind the AW head
    input  pass_t      i_aw_next_pass,
    output logic       o_aw_pop,
    input  logic       i_maint_valid,
    input  maint_req_t i_maint,
    input  logic       i_maint_next_valid,  // step behind the one offered
    input  maint_req_t i_maint_next,
    output logic       o_maint_pop,

    // PASS ISSUE
    input  logic  i_slot_free,
    output logic  o_pass_valid,
    output pass_t o_pass,

    // HOLDS
    input  logic       [BUSY_SLOTS-1:0] i_busy_valid,
    input  set_t       [BUSY_SLOTS-1:0] i_busy_set,
    input  logic                        i_stream_valid,
    input  set_t                        i_stream_set,
    output line_addr_t                  o_mshr_check_line,
    input  logic                        i_mshr_merge_full,
    input  logic                        i_mshr_set_full,
    input  logic                        i_rd_miss_valid,
    input  axi_id_t                     i_rd_miss_id,
    input  logic                        i_id_release_valid,
    input  axi_id_t                     i_id_release_id,

    // CREDITS
    input logic [MSHR_W:0] i_mshr_free,
    input logic [ WBQ_W:0] i_wbq_free,
    input logic [ OPQ_W:0] i_opq_free,
    input logic            i_b_credit
);

  localparam int unsigned HOLD_W = $clog2(IDS);
  localparam int unsigned WAIT_W = $clog2(ID_WAIT_DEPTH);
  localparam int unsigned BUSY_W = $clog2(BUSY_SLOTS + 1);
  localparam int unsigned SOURCES = 4;

  typedef enum logic [1:0] {
    SRC_AR    = 2'd0,
    SRC_WAIT  = 2'd1,
    SRC_AW    = 2'd2,
    SRC_MAINT = 2'd3
  } source_e;

  typedef struct packed {
    logic       error;
    line_addr_t line;
    axi_id_t    id;
    burst_t     burst;
  } wait_entry_t;

  // CYCLE PARITY
  // Candidates are checked in even cycles. The phase is taken again from every free slot, so
  // it follows the tag pipeline without a shared parity wire.
  logic odd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) odd_r <= 1'b0;
    else odd_r <= i_slot_free || !odd_r;
  end

  // PENDING MISS VECTOR
  logic [IDS-1:0] pending_r;
  logic [IDS-1:0] pending_nxt;

  // Release comes first so that a set for a newer read wins over a release for an older one.
  always_comb begin
    pending_nxt = pending_r;
    if (i_id_release_valid) pending_nxt[i_id_release_id[HOLD_W-1:0]] = 1'b0;
    if (i_rd_miss_valid) pending_nxt[i_rd_miss_id[HOLD_W-1:0]] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pending_r <= '0;
    else pending_r <= pending_nxt;
  end

  // ID WAIT BUFFER
  // Entry 0 is the oldest. Valid bits stay contiguous from entry 0 and the buffer closes up
  // behind an entry that issues. Entries of one ID share a pending bit and the oldest ready
  // entry is picked, so per-ID order needs no compare between entries.
  logic        [ID_WAIT_DEPTH-1:0] wait_valid_r;
  wait_entry_t                     wait_entry_r    [ID_WAIT_DEPTH];
  logic        [ID_WAIT_DEPTH-1:0] wait_valid_nxt;
  wait_entry_t                     wait_entry_nxt  [ID_WAIT_DEPTH];
  logic        [ID_WAIT_DEPTH-1:0] wait_valid_kept;
  wait_entry_t                     wait_entry_kept [ID_WAIT_DEPTH];
  logic        [ID_WAIT_DEPTH-1:0] wait_pending;
  logic        [ID_WAIT_DEPTH-1:0] wait_ready;
  logic        [       WAIT_W-1:0] wait_pick_idx;
  logic        [ID_WAIT_DEPTH-1:0] wait_ready_next;
  logic        [       WAIT_W-1:0] wait_next_idx;
  logic        [       WAIT_W-1:0] cand_wait_idx_r;  // wait entry of the candidate
  logic                            wait_full;
  logic                            wait_has_ar_id;
  logic                            wait_remove;
  logic                            divert;

  assign wait_full = wait_valid_r[ID_WAIT_DEPTH-1];

  always_comb begin
    wait_has_ar_id = 1'b0;
    for (int entry = 0; entry < ID_WAIT_DEPTH; entry++) begin
      wait_pending[entry] = pending_r[wait_entry_r[entry].id[HOLD_W-1:0]];
      wait_ready[entry]   = wait_valid_r[entry] && !wait_pending[entry];
      if (wait_valid_r[entry] && wait_entry_r[entry].id == i_ar_pass.id) wait_has_ar_id = 1'b1;
    end
  end

  always_comb begin
    wait_pick_idx = '0;
    for (int entry = ID_WAIT_DEPTH - 1; entry >= 0; entry--) begin
      if (wait_ready[entry]) wait_pick_idx = WAIT_W'(entry);
    end
  end

  // Oldest ready entry other than the candidate, for the pick in the cycle the candidate issues.
  // Entries of one ID share a pending bit, so this is the next of the candidate's ID or an
  // older entry of another ID.
  always_comb begin
    wait_next_idx = '0;
    for (int entry = ID_WAIT_DEPTH - 1; entry >= 0; entry--) begin
      wait_ready_next[entry] = wait_ready[entry] && WAIT_W'(entry) != cand_wait_idx_r;
      if (wait_ready_next[entry]) wait_next_idx = WAIT_W'(entry);
    end
  end

  // AR HEAD
  // The head stays in the AR queue while it is the candidate, so it is not diverted before
  // its check cycle.
  logic ar_blocked;
  logic ar_next_blocked;
  logic ar_next_has_wait;
  logic ar_cand_waiting;
  logic ar_pop;
  logic ar_ready;

  always_comb begin
    ar_next_has_wait = 1'b0;
    for (int entry = 0; entry < ID_WAIT_DEPTH; entry++) begin
      if (wait_valid_r[entry] && wait_entry_r[entry].id == i_ar_next_pass.id) begin
        ar_next_has_wait = 1'b1;
      end
    end
  end

  assign ar_blocked      = pending_r[i_ar_pass.id[HOLD_W-1:0]] || wait_has_ar_id;
  assign ar_next_blocked = pending_r[i_ar_next_pass.id[HOLD_W-1:0]] || ar_next_has_wait;
  assign divert          = i_ar_valid && ar_blocked && !wait_full && !ar_cand_waiting;

  // The next candidate is picked from the AR entry that heads the queue in the next cycle.
  assign ar_ready = ar_pop ? i_ar_next_valid && !ar_next_blocked : i_ar_valid && !ar_blocked;

  // ROUND ROBIN PICK
  // The pick loads the candidate register when it is empty or in the cycle its candidate
  // leaves. Every source shows the entry behind its candidate, so a source whose candidate
  // issues offers its next entry to the same pick.
  logic        [SOURCES-1:0] source_ready;
  logic        [        1:0] rr_ptr_r;
  logic        [        1:0] rr_ptr_pick;
  source_e                   pick_source;
  logic                      pick_valid;
  pass_t                     pick_pass;
  wait_entry_t               wait_pick_entry;
  logic        [ WAIT_W-1:0] wait_load_idx;  // pick's entry after the buffer closes up
  logic                      issue_from_wait;
  logic                      issue_from_aw;
  logic                      issue_from_maint;

  assign source_ready[SRC_AR]    = ar_ready;
  assign source_ready[SRC_WAIT]  = issue_from_wait ? |wait_ready_next : |wait_ready;
  assign source_ready[SRC_AW]    = issue_from_aw ? i_aw_next_valid : i_aw_valid;
  assign source_ready[SRC_MAINT] = issue_from_maint ? i_maint_next_valid : i_maint_valid;
  assign pick_valid              = |source_ready;

  always_comb begin
    if (issue_from_wait) begin
      wait_pick_entry = wait_entry_r[wait_next_idx];
      wait_load_idx   = wait_next_idx - WAIT_W'(wait_next_idx > cand_wait_idx_r);
    end else begin
      wait_pick_entry = wait_entry_r[wait_pick_idx];
      wait_load_idx   = wait_pick_idx;
    end
  end

  function automatic pass_t maint_pass(input maint_req_t step);
    pass_t pass;
    pass      = '0;
    pass.kind = step.invalidate ? PASS_CLEAN_INV : PASS_CLEAN;
    pass.line = make_line('0, step.set);
    pass.way  = step.way;
    return pass;
  endfunction

  always_comb begin
    pick_source = source_e'(rr_ptr_pick);
    for (int offset = SOURCES - 1; offset >= 0; offset--) begin
      if (source_ready[rr_ptr_pick+2'(offset)]) pick_source = source_e'(rr_ptr_pick + 2'(offset));
    end
  end

  always_comb begin
    pick_pass = '0;
    unique case (pick_source)
      SRC_AR:  pick_pass = ar_pop ? i_ar_next_pass : i_ar_pass;
      SRC_WAIT: begin
        pick_pass.kind  = wait_pick_entry.error ? PASS_READ_ERR : PASS_READ;
        pick_pass.line  = wait_pick_entry.line;
        pick_pass.id    = wait_pick_entry.id;
        pick_pass.burst = wait_pick_entry.burst;
      end
      SRC_AW:  pick_pass = issue_from_aw ? i_aw_next_pass : i_aw_pass;
      SRC_MAINT: pick_pass = maint_pass(issue_from_maint ? i_maint_next : i_maint);
      default: pick_pass = '0;
    endcase
  end

  // CANDIDATE REGISTER
  // The tracker answers for the candidate's line one cycle after the line is presented, so a
  // candidate is checked only after a full cycle in the register.
  logic                 cand_valid_r;
  logic                 cand_valid_nxt;
  logic                 cand_checked_r;
  logic                 cand_load;
  logic                 cand_leave;
  source_e              cand_source_r;
  pass_t                cand_pass_r;

  always_ff @(posedge i_clk) begin
    if (cand_load) begin
      cand_source_r   <= pick_source;
      cand_wait_idx_r <= wait_load_idx;
      cand_pass_r     <= pick_pass;
    end
  end

  // HOLDS ON THE CANDIDATE
  logic              check_cycle;
  logic              is_read;
  logic              is_write;
  logic              uses_mshr_check;
  logic              needs_mshr;
  logic              needs_wbq;
  logic              needs_b;
  logic              set_hold;
  logic              id_hold;
  logic              mshr_hold;
  logic              credit_hold;
  logic              held;
  logic              issue_early;
  logic              pass_issue;
  logic [BUSY_W-1:0] busy_count;
  set_t              cand_set;

  assign check_cycle = !odd_r && cand_valid_r && cand_checked_r;
  assign cand_set = line_set(cand_pass_r.line);
  assign is_read = cand_pass_r.kind inside {PASS_READ, PASS_READ_ERR};
  assign is_write = cand_pass_r.kind inside {PASS_WRITE, PASS_WRITE_ERR};
  assign uses_mshr_check = cand_pass_r.kind inside {PASS_READ, PASS_WRITE};
  assign needs_mshr  = cand_pass_r.kind == PASS_READ
                    || (cand_pass_r.kind == PASS_WRITE && !cand_pass_r.full_line);
  assign needs_wbq = cand_pass_r.kind inside {PASS_READ, PASS_WRITE, PASS_CLEAN, PASS_CLEAN_INV};
  assign needs_b = is_write;

  always_comb begin
    busy_count = '0;
    set_hold   = i_stream_valid && i_stream_set == cand_set;
    for (int slot = 0; slot < BUSY_SLOTS; slot++) begin
      busy_count = busy_count + BUSY_W'(i_busy_valid[slot]);
      if (i_busy_valid[slot] && i_busy_set[slot] == cand_set) set_hold = 1'b1;
    end
  end

  // An AR candidate is still the AR queue head, so the head's ID check stands for it.
  assign id_hold = is_read && ((cand_source_r == SRC_AR) ? ar_blocked
                                                          : wait_pending[cand_wait_idx_r]);
  assign mshr_hold = uses_mshr_check && (i_mshr_merge_full || i_mshr_set_full);

  // The op queue keeps one slot spare for an MSHR stream op pushed in the same cycle.
  assign credit_hold = (needs_mshr && 32'(i_mshr_free) < 32'(busy_count) + 1)
                    || (needs_wbq && 32'(i_wbq_free) < 32'(busy_count) + 1)
                    || (32'(i_opq_free) < 2 * 32'(busy_count) + 3)
                    || (needs_b && !i_b_credit);

  // The tracker answers arrive late, so they gate the issue last. Maintenance never uses them.
  assign held = set_hold || id_hold || mshr_hold || credit_hold;
  assign issue_early = check_cycle && i_slot_free && !set_hold && !id_hold && !credit_hold;
  assign pass_issue = issue_early && !mshr_hold;

  // A held candidate is dropped and the pointer moves past its source, so the pick in the same
  // cycle gives the other sources their turn.
  assign cand_leave  = check_cycle && (pass_issue || held);
  assign cand_load   = pick_valid && (!cand_valid_r || cand_leave);
  assign rr_ptr_pick = cand_leave ? cand_source_r + 2'd1 : rr_ptr_r;
  assign cand_valid_nxt = cand_load || (cand_valid_r && !cand_leave);
  assign ar_cand_waiting = cand_valid_r && cand_source_r == SRC_AR && !check_cycle;
  assign ar_pop = (pass_issue && cand_source_r == SRC_AR) || divert;
  assign issue_from_wait = pass_issue && cand_source_r == SRC_WAIT;
  assign issue_from_aw = pass_issue && cand_source_r == SRC_AW;
  assign issue_from_maint = issue_early && cand_source_r == SRC_MAINT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r   <= 1'b0;
      cand_checked_r <= 1'b0;
      rr_ptr_r       <= '0;
    end else begin
      cand_valid_r   <= cand_valid_nxt;
      cand_checked_r <= cand_valid_r && !cand_leave;
      if (cand_leave) rr_ptr_r <= cand_source_r + 2'd1;
    end
  end

  // OUTPUTS
  assign o_pass_valid      = pass_issue;
  assign o_pass            = cand_pass_r;
  assign o_mshr_check_line = cand_pass_r.line;
  assign o_ar_pop          = ar_pop;
  assign o_aw_pop          = issue_from_aw;
  assign o_maint_pop       = issue_from_maint;
  assign wait_remove       = issue_from_wait;

  // WAIT BUFFER UPDATE
  always_comb begin
    for (int entry = 0; entry < ID_WAIT_DEPTH; entry++) begin
      if (wait_remove && entry >= int'(cand_wait_idx_r)) begin
        if (entry + 1 < ID_WAIT_DEPTH) begin
          wait_valid_kept[entry] = wait_valid_r[entry+1];
          wait_entry_kept[entry] = wait_entry_r[entry+1];
        end else begin
          wait_valid_kept[entry] = 1'b0;
          wait_entry_kept[entry] = wait_entry_r[entry];
        end
      end else begin
        wait_valid_kept[entry] = wait_valid_r[entry];
        wait_entry_kept[entry] = wait_entry_r[entry];
      end
    end

    wait_valid_nxt = wait_valid_kept;
    wait_entry_nxt = wait_entry_kept;
    for (int entry = 0; entry < ID_WAIT_DEPTH; entry++) begin
      if (divert && !wait_valid_kept[entry] && (entry == 0 || wait_valid_kept[entry-1])) begin
        wait_valid_nxt[entry]       = 1'b1;
        wait_entry_nxt[entry].error = i_ar_pass.kind == PASS_READ_ERR;
        wait_entry_nxt[entry].line  = i_ar_pass.line;
        wait_entry_nxt[entry].id    = i_ar_pass.id;
        wait_entry_nxt[entry].burst = i_ar_pass.burst;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wait_valid_r <= '0;
    else wait_valid_r <= wait_valid_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (divert || wait_remove) wait_entry_r <= wait_entry_nxt;
  end

  // Fields that the AR queue never sets for a read.
  logic unused_ar_fields;
  assign unused_ar_fields = ^{
    i_ar_pass.way,
    i_ar_pass.wdb,
    i_ar_pass.full_line,
    i_ar_next_pass.way,
    i_ar_next_pass.wdb,
    i_ar_next_pass.full_line
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned HELD_W = $clog2(ID_WAIT_DEPTH + 2);
  localparam int unsigned FOLLOW_W = 4;

  function automatic logic is_read_pass(input pass_kind_e kind);
    return kind inside {PASS_READ, PASS_READ_ERR};
  endfunction

  // A read's request fields, the part that tells two reads of one ID apart
  function automatic pass_t read_fields(input pass_kind_e kind, input line_addr_t line,
                                        input burst_t burst);
    pass_t fields;
    fields       = '0;
    fields.kind  = kind;
    fields.line  = line;
    fields.burst = burst;
    return fields;
  endfunction

  // Issue phase
  logic phase_known_r;  // set by the first free slot

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) phase_known_r <= 1'b0;
    else if (i_slot_free) phase_known_r <= 1'b1;
  end

  // Read at T1 and reads waiting on a miss
  logic              read_issue;
  logic              t1_read_r;
  axi_id_t           t1_id_r;
  logic    [IDS-1:0] miss_wait_r;

  assign read_issue = o_pass_valid && is_read_pass(o_pass.kind);

  always_ff @(posedge i_clk) begin
    t1_id_r <= o_pass.id;
    if (!i_rst_n) begin
      t1_read_r   <= 1'b0;
      miss_wait_r <= '0;
    end else begin
      t1_read_r <= read_issue;
      if (i_id_release_valid) miss_wait_r[i_id_release_id[HOLD_W-1:0]] <= 1'b0;
      if (i_rd_miss_valid) miss_wait_r[i_rd_miss_id[HOLD_W-1:0]] <= 1'b1;
    end
  end

  // Reads taken from the AR queue and not yet issued, per ID
  logic                          direct_issue;
  logic [   IDS-1:0][HELD_W-1:0] held_reads_r;
  logic [HELD_W-1:0]             ar_held_reads;  // of the AR head's ID
  logic                          ar_id_tracked;

  assign direct_issue  = o_ar_pop && !divert;
  assign ar_id_tracked = 32'(i_ar_pass.id) < IDS;
  assign ar_held_reads = ar_id_tracked ? held_reads_r[i_ar_pass.id[HOLD_W-1:0]] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int id = 0; id < IDS; id++) held_reads_r[id] <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        held_reads_r[id] <= held_reads_r[id]
            + HELD_W'(divert && i_ar_pass.id == axi_id_t'(id))
            - HELD_W'(read_issue && !direct_issue && o_pass.id == axi_id_t'(id));
      end
    end
  end

  // One read in every 2**FOLLOW_W taken from the AR queue is followed until it issues, and the
  // reads of its ID that were ahead of it are counted down. The phase register is kept out of
  // reset on purpose, so a proof covers every phase and each simulation run follows a random
  // one.
  logic    [FOLLOW_W-1:0] follow_phase_r;
  logic    [FOLLOW_W-1:0] arrival_number_r;
  logic                   follow_start;
  logic                   follow_valid_r;
  axi_id_t                follow_id_r;
  pass_t                  follow_fields_r;
  pass_t                  issue_fields;
  logic    [  HELD_W-1:0] follow_ahead_r;
  logic                   follow_id_issue;
  logic                   same_id_issue;

  assign issue_fields = read_fields(o_pass.kind, o_pass.line, o_pass.burst);
  assign follow_start = o_ar_pop && ar_id_tracked && arrival_number_r == follow_phase_r
      && !follow_valid_r;
  assign follow_id_issue = follow_valid_r && read_issue && o_pass.id == follow_id_r;
  assign same_id_issue = read_issue && !direct_issue && o_pass.id == i_ar_pass.id;

  always_ff @(posedge i_clk) begin
    follow_phase_r <= follow_phase_r;
    if (!i_rst_n) begin
      arrival_number_r <= '0;
      follow_valid_r   <= 1'b0;
      follow_ahead_r   <= '0;
    end else begin
      if (o_ar_pop) arrival_number_r <= arrival_number_r + 1'b1;
      if (follow_start && divert) begin
        follow_valid_r  <= 1'b1;
        follow_id_r     <= i_ar_pass.id;
        follow_fields_r <= read_fields(i_ar_pass.kind, i_ar_pass.line, i_ar_pass.burst);
        follow_ahead_r  <= ar_held_reads - HELD_W'(same_id_issue);
      end else if (follow_id_issue) begin
        if (follow_ahead_r == '0) follow_valid_r <= 1'b0;
        else follow_ahead_r <= follow_ahead_r - 1'b1;
      end
    end
  end

  // Wait entries per ID, and the place of the followed read among them
  logic              held_reads_match;
  logic              follow_found;
  logic [HELD_W-1:0] follow_older;

  always_comb begin
    held_reads_match = 1'b1;
    for (int id = 0; id < IDS; id++) begin
      logic [HELD_W-1:0] entries;
      entries = '0;
      for (int entry = 0; entry < ID_WAIT_DEPTH; entry++) begin
        if (wait_valid_r[entry] && wait_entry_r[entry].id == axi_id_t'(id)) begin
          entries = entries + 1'b1;
        end
      end
      if (entries != held_reads_r[id]) held_reads_match = 1'b0;
    end
  end

  always_comb begin
    follow_found = 1'b0;
    follow_older = '0;
    for (int entry = 0; entry < ID_WAIT_DEPTH; entry++) begin
      if (wait_valid_r[entry] && wait_entry_r[entry].id == follow_id_r) begin
        if (follow_older == follow_ahead_r) begin
          follow_found = read_fields(
            wait_entry_r[entry].error ? PASS_READ_ERR : PASS_READ,
            wait_entry_r[entry].line,
            wait_entry_r[entry].burst
          ) == follow_fields_r;
        end
        follow_older = follow_older + 1'b1;
      end
    end
  end

  // Candidate and wait buffer
  logic older_same_id;

  always_comb begin
    older_same_id = 1'b0;
    for (int entry = 0; entry < ID_WAIT_DEPTH; entry++) begin
      if (entry < int'(cand_wait_idx_r) && wait_valid_r[entry]
          && wait_entry_r[entry].id == cand_pass_r.id) begin
        older_same_id = 1'b1;
      end
    end
  end

  // Sets held by passes in flight and by an MSHR completion
  logic issue_set_held;

  always_comb begin
    issue_set_held = i_stream_valid && i_stream_set == line_set(o_pass.line);
    for (int slot = 0; slot < BUSY_SLOTS; slot++) begin
      if (i_busy_valid[slot] && i_busy_set[slot] == line_set(o_pass.line)) issue_set_held = 1'b1;
    end
  end

  // Candidate line of the previous cycle
  line_addr_t cand_line_last_r;

  always_ff @(posedge i_clk) cand_line_last_r <= cand_pass_r.line;

  // Maintenance request history
  logic       maint_waiting_r;
  maint_req_t maint_last_r;

  always_ff @(posedge i_clk) begin
    maint_last_r <= i_maint;
    if (!i_rst_n) maint_waiting_r <= 1'b0;
    else maint_waiting_r <= i_maint_valid && !o_maint_pop;
  end

  // Read order and holds
  a_read_id_hold :
  assert property (@(posedge i_clk)
    !i_rst_n || !read_issue
      || !(t1_read_r && t1_id_r == o_pass.id) && !miss_wait_r[o_pass.id[HOLD_W-1:0]]);
  a_read_order_direct :
  assert property (@(posedge i_clk)
    !i_rst_n || !(follow_start && direct_issue) || ar_held_reads == '0);
  a_read_order_waited :
  assert property (@(posedge i_clk)
    !i_rst_n || !follow_id_issue || follow_ahead_r != '0 || issue_fields == follow_fields_r);
  a_set_hold :
  assert property (@(posedge i_clk) !i_rst_n || !o_pass_valid || !issue_set_held);
  a_pass_slot_free :
  assert property (@(posedge i_clk) !i_rst_n || !o_pass_valid || i_slot_free);

  // Issue stage state
  a_pending_reads :
  assert property (@(posedge i_clk) !i_rst_n || pending_r == miss_wait_r);
  a_held_reads_match :
  assert property (@(posedge i_clk) !i_rst_n || held_reads_match);
  a_follow_waiting :
  assert property (@(posedge i_clk)
    !i_rst_n || !follow_valid_r || follow_found && 32'(follow_id_r) < IDS);
  a_wait_id_order :
  assert property (@(posedge i_clk) !i_rst_n || !wait_remove || !older_same_id);
  a_wait_no_overflow :
  assert property (@(posedge i_clk) !i_rst_n || !divert || !wait_full);
  a_wait_contiguous :
  assert property (@(posedge i_clk) !i_rst_n || (wait_valid_r & (wait_valid_r + 1'b1)) == '0);
  a_wait_remove_valid :
  assert property (@(posedge i_clk) !i_rst_n || !wait_remove || wait_valid_r[cand_wait_idx_r]);
  a_ar_issue_or_divert :
  assert property (@(posedge i_clk) !i_rst_n || !(divert && pass_issue && cand_source_r == SRC_AR));
  a_held_reads :
  assert property (@(posedge i_clk) !i_rst_n || !divert || 32'(ar_held_reads) < ID_WAIT_DEPTH);

  // Neighbour rules
  a_slot_phase :
  assert property (@(posedge i_clk) !i_rst_n || !(i_slot_free && phase_known_r) || !odd_r);
  a_miss_at_t1 :
  assert property (@(posedge i_clk)
    !i_rst_n || !i_rd_miss_valid || t1_read_r && t1_id_r == i_rd_miss_id);
  a_miss_once :
  assert property (@(posedge i_clk)
    !i_rst_n || !i_rd_miss_valid || !pending_r[i_rd_miss_id[HOLD_W-1:0]]);
  a_release_pending :
  assert property (@(posedge i_clk)
    !i_rst_n || !i_id_release_valid || pending_r[i_id_release_id[HOLD_W-1:0]]);
  a_ar_cand_is_head :
  assert property (@(posedge i_clk)
    !i_rst_n || !(cand_valid_r && cand_source_r == SRC_AR)
      || i_ar_valid && i_ar_pass == cand_pass_r);
  a_ar_cand_kept :
  assert property (@(posedge i_clk) !i_rst_n || !(ar_cand_waiting && o_ar_pop));
  a_checked_line_stable :
  assert property (@(posedge i_clk)
    !i_rst_n || !cand_checked_r || cand_valid_r && cand_pass_r.line == cand_line_last_r);
  a_aw_cand_is_head :
  assert property (@(posedge i_clk)
    !i_rst_n || !(check_cycle && cand_source_r == SRC_AW)
      || i_aw_valid && i_aw_pass == cand_pass_r);
  a_maint_cand_is_head :
  assert property (@(posedge i_clk)
    !i_rst_n || !(check_cycle && cand_source_r == SRC_MAINT)
      || i_maint_valid && maint_pass(i_maint) == cand_pass_r);
  a_wait_cand_entry :
  assert property (@(posedge i_clk)
    !i_rst_n || !(check_cycle && cand_source_r == SRC_WAIT)
      || wait_valid_r[cand_wait_idx_r]
      && wait_entry_r[cand_wait_idx_r].line == cand_pass_r.line
      && wait_entry_r[cand_wait_idx_r].id == cand_pass_r.id
      && wait_entry_r[cand_wait_idx_r].burst == cand_pass_r.burst);
  a_maint_hold :
  assert property (@(posedge i_clk)
    !i_rst_n || !maint_waiting_r || i_maint_valid && i_maint == maint_last_r);
`endif

endmodule
