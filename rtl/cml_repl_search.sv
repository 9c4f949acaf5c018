// Bank-aware victim search: bank lanes, tracker look-up, candidate choice and last key.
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
    input logic                         i_search,    // allocation whose victim may move
    input logic [ WAYS-1:0]             i_dirty,
    input logic [ WAYS-1:0]             i_error,     // nonzero syndrome
    input logic [ WAYS-1:0]             i_resv,
    input way_t                         i_mru,
    input logic [LANES-1:0][RRPV_W-1:0] i_row_rrpv,  // T1 lane ways as read
    input logic [ WAYS-1:0][RRPV_W-1:0] i_held_rrpv, // held from T1 on

    // LANES
    input logic                          i_lane_valid,
    input logic       [LANE_GROUP_W-1:0] i_lane_group,
    input tag_t       [       LANES-1:0] i_lane_tag,
    input set_t                          i_lane_set,
    input hash_mask_t [      BANK_W-1:0] i_hash_mask,
    input logic       [       BANKS-1:0] i_tracker,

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
  localparam int unsigned SET_HASH_W =
      INDEX_POS >= MASK_W ? 0 : INDEX_POS + SET_W > MASK_W ? MASK_W - INDEX_POS : SET_W;
  localparam int unsigned TAG_HASH_W = MASK_W - SET_HASH_W;
  localparam int unsigned LOOKUP_LOW_W = 5;
  localparam int unsigned LOOKUP_COLUMNS = 1 << LOOKUP_LOW_W;
  localparam int unsigned LOOKUP_ROWS = BANKS / LOOKUP_COLUMNS;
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

  // HASH MASK SPLIT
  // Tag bits fill the line address from bit 0 upwards around the set field, so
  // the hashed ones are the low TAG_HASH_W bits of the tag.
  logic  [BANK_W-1:0][TAG_HASH_W-1:0] tag_mask;
  bank_t                              set_bank;

  for (genvar bank_bit = 0; bank_bit < BANK_W; bank_bit++) begin : g_tag_mask
    assign tag_mask[bank_bit] = TAG_HASH_W'(line_tag(line_addr_t'(i_hash_mask[bank_bit])));
  end

  // SET HASH
  // The set is the same for all lanes, so its part of the hash is computed once.
  if (SET_HASH_W > 0) begin : g_set_hash
    logic [BANK_W-1:0][SET_HASH_W-1:0] set_mask;

    for (genvar bank_bit = 0; bank_bit < BANK_W; bank_bit++) begin : g_set_mask
      assign set_mask[bank_bit] = SET_HASH_W'(line_set(line_addr_t'(i_hash_mask[bank_bit])));
    end

    cml_bank_hash #(
        .ADDR_BITS(SET_HASH_W)
    ) u_hash (
        .i_addr(i_lane_set[SET_HASH_W-1:0]),
        .i_mask(set_mask),
        .o_bank(set_bank)
    );
  end else begin : g_no_set_hash
    assign set_bank = '0;
  end

  // LANES
  // Each lane reads the tracker register in its own cycle.
  way_t       [LANES-1:0] lane_way;
  bank_t      [LANES-1:0] lane_tag_bank;
  bank_t      [LANES-1:0] lane_bank;
  logic       [LANES-1:0] lane_marked;
  candidate_t [LANES-1:0] lane_candidate;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [        RRPV_W-1:0] rrpv;
    logic                      usable;
    logic [LOOKUP_COLUMNS-1:0] column_select;
    logic [   LOOKUP_ROWS-1:0] row_marked;

    assign lane_way[lane] = {i_lane_group, LANE_W'(lane)};

    cml_bank_hash #(
        .ADDR_BITS(TAG_HASH_W)
    ) u_hash (
        .i_addr(i_lane_tag[lane][TAG_HASH_W-1:0]),
        .i_mask(tag_mask),
        .o_bank(lane_tag_bank[lane])
    );

    assign lane_bank[lane] = lane_tag_bank[lane] ^ set_bank;
    // The look-up is a one-hot AND-OR over the low bank bits followed by a
    // small mux, because that maps to fewer cells than a plain 256:1 mux.
    always_comb begin
      column_select = '0;
      column_select[lane_bank[lane][LOOKUP_LOW_W-1:0]] = 1'b1;
      for (int unsigned row = 0; row < LOOKUP_ROWS; row++) begin
        row_marked[row] = |(column_select & i_tracker[row*LOOKUP_COLUMNS+:LOOKUP_COLUMNS]);
      end
    end

    assign lane_marked[lane] = row_marked[lane_bank[lane][BANK_W-1:LOOKUP_LOW_W]];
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
  logic [WAYS-1:0] marked_r;  // bank marked in the cycle of the way's lane
  logic [WAYS-1:0] marked_now;

  always_comb begin
    marked_now = marked_r;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (i_lane_valid) marked_now[lane_way[lane]] = lane_marked[lane];
    end
  end

  always_ff @(posedge i_clk) begin
    marked_r <= marked_now;
  end

  // The reset value of search_r is never used, because every lane cycle after
  // reset belongs to a pass that loaded it.
  logic loaded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) loaded_r <= 1'b0;
    else if (i_load) loaded_r <= 1'b1;
  end

  a_search_loaded :
  assert property (@(posedge i_clk) !i_rst_n || !i_lane_valid || i_load || loaded_r);

  a_lane_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lane_valid |-> !$isunknown(
      {i_lane_group, i_lane_set, i_target, search_r}
  ));

  a_t1_group_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load && i_lane_valid |-> i_lane_group == '0);

  a_move_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_move |-> eligible_r[o_choice] && !marked_now[o_choice] && o_choice != i_target);

  a_key_follows_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_select |=> key_r == $past(
      bank_r[BANK_W-1:BANK_GROUP_LSB]
  ));
`endif

endmodule
