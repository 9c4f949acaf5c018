// Bank tracker with its set, clear and sweep sources and the outgoing hint.
module cml_blp
  import cml_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // OWN VICTIM SELECTION
    input logic  i_own_valid,
    input bank_t i_own_bank,

    // HINT SIDEBAND
    input  logic          [   PEERS-1:0] i_peer_valid,
    input  bank_t         [   PEERS-1:0] i_peer_bank,
    input  logic          [CHANNELS-1:0] i_clear_valid,
    input  channel_bank_t [CHANNELS-1:0] i_clear_bank,
    output logic                         o_hint_valid,
    output bank_t                        o_hint_bank,

    // CONFIGURATION
    input logic [SWEEP_W-1:0] i_sweep_interval,

    output logic [BANKS-1:0] o_tracker
);

  localparam int unsigned CHANNEL_W = BANK_W - CHANNEL_BANK_W;

  logic  [  BANKS-1:0] tracker_r;
  logic  [  BANKS-1:0] tracker_nxt;
  logic  [  BANKS-1:0] set_mask;
  logic  [  BANKS-1:0] clear_mask;
  logic  [SWEEP_W-1:0] sweep_count_r;
  logic  [SWEEP_W-1:0] sweep_count_nxt;
  bank_t               sweep_bank_r;
  logic                sweep_fire;

  // OUTGOING HINT
  assign o_hint_valid = i_own_valid;
  assign o_hint_bank = i_own_bank;

  // SWEEP TIMER
  // The count is compared against the live interval, so a shorter interval
  // fires at once and 0 stops the sweep.
  assign sweep_fire = (i_sweep_interval != '0) &&
                      ({1'b0, sweep_count_r} + 1'b1 >= {1'b0, i_sweep_interval});

  always_comb begin
    sweep_count_nxt = sweep_count_r + 1'b1;
    if (sweep_fire || i_sweep_interval == '0) sweep_count_nxt = '0;
  end

  // SET AND CLEAR SOURCES
  always_comb begin
    set_mask = '0;
    if (i_own_valid) set_mask[i_own_bank] = 1'b1;
    for (int unsigned p = 0; p < PEERS; p++) begin
      if (i_peer_valid[p]) set_mask[i_peer_bank[p]] = 1'b1;
    end

    clear_mask = '0;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      if (i_clear_valid[c]) clear_mask[{CHANNEL_W'(c), i_clear_bank[c]}] = 1'b1;
    end
    if (sweep_fire) clear_mask[sweep_bank_r] = 1'b1;
  end

  // A set wins over a clear of the same bank, because it announces a write
  // the controller has not seen yet.
  assign tracker_nxt = (tracker_r & ~clear_mask) | set_mask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracker_r     <= '0;
      sweep_count_r <= '0;
      sweep_bank_r  <= '0;
    end else begin
      tracker_r     <= tracker_nxt;
      sweep_count_r <= sweep_count_nxt;
      if (sweep_fire) sweep_bank_r <= sweep_bank_r + 1'b1;
    end
  end

  assign o_tracker = tracker_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  bank_t               own_bank_r;
  logic  [SWEEP_W-1:0] interval_r;
  logic                interval_steady;

  always_ff @(posedge i_clk) begin
    own_bank_r <= i_own_bank;
    interval_r <= i_sweep_interval;
  end

  assign interval_steady = (i_sweep_interval != '0) && (i_sweep_interval == interval_r);

  a_own_sets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_own_valid |=> o_tracker[own_bank_r]);

  a_rise_has_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (tracker_nxt & ~tracker_r & ~set_mask) == '0);

  a_fall_has_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (~tracker_nxt & tracker_r & ~clear_mask) == '0);

  a_sweep_below_interval :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    interval_steady |-> sweep_count_r < i_sweep_interval);
`endif

endmodule
