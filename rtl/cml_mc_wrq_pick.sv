// Age order, age limit and command pick of the write queue.
module cml_mc_wrq_pick
  import cml_mc_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [AGE_W-1:0] i_age_limit,

    // Entry state
    input logic i_alloc_valid,  // a write is taken, merged or not, and loads the free entry
    input wrq_idx_t i_alloc_entry,
    input logic [WRQ_ENTRIES-1:0] i_held,  // entry holds a write, issued or not
    input logic [WRQ_ENTRIES-1:0] i_waiting,  // write not yet issued
    input logic [WRQ_ENTRIES-1:0] i_complete,  // waiting with its whole line in the buffer
    input logic [WRQ_ENTRIES-1:0] i_row_hit,
    input logic [WRQ_ENTRIES-1:0] i_bank_open,
    input dbank_t i_bank[WRQ_ENTRIES],
    input logic [WRQ_ENTRIES-1:0] i_rmw_need,
    input logic [WRQ_ENTRIES-1:0] i_has_reader,  // a forwarded read waits for the entry
    input logic [WRQ_ENTRIES-1:0] i_reader_add,  // a look-up counts a reader in this cycle
    input logic i_rmw_load,  // the merge read on offer is taken
    input logic i_merge_valid,  // a write taken for a line with an unissued entry
    input wrq_idx_t i_merge_entry,

    // Ready flags
    input logic [DBANKS-1:0] i_can_act,
    input logic [DBANKS-1:0] i_can_pre,
    input logic [DBANKS-1:0] i_can_cas,

    // Pick
    output logic                  o_pick_valid,
    output wrq_idx_t              o_pick_entry,
    output need_e                 o_pick_need,
    output logic                  o_pick_over_age,
    output logic                  o_pick_last_hit,
    output logic     [DBANKS-1:0] o_hit_pending,
    output logic                  o_rmw_valid,
    output wrq_idx_t              o_rmw_entry
);

  // AGE MATRIX
  // older_r[e][j] is set when entry j was written before entry e. Bits of freed entries go
  // stale and are masked by the candidate sets.
  logic [WRQ_ENTRIES-1:0] older_r[WRQ_ENTRIES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < WRQ_ENTRIES; e++) older_r[e] <= '0;
    end else if (i_alloc_valid) begin
      for (int e = 0; e < WRQ_ENTRIES; e++) begin
        if (wrq_idx_t'(e) == i_alloc_entry) older_r[e] <= i_held;
        else older_r[e][i_alloc_entry] <= 1'b0;
      end
    end
  end

  function automatic logic [WRQ_ENTRIES-1:0] oldest_of(input logic [WRQ_ENTRIES-1:0] set);
    logic [WRQ_ENTRIES-1:0] oldest;
    for (int i = 0; i < WRQ_ENTRIES; i++) oldest[i] = set[i] && (set & older_r[i]) == '0;
    return oldest;
  endfunction

  function automatic wrq_idx_t encode(input logic [WRQ_ENTRIES-1:0] one_hot);
    wrq_idx_t index;
    index = '0;
    for (int i = 0; i < WRQ_ENTRIES; i++) if (one_hot[i]) index |= wrq_idx_t'(i);
    return index;
  endfunction

  // AGE COUNTERS
  logic [AGE_W-1:0] age_r[WRQ_ENTRIES];
  logic [WRQ_ENTRIES-1:0] over_age;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < WRQ_ENTRIES; e++) age_r[e] <= '0;
    end else begin
      for (int e = 0; e < WRQ_ENTRIES; e++) begin
        if (i_alloc_valid && i_alloc_entry == wrq_idx_t'(e)) age_r[e] <= AGE_W'(1);
        else if (i_waiting[e] && age_r[e] != '1) age_r[e] <= age_r[e] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < WRQ_ENTRIES; e++) over_age[e] = i_complete[e] && age_r[e] >= i_age_limit;
  end

  // CANDIDATES
  // A bank with an entry at the age limit takes no CAS from a younger entry, so a row-hit
  // stream cannot hold the old entry out. The entry on offer now is left out, because the
  // scheduler may be taking it in this cycle.
  logic [WRQ_ENTRIES-1:0] offered;
  logic [DBANKS-1:0] bank_old;
  logic [WRQ_ENTRIES-1:0] ready;
  logic [WRQ_ENTRIES-1:0] over_set;
  logic [WRQ_ENTRIES-1:0] hit_set;
  logic [WRQ_ENTRIES-1:0] pick_set;
  logic [WRQ_ENTRIES-1:0] pick_one_hot;

  always_comb begin
    bank_old = '0;
    for (int e = 0; e < WRQ_ENTRIES; e++) if (over_age[e]) bank_old[i_bank[e]] = 1'b1;

    for (int e = 0; e < WRQ_ENTRIES; e++) begin
      if (i_row_hit[e]) begin
        ready[e] = i_can_cas[i_bank[e]] && (over_age[e] || !bank_old[i_bank[e]]);
      end else if (i_bank_open[e]) begin
        ready[e] = i_can_pre[i_bank[e]];
      end else begin
        ready[e] = i_can_act[i_bank[e]];
      end
    end
    ready    = ready & i_complete & ~offered;
    over_set = ready & over_age;
    hit_set  = ready & i_row_hit;

    if (over_set != '0) pick_set = over_set;
    else if (hit_set != '0) pick_set = hit_set;
    else pick_set = ready;
    pick_one_hot = oldest_of(pick_set);
  end

  // ROW HITS PER BANK
  // A second hit in a bank sets hit_two, so last_hit needs no count.
  logic [DBANKS-1:0] hit_two;

  always_comb begin
    o_hit_pending = '0;
    hit_two       = '0;
    for (int e = 0; e < WRQ_ENTRIES; e++) begin
      if (i_waiting[e] && i_row_hit[e]) begin
        hit_two[i_bank[e]]       = hit_two[i_bank[e]] || o_hit_pending[i_bank[e]];
        o_hit_pending[i_bank[e]] = 1'b1;
      end
    end
  end

  // REGISTERED PICK
  // The pick is offered one cycle after it is made, so the ready flags never see the
  // scheduler's choice in the same cycle. The scheduler checks the flags again, and an entry
  // that stopped being complete in between (a merge came in) is withdrawn. A picked entry
  // cannot issue or land a merge read in the pick cycle, so only a write merged into it then
  // can do that, and the withdraw reads the registered merge instead of the buffer state.
  logic     pick_valid;
  wrq_idx_t pick_entry;
  need_e    pick_need;
  logic     pick_last_hit;
  logic     pick_valid_r;
  wrq_idx_t pick_entry_r;
  need_e    pick_need_r;
  logic     pick_over_age_r;
  logic     pick_last_hit_r;
  logic     merged_r;
  wrq_idx_t merged_entry_r;

  always_comb begin
    pick_valid = pick_set != '0;
    pick_entry = '0;
    pick_last_hit = 1'b0;
    for (int e = 0; e < WRQ_ENTRIES; e++) begin
      if (pick_one_hot[e]) begin
        pick_entry |= wrq_idx_t'(e);
        pick_last_hit |= i_row_hit[e] && !hit_two[i_bank[e]];
      end
    end
    if ((pick_one_hot & i_row_hit) != '0) pick_need = NEED_CAS;
    else if ((pick_one_hot & i_bank_open) != '0) pick_need = NEED_PRE;
    else pick_need = NEED_ACT;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r    <= 1'b0;
      pick_entry_r    <= '0;
      pick_need_r     <= NEED_ACT;
      pick_over_age_r <= 1'b0;
      pick_last_hit_r <= 1'b0;
      merged_r        <= 1'b0;
      merged_entry_r  <= '0;
    end else begin
      pick_valid_r    <= pick_valid;
      pick_entry_r    <= pick_entry;
      pick_need_r     <= pick_need;
      pick_over_age_r <= (pick_one_hot & over_age) != '0;
      pick_last_hit_r <= pick_last_hit;
      merged_r        <= i_merge_valid;
      merged_entry_r  <= i_merge_entry;
    end
  end

  always_comb begin
    offered = '0;
    if (pick_valid_r) offered[pick_entry_r] = 1'b1;
  end

  assign o_pick_valid    = pick_valid_r && !(merged_r && merged_entry_r == pick_entry_r);
  assign o_pick_entry    = pick_entry_r;
  assign o_pick_need     = pick_need_r;
  assign o_pick_over_age = pick_over_age_r;
  assign o_pick_last_hit = pick_last_hit_r;

  // READ-MODIFY-WRITE ORDER
  // Entries that a forwarded read waits for go first, in the order of their first counted
  // reader, and the rest follow oldest first. An entry leaves the reader order only through its
  // own merge read, because its readers cannot copy and writes to its line are held until then.
  // The first reader is registered and the entry joins one cycle later, so that the intake's
  // next state stays off the queue's inputs. In that cycle the queue is either ahead of the
  // entry or empty, and then the fallback finds the entry as the only one with a reader.
  localparam int unsigned ORDER_DEPTH = RDQ_HOST_ENTRIES;  // each entry has its read queued

  logic [ORDER_DEPTH-1:0] order_valid_r;  // filled from slot 0 up
  wrq_idx_t order_entry_r[ORDER_DEPTH];
  logic [WRQ_ENTRIES-1:0] first_reader_r;
  logic [WRQ_ENTRIES-1:0] joining;
  logic [WRQ_ENTRIES-1:0] rmw_read_set;
  logic [WRQ_ENTRIES-1:0] rmw_oldest;
  logic [WRQ_ENTRIES-1:0] rmw_offered;
  logic order_push;
  wrq_idx_t order_push_entry;
  logic order_pop;
  logic [ORDER_DEPTH-1:0] order_kept;
  logic [ORDER_DEPTH-1:0] order_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) first_reader_r <= '0;
    else first_reader_r <= i_reader_add & ~i_has_reader;
  end

  assign joining = first_reader_r & i_rmw_need & ~(i_rmw_load ? rmw_offered : '0);
  assign order_push = joining != '0;
  assign order_push_entry = encode(joining);
  assign order_pop = i_rmw_load && order_valid_r[0];
  assign order_kept = order_pop ? order_valid_r >> 1 : order_valid_r;
  assign order_slot = ~order_kept & {order_kept[ORDER_DEPTH-2:0], 1'b1};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) order_valid_r <= '0;
    else order_valid_r <= order_kept | (order_push ? order_slot : '0);
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ORDER_DEPTH; i++) begin
      if (order_push && order_slot[i]) order_entry_r[i] <= order_push_entry;
      else if (order_pop && i < ORDER_DEPTH - 1) order_entry_r[i] <= order_entry_r[i+1];
    end
  end

  // Pick
  assign rmw_read_set = i_rmw_need & i_has_reader;
  assign rmw_oldest   = oldest_of((rmw_read_set != '0) ? rmw_read_set : i_rmw_need);
  assign o_rmw_valid  = i_rmw_need != '0;
  assign o_rmw_entry  = order_valid_r[0] ? order_entry_r[0] : encode(rmw_oldest);

  always_comb begin
    rmw_offered = '0;
    rmw_offered[o_rmw_entry] = 1'b1;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pick_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_valid |-> $onehot(pick_one_hot));
  a_rmw_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rmw_valid |-> $onehot(rmw_oldest));
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> !i_held[i_alloc_entry]);
  a_pick_withdrawn_when_incomplete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_r |-> o_pick_valid == i_complete[pick_entry_r]);
  a_complete_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_complete & ~i_waiting) == '0 && (i_waiting & ~i_held) == '0);

  // Reader order
  logic [WRQ_ENTRIES-1:0] order_set;
  logic                   order_twice;

  always_comb begin
    order_set   = '0;
    order_twice = 1'b0;
    for (int i = 0; i < ORDER_DEPTH; i++) begin
      if (order_valid_r[i]) begin
        order_twice = order_twice || order_set[order_entry_r[i]];
        order_set[order_entry_r[i]] = 1'b1;
      end
    end
  end

  a_order_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((order_valid_r + 1'b1) & order_valid_r) == '0);
  a_order_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_push |-> order_slot != '0);
  a_order_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !order_twice);
  a_order_is_reader_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (order_set | (first_reader_r & i_rmw_need)) == (i_rmw_need & i_has_reader) &&
      (order_set & first_reader_r) == '0);
  a_order_first_reader_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(first_reader_r));
  a_rmw_pick_needed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rmw_valid |-> i_rmw_need[o_rmw_entry]);
  a_rmw_load_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rmw_load |-> o_rmw_valid);
`endif

endmodule
