// Pass issue: read ID hold, ID wait buffer, round robin, holds and credits.
module cml_req_issue
  import cml_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // SOURCES
    input  logic       i_ar_valid,
    input  pass_t      i_ar_pass,
    output logic       o_ar_pop,
    input  logic       i_aw_valid,
    input  pass_t      i_aw_pass,
    output logic       o_aw_pop,
    input  logic       i_maint_valid,
    input  maint_req_t i_maint,
    output logic       o_maint_accept,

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

  localparam int unsigned IDS = 1 << ID_W;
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
  // The candidate is picked in odd cycles and checked in even ones. The phase is taken again
  // from every free slot, so it follows the tag pipeline without a shared parity wire.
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
    if (i_id_release_valid) pending_nxt[i_id_release_id] = 1'b0;
    if (i_rd_miss_valid) pending_nxt[i_rd_miss_id] = 1'b1;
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
  logic                            wait_full;
  logic                            wait_has_ar_id;
  logic                            wait_remove;
  logic                            divert;

  assign wait_full = wait_valid_r[ID_WAIT_DEPTH-1];

  always_comb begin
    wait_has_ar_id = 1'b0;
    for (int entry = 0; entry < ID_WAIT_DEPTH; entry++) begin
      wait_pending[entry] = pending_r[wait_entry_r[entry].id];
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

  // AR HEAD
  logic ar_blocked;
  logic ar_ready;

  assign ar_blocked = pending_r[i_ar_pass.id] || wait_has_ar_id;
  assign ar_ready   = i_ar_valid && !ar_blocked;
  assign divert     = i_ar_valid && ar_blocked && !wait_full;

  // ROUND ROBIN PICK
  logic        [SOURCES-1:0] source_ready;
  logic        [        1:0] rr_ptr_r;
  source_e                   pick_source;
  logic                      pick_valid;
  pass_t                     pick_pass;
  wait_entry_t               wait_pick_entry;

  assign source_ready[SRC_AR]    = ar_ready;
  assign source_ready[SRC_WAIT]  = |wait_ready;
  assign source_ready[SRC_AW]    = i_aw_valid;
  assign source_ready[SRC_MAINT] = i_maint_valid;
  assign pick_valid              = |source_ready;
  assign wait_pick_entry         = wait_entry_r[wait_pick_idx];

  always_comb begin
    pick_source = source_e'(rr_ptr_r);
    for (int offset = SOURCES - 1; offset >= 0; offset--) begin
      if (source_ready[rr_ptr_r+2'(offset)]) pick_source = source_e'(rr_ptr_r + 2'(offset));
    end
  end

  always_comb begin
    pick_pass = '0;
    unique case (pick_source)
      SRC_AR:  pick_pass = i_ar_pass;
      SRC_WAIT: begin
        pick_pass.kind  = wait_pick_entry.error ? PASS_READ_ERR : PASS_READ;
        pick_pass.line  = wait_pick_entry.line;
        pick_pass.id    = wait_pick_entry.id;
        pick_pass.burst = wait_pick_entry.burst;
      end
      SRC_AW:  pick_pass = i_aw_pass;
      SRC_MAINT: begin
        pick_pass.kind = i_maint.invalidate ? PASS_CLEAN_INV : PASS_CLEAN;
        pick_pass.line = make_line('0, i_maint.set);
        pick_pass.way  = i_maint.way;
      end
      default: pick_pass = '0;
    endcase
  end

  // CANDIDATE REGISTER
  logic                 cand_valid_r;
  logic                 cand_valid_nxt;
  source_e              cand_source_r;
  logic    [WAIT_W-1:0] cand_wait_idx_r;
  pass_t                cand_pass_r;

  always_ff @(posedge i_clk) begin
    if (odd_r && pick_valid) begin
      cand_source_r   <= pick_source;
      cand_wait_idx_r <= wait_pick_idx;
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
  logic              pass_issue;
  logic [BUSY_W-1:0] busy_count;
  set_t              cand_set;

  assign check_cycle = !odd_r && cand_valid_r;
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

  assign held = set_hold || id_hold || mshr_hold || credit_hold;
  assign pass_issue = check_cycle && i_slot_free && !held;

  // A held candidate is dropped and the pointer moves past its source, so the next odd cycle
  // gives the other sources their turn.
  always_comb begin
    if (odd_r) cand_valid_nxt = pick_valid;
    else cand_valid_nxt = cand_valid_r && !pass_issue && !held;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      rr_ptr_r     <= '0;
    end else begin
      cand_valid_r <= cand_valid_nxt;
      if (check_cycle && (pass_issue || held)) rr_ptr_r <= cand_source_r + 2'd1;
    end
  end

  // OUTPUTS
  assign o_pass_valid      = pass_issue;
  assign o_pass            = cand_pass_r;
  assign o_mshr_check_line = cand_pass_r.line;
  assign o_ar_pop          = (pass_issue && cand_source_r == SRC_AR) || divert;
  assign o_aw_pop          = pass_issue && cand_source_r == SRC_AW;
  assign o_maint_accept    = pass_issue && cand_source_r == SRC_MAINT;
  assign wait_remove       = pass_issue && cand_source_r == SRC_WAIT;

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
  assign unused_ar_fields = ^{i_ar_pass.way, i_ar_pass.wdb, i_ar_pass.full_line};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic phase_known_r;  // set by the first free slot

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) phase_known_r <= 1'b0;
    else if (i_slot_free) phase_known_r <= 1'b1;
  end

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

  a_wait_id_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_remove |-> !older_same_id);
  a_pass_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pass_valid |-> i_slot_free);
  a_slot_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_free && phase_known_r |-> !odd_r);
  a_miss_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_miss_valid |-> !pending_r[i_rd_miss_id]);
  a_release_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_id_release_valid |-> pending_r[i_id_release_id]);
  a_wait_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) divert |-> !wait_full);
  a_wait_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wait_valid_r & (wait_valid_r + 1'b1)) == '0);
  a_wait_remove_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wait_remove |-> wait_valid_r[cand_wait_idx_r]);
  a_ar_issue_or_divert :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(divert && pass_issue && cand_source_r == SRC_AR));
  a_ar_cand_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_cycle && cand_source_r == SRC_AR |-> i_ar_valid && i_ar_pass == cand_pass_r);
  a_aw_cand_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_cycle && cand_source_r == SRC_AW |-> i_aw_valid && i_aw_pass == cand_pass_r);
  a_maint_cand_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_cycle && cand_source_r == SRC_MAINT |-> i_maint_valid);
  a_maint_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_maint_valid && !o_maint_accept |=> i_maint_valid && $stable(
      i_maint
  ));
`endif

endmodule
