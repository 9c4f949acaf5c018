// SRRIP victim, replacement row update and the bank-aware search of the pass in flight.
module cml_repl
  import cml_pkg::*;
#(
    parameter  int unsigned LANES        = 4,
    localparam int unsigned LANE_W       = $clog2(LANES),
    localparam int unsigned LANE_GROUP_W = WAY_W - LANE_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // VICTIM AT T1
    input  logic                  i_load,
    input  logic [REPL_ROW_W-1:0] i_row,
    input  logic [      WAYS-1:0] i_valid,
    input  logic [      WAYS-1:0] i_resv,
    input  logic                  i_fixed,         // the pass names its way (maintenance)
    input  way_t                  i_fixed_way,
    input  logic                  i_search,        // allocation with the search enabled
    input  logic [      WAYS-1:0] i_dirty,
    input  logic [      WAYS-1:0] i_error,         // nonzero syndrome
    input  logic [     BANKS-1:0] i_tracker,
    output logic                  o_victim_valid,
    output way_t                  o_victim,
    output way_t                  o_victim_next,   // victim after this cycle, for the row change

    // BANK LANES
    input  logic                          i_lane_valid,
    input  logic       [LANE_GROUP_W-1:0] i_lane_group,
    input  tag_t       [       LANES-1:0] i_lane_tag,
    input  set_t                          i_lane_set,
    input  hash_mask_t [      BANK_W-1:0] i_hash_mask,
    output bank_t                         o_victim_bank,
    input  logic                          i_select,       // W of a DIRTY victim

    // ROW UPDATE AT W
    input  way_t                  i_touch_way,
    input  logic                  i_touch_insert,
    output logic [REPL_ROW_W-1:0] o_row
);

  localparam int unsigned RRPV_LEVELS = 1 << RRPV_W;
  localparam logic [RRPV_W-1:0] RRPV_MAX = RRPV_W'(RRPV_LEVELS - 1);
  localparam logic [RRPV_W-1:0] RRPV_INSERT = RRPV_MAX - 1'b1;
  localparam logic [RRPV_W-1:0] RRPV_HIT = '0;
  localparam int unsigned MRU_LSB = WAYS * RRPV_W;

  // ROW FIELDS
  logic [WAYS-1:0][RRPV_W-1:0] rrpv;

  for (genvar way = 0; way < WAYS; way++) begin : g_rrpv
    assign rrpv[way] = i_row[way*RRPV_W+:RRPV_W];
  end

  // RRIP VICTIM
  logic [       WAYS-1:0]           unreserved;
  logic [       WAYS-1:0]           invalid_free;
  logic [RRPV_LEVELS-1:0][WAYS-1:0] level_ways;  // unreserved ways at each RRPV
  logic [     RRPV_W-1:0]           rrpv_top;
  logic [       WAYS-1:0]           candidates;
  logic [     RRPV_W-1:0]           age;
  way_t                             rrip_victim;
  way_t                             pick;

  assign unreserved   = ~i_resv;
  assign invalid_free = ~i_valid & unreserved;

  always_comb begin
    for (int unsigned level = 0; level < RRPV_LEVELS; level++) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        level_ways[level][way] = unreserved[way] && (rrpv[way] == RRPV_W'(level));
      end
    end

    rrpv_top = '0;
    for (int unsigned level = 1; level < RRPV_LEVELS; level++) begin
      if (|level_ways[level]) rrpv_top = RRPV_W'(level);
    end

    // Aging lifts the largest unreserved RRPV to the maximum, so the ways
    // that reach it are exactly the ways already at that largest value.
    if (|invalid_free) begin
      candidates = invalid_free;
      age        = '0;
    end else begin
      candidates = level_ways[rrpv_top];
      age        = RRPV_MAX - rrpv_top;
    end

    rrip_victim = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (candidates[way]) rrip_victim = way_t'(way);
    end
  end

  assign pick = i_fixed ? i_fixed_way : rrip_victim;

  // PASS STATE
  logic                          victim_valid_r;
  way_t                          victim_r;
  logic [  WAYS-1:0][RRPV_W-1:0] rrpv_r;
  logic [RRPV_W-1:0]             age_r;
  logic                          move;
  way_t                          choice;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      victim_valid_r <= 1'b0;
    end else if (i_load) begin
      victim_valid_r <= i_fixed || (|unreserved);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      victim_r <= pick;
      rrpv_r   <= rrpv;
      age_r    <= age;
    end else if (move) begin
      victim_r <= choice;
    end
  end

  assign o_victim_valid = victim_valid_r;
  assign o_victim       = victim_r;
  assign o_victim_next  = move ? choice : victim_r;

  // BANK-AWARE SEARCH
  // The T1 lanes look for the victim being loaded. An INVALID RRIP victim
  // always stands, so it never starts a search.
  way_t lane_target;
  logic search;

  assign lane_target = i_load ? pick : victim_r;
  assign search      = i_search && !i_fixed && !(|invalid_free);

  cml_repl_search #(
      .LANES(LANES)
  ) u_search (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_load      (i_load),
      .i_search    (search),
      .i_dirty     (i_dirty),
      .i_error     (i_error),
      .i_resv      (i_resv),
      .i_mru       (i_row[MRU_LSB+:WAY_W]),
      .i_row_rrpv  (rrpv[LANES-1:0]),
      .i_held_rrpv (rrpv_r),
      .i_tracker   (i_tracker),
      .i_lane_valid(i_lane_valid),
      .i_lane_group(i_lane_group),
      .i_lane_tag  (i_lane_tag),
      .i_lane_set  (i_lane_set),
      .i_hash_mask (i_hash_mask),
      .i_target    (lane_target),
      .o_move      (move),
      .o_choice    (choice),
      .o_bank      (o_victim_bank),
      .i_select    (i_select)
  );

  // ROW UPDATE
  logic [WAYS-1:0][RRPV_W-1:0] rrpv_new;

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      logic [RRPV_W:0] sum;
      sum = {1'b0, rrpv_r[way]} + {1'b0, i_touch_insert ? age_r : RRPV_W'(0)};
      rrpv_new[way] = sum[RRPV_W] ? RRPV_MAX : sum[RRPV_W-1:0];
    end
    rrpv_new[i_touch_way] = i_touch_insert ? RRPV_INSERT : RRPV_HIT;
  end

  assign o_row = {i_touch_way, rrpv_new};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_victim_unreserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load && !i_fixed && (|unreserved) |-> !i_resv[rrip_victim]);

  a_victim_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load && !i_fixed && (|unreserved) |-> candidates[rrip_victim]);

  a_move_after_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) move |-> !i_load && victim_valid_r);
`endif

endmodule
