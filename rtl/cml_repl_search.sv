// Bank lanes of the victim search: four ways hashed per cycle.
module cml_repl_search
  import cml_pkg::*;
#(
    parameter  int unsigned LANES        = 4,
    localparam int unsigned LANE_W       = $clog2(LANES),
    localparam int unsigned LANE_GROUP_W = WAY_W - LANE_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // LANES
    input logic                          i_lane_valid,
    input logic       [LANE_GROUP_W-1:0] i_lane_group,
    input tag_t       [       LANES-1:0] i_lane_tag,
    input set_t                          i_lane_set,
    input hash_mask_t [      BANK_W-1:0] i_hash_mask,

    // VICTIM BANK
    input  way_t  i_target,
    output bank_t o_target_bank
);

  // LANE HASHES
  // The hash is linear, so the set bits are hashed once and folded into
  // every lane.
  bank_t                          set_bank;
  bank_t [ LANES-1:0]             lane_bank;
  logic  [MASK_W-1:0]             set_line;
  logic  [ LANES-1:0][MASK_W-1:0] lane_line;

  assign set_line = MASK_W'(make_line('0, i_lane_set));

  cml_bank_hash u_set_hash (
      .i_addr(set_line),
      .i_mask(i_hash_mask),
      .o_bank(set_bank)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign lane_line[lane] = MASK_W'(make_line(i_lane_tag[lane], '0));

    cml_bank_hash u_hash (
        .i_addr(lane_line[lane]),
        .i_mask(i_hash_mask),
        .o_bank(lane_bank[lane])
    );
  end

  // TARGET BANK
  bank_t bank_r;
  bank_t bank_nxt;

  always_comb begin
    bank_nxt = bank_r;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (i_lane_valid && {i_lane_group, LANE_W'(lane)} == i_target) begin
        bank_nxt = lane_bank[lane] ^ set_bank;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    bank_r <= bank_nxt;
  end

  assign o_target_bank = bank_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_lane_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lane_valid |-> !$isunknown(
      {i_lane_group, i_lane_set, i_target}
  ));
`endif

endmodule
