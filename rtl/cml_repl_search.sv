// Bank-aware victim search: bank lanes, tracker view, candidate choice and last key.
module cml_repl_search
  import cml_pkg::*;
#(
    parameter  int unsigned LANES        = 4,
    localparam int unsigned LANE_W       = $clog2(LANES),
    localparam int unsigned LANE_GROUP_W = WAY_W - LANE_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // PASS AT T1
    input logic                         i_load,
    input logic                         i_search,     // allocation whose victim may move
    input logic [ WAYS-1:0]             i_dirty,
    input logic [ WAYS-1:0]             i_error,      // nonzero syndrome
    input logic [ WAYS-1:0]             i_resv,
    input way_t                         i_mru,
    input logic [LANES-1:0][RRPV_W-1:0] i_row_rrpv,   // T1 lane ways as read
    input logic [ WAYS-1:0][RRPV_W-1:0] i_held_rrpv,  // held from T1 on
    input logic [BANKS-1:0]             i_tracker,

    // LANES
    input logic                          i_lane_valid,
    input logic       [LANE_GROUP_W-1:0] i_lane_group,
    input tag_t       [       LANES-1:0] i_lane_tag,
    input set_t                          i_lane_set,
    input hash_mask_t [      BANK_W-1:0] i_hash_mask,

    // RRIP VICTIM OR MAINTENANCE WAY
    input way_t i_target,

    // CHOICE
    output logic  o_move,    // last lane cycle, the victim moves to o_choice
    output way_t  o_choice,
    output bank_t o_bank,    // bank of the victim, held to W

    // OWN SELECTION AT W
    input logic i_select
);

  localparam int unsigned KEY_W = BANK_W - BANK_GROUP_LSB;
  localparam int unsigned SCORE_W = RRPV_W + 1;

  typedef logic [KEY_W-1:0] key_t;

  typedef struct packed {
    logic               valid;
    logic [SCORE_W-1:0] score;  // RRPV, then a bank group other than the last key
    way_t               way;
    bank_t              bank;
  } candidate_t;

  // The first argument always holds the lower ways, so it wins a tie.
  function automatic candidate_t better(input candidate_t low, input candidate_t high);
    return (high.valid && (!low.valid || high.score > low.score)) ? high : low;
  endfunction

  // TRACKER VIEW
  // T1 lanes read the port and later lanes a copy taken at T1, so every lane of a
  // pass sees the tracker as cml_blp registered it at the end of the I cycle.
  logic [BANKS-1:0] tracker_r;
  logic [BANKS-1:0] tracker_view;

  assign tracker_view = i_load ? i_tracker : tracker_r;

  always_ff @(posedge i_clk) begin
    tracker_r <= tracker_view;
  end

  // PASS STATE FROM T1
  logic            search_r;
  logic            target_dirty_r;
  logic [WAYS-1:0] mru_way;
  logic [WAYS-1:0] eligible;
  logic [WAYS-1:0] eligible_r;

  always_comb begin
    mru_way        = '0;
    mru_way[i_mru] = 1'b1;
  end

  // A way with any syndrome is skipped, so the raw tag bits the T1 lanes hash
  // are exact for every candidate.
  assign eligible = i_dirty & ~i_error & ~i_resv & ~mru_way;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_r <= 1'b0;
    end else if (i_load) begin
      search_r <= i_search;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      target_dirty_r <= i_dirty[i_target];
      eligible_r     <= eligible;
    end
  end

  // LAST KEY
  // A selection at W in the same cycle as a T1 lane counts for that lane.
  bank_t bank_r;
  key_t  key_r;
  key_t  key;

  assign key = i_select ? bank_r[BANK_W-1:BANK_GROUP_LSB] : key_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_r <= '0;
    end else if (i_select) begin
      key_r <= bank_r[BANK_W-1:BANK_GROUP_LSB];
    end
  end

  // LANES
  way_t       [LANES-1:0]             lane_way;
  bank_t      [LANES-1:0]             lane_bank;
  logic       [LANES-1:0]             lane_marked;
  candidate_t [LANES-1:0]             lane_candidate;
  logic       [LANES-1:0][MASK_W-1:0] lane_line;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [RRPV_W-1:0] rrpv;
    logic              usable;

    assign lane_way[lane]  = {i_lane_group, LANE_W'(lane)};
    assign lane_line[lane] = MASK_W'(make_line(i_lane_tag[lane], i_lane_set));

    cml_bank_hash u_hash (
        .i_addr(lane_line[lane]),
        .i_mask(i_hash_mask),
        .o_bank(lane_bank[lane])
    );

    assign lane_marked[lane] = tracker_view[lane_bank[lane]];
    assign rrpv = i_load ? i_row_rrpv[lane] : i_held_rrpv[lane_way[lane]];
    assign usable = i_load ? eligible[lane] : eligible_r[lane_way[lane]];

    assign lane_candidate[lane] = '{
            valid: usable && !lane_marked[lane],
            score: {rrpv, lane_bank[lane][BANK_W-1:BANK_GROUP_LSB] != key},
            way: lane_way[lane],
            bank: lane_bank[lane]
        };
  end

  // CANDIDATE CHOICE
  // Tree over the lanes in heap order, so the left child always holds lower ways.
  // The best candidate is kept only while lanes run, and it is used only when
  // the pass may search, so neither condition enters the tree.
  candidate_t [2*LANES-1:1] node;
  candidate_t               best_nxt;
  candidate_t               best;
  logic                     best_valid_r;
  logic       [SCORE_W-1:0] best_score_r;
  way_t                     best_way_r;
  bank_t                    best_bank_r;

  assign best = '{valid: best_valid_r, score: best_score_r, way: best_way_r, bank: best_bank_r};

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) node[LANES+lane] = lane_candidate[lane];
    for (int unsigned index = LANES - 1; index >= 1; index--) begin
      node[index] = better(node[2*index], node[2*index+1]);
    end
    best_nxt = i_load ? node[1] : better(best, node[1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_valid_r <= 1'b0;
    end else if (i_lane_valid) begin
      best_valid_r <= best_nxt.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lane_valid) begin
      best_score_r <= best_nxt.score;
      best_way_r   <= best_nxt.way;
      best_bank_r  <= best_nxt.bank;
    end
  end

  // VICTIM BANK AND MOVE
  logic  last_lane;
  logic  target_marked_r;
  logic  target_marked;
  bank_t bank_nxt;

  assign last_lane = i_lane_valid && !i_load && i_lane_group == '1;

  always_comb begin
    target_marked = target_marked_r;
    bank_nxt      = bank_r;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (i_lane_valid && lane_way[lane] == i_target) begin
        target_marked = lane_marked[lane];
        bank_nxt      = lane_bank[lane];
      end
    end
    if (o_move) bank_nxt = best_nxt.bank;
  end

  // An INVALID RRIP victim never reaches here, because i_search is low for it.
  assign o_move   = last_lane && search_r && (!target_dirty_r || target_marked) && best_nxt.valid;
  assign o_choice = best_nxt.way;

  always_ff @(posedge i_clk) begin
    target_marked_r <= target_marked;
    bank_r          <= bank_nxt;
  end

  assign o_bank = bank_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_lane_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lane_valid |-> !$isunknown(
      {i_lane_group, i_lane_set, i_target, search_r}
  ));

  a_t1_group_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load && i_lane_valid |-> i_lane_group == '0);

  a_move_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_move |-> eligible_r[o_choice] && !tracker_r[best_nxt.bank] && o_choice != i_target);

  a_key_follows_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_select |=> key_r == $past(
      bank_r[BANK_W-1:BANK_GROUP_LSB]
  ));
`endif

endmodule
