// Bank lanes of a pass: its length, the search enable, and the tags and set of each lane cycle.
module cml_tag_lanes
  import cml_pkg::*;
#(
    parameter  int unsigned LANES        = 4,
    localparam int unsigned LANE_W       = $clog2(LANES),
    localparam int unsigned LANE_GROUP_W = WAY_W - LANE_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // PASS AT T1
    input  logic             i_load,
    input  logic             i_maint,
    input  logic             i_alloc,
    input  logic             i_search_disable,
    input  logic [ WAYS-1:0] i_dirty,
    input  logic [ WAYS-1:0] i_resv,
    input  tag_t [LANES-1:0] i_row_tag,         // ways 0 to 3 as read
    input  set_t             i_row_set,
    output logic             o_search,

    // HELD PASS
    input  logic                    i_held_valid,
    input  logic                    i_held_w,      // W cycle of the held pass
    input  logic [LANE_GROUP_W-1:0] i_held_step,
    input  tag_t [        WAYS-1:0] i_held_tag,    // corrected entries
    input  set_t                    i_held_set,
    output logic                    o_held_long,

    // LANES
    output logic                    o_lane_valid,
    output logic [LANE_GROUP_W-1:0] o_lane_group,
    output tag_t [       LANES-1:0] o_lane_tag,
    output set_t                    o_lane_set
);

  localparam int unsigned LANE_GROUPS = 1 << LANE_GROUP_W;
  // Tag bits that the lane hashes read, as in cml_repl_search
  localparam int unsigned SET_HASH_W =
      INDEX_POS >= MASK_W ? 0 : INDEX_POS + SET_W > MASK_W ? MASK_W - INDEX_POS : SET_W;
  localparam int unsigned HASH_W = MASK_W - SET_HASH_W;

  // PASS LENGTH
  // The disabled-search rule (RRIP victim DIRTY) needs no term of its own,
  // because the victim is always one of the unreserved ways checked here.
  logic long_pass;  // the pass needs every way's bank
  logic long_pass_r;

  assign long_pass = i_maint || (i_alloc && (|(i_dirty & ~i_resv)));
  assign o_search  = i_alloc && !i_search_disable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) long_pass_r <= 1'b0;
    else if (i_load) long_pass_r <= long_pass;
  end

  assign o_held_long = long_pass_r;

  // LANE SELECTION
  // T1 lanes hash the raw ways 0 to 3 from the macro. Later lanes take the
  // corrected entries, which the decision registers already hold. The raw ways
  // take the place of held group 0, which no later lane reads, so one one-hot
  // AND-OR select serves every lane cycle. It drives only the tag bits that
  // the lane hashes read and leaves the others at zero.
  tag_t [LANES-1:0][LANE_GROUPS-1:0] group_tag;
  logic [LANE_GROUPS-1:0] group_select;

  always_comb begin
    group_select = '0;
    group_select[o_lane_group] = 1'b1;
  end

  assign o_lane_valid = i_load ? long_pass : (i_held_valid && long_pass_r && !i_held_w);
  assign o_lane_group = i_load ? '0 : i_held_step + 1'b1;
  assign o_lane_set   = i_load ? i_row_set : i_held_set;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_tag
    for (genvar group = 0; group < LANE_GROUPS; group++) begin : g_group
      if (group == 0) begin : g_row
        assign group_tag[lane][group] = i_row_tag[lane];
      end else begin : g_held
        assign group_tag[lane][group] = i_held_tag[group*LANES+lane];
      end
    end

    always_comb begin
      o_lane_tag[lane] = '0;
      for (int group = 0; group < LANE_GROUPS; group++) begin
        o_lane_tag[lane][HASH_W-1:0] |=
            group_tag[lane][group][HASH_W-1:0] & {HASH_W{group_select[group]}};
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_held_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lane_valid && !i_load |-> o_lane_group != '0);
`endif

endmodule
