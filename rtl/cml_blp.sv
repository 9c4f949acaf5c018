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
  localparam int unsigned HALF_W = BANK_W / 2;
  localparam int unsigned HALF_BANKS = 1 << HALF_W;
  localparam int unsigned SET_SOURCES = PEERS + 1;
  localparam int unsigned CLEAR_SOURCES = CHANNELS + 1;

  typedef logic [HALF_BANKS-1:0] half_select_t;

  function automatic half_select_t half_decode(input logic valid, input logic [HALF_W-1:0] value);
    half_select_t select;
    select        = '0;
    select[value] = valid;
    return select;
  endfunction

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

  // SOURCE LIST
  logic  [  SET_SOURCES-1:0] set_valid;
  bank_t [  SET_SOURCES-1:0] set_bank;
  logic  [CLEAR_SOURCES-1:0] clear_valid;
  bank_t [CLEAR_SOURCES-1:0] clear_bank;

  always_comb begin
    set_valid[0] = i_own_valid && i_rst_n;
    set_bank[0]  = i_own_bank;
    for (int unsigned p = 0; p < PEERS; p++) begin
      set_valid[p+1] = i_peer_valid[p] && i_rst_n;
      set_bank[p+1]  = i_peer_bank[p];
    end

    for (int unsigned c = 0; c < CHANNELS; c++) begin
      clear_valid[c] = i_clear_valid[c];
      clear_bank[c]  = {CHANNEL_W'(c), i_clear_bank[c]};
    end
    clear_valid[CHANNELS] = sweep_fire;
    clear_bank[CHANNELS]  = sweep_bank_r;
  end

  // HALF PREDECODE
  // Each bank ID is decoded as two one-hot halves, and a tracker bit takes one
  // AND per source. Reset drives every sweep line instead of a reset term on
  // each tracker flop, and it blocks the sets.
  half_select_t [  SET_SOURCES-1:0] set_upper;
  half_select_t [  SET_SOURCES-1:0] set_lower;
  half_select_t [CLEAR_SOURCES-1:0] clear_upper;
  half_select_t [CLEAR_SOURCES-1:0] clear_lower;

  always_comb begin
    for (int unsigned s = 0; s < SET_SOURCES; s++) begin
      set_upper[s] = half_decode(set_valid[s], set_bank[s][BANK_W-1:HALF_W]);
      set_lower[s] = half_decode(1'b1, set_bank[s][HALF_W-1:0]);
    end
    for (int unsigned s = 0; s < CLEAR_SOURCES; s++) begin
      clear_upper[s] = half_decode(clear_valid[s], clear_bank[s][BANK_W-1:HALF_W]);
      clear_lower[s] = half_decode(1'b1, clear_bank[s][HALF_W-1:0]);
    end
    if (!i_rst_n) begin
      clear_upper[CHANNELS] = '1;
      clear_lower[CHANNELS] = '1;
    end
  end

  // SET AND CLEAR MASKS
  always_comb begin
    set_mask = '0;
    for (int unsigned upper = 0; upper < HALF_BANKS; upper++) begin
      for (int unsigned lower = 0; lower < HALF_BANKS; lower++) begin
        for (int unsigned s = 0; s < SET_SOURCES; s++) begin
          set_mask[upper*HALF_BANKS+lower] |= set_upper[s][upper] & set_lower[s][lower];
        end
      end
    end
  end

  always_comb begin
    clear_mask = '0;
    for (int unsigned upper = 0; upper < HALF_BANKS; upper++) begin
      for (int unsigned lower = 0; lower < HALF_BANKS; lower++) begin
        for (int unsigned s = 0; s < CLEAR_SOURCES; s++) begin
          clear_mask[upper*HALF_BANKS+lower] |= clear_upper[s][upper] & clear_lower[s][lower];
        end
      end
    end
  end

  // A set wins over a clear of the same bank, because it announces a write
  // the controller has not seen yet.
  assign tracker_nxt = (tracker_r & ~clear_mask) | set_mask;

  always_ff @(posedge i_clk) begin
    tracker_r <= tracker_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_count_r <= '0;
      sweep_bank_r  <= '0;
    end else begin
      sweep_count_r <= sweep_count_nxt;
      if (sweep_fire) sweep_bank_r <= sweep_bank_r + 1'b1;
    end
  end

  assign o_tracker = tracker_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Last cycle's requests, with banks indexed directly so the checks do not
  // share the mask decode.
  logic                 live_r;  // out of reset last cycle
  logic                 own_valid_r;
  bank_t                own_bank_r;
  logic  [   PEERS-1:0] peer_valid_r;
  bank_t [   PEERS-1:0] peer_bank_r;
  logic  [CHANNELS-1:0] clear_valid_r;
  bank_t [CHANNELS-1:0] clear_full_bank_r;
  logic  [CHANNELS-1:0] clear_meets_set_r;
  logic                 sweep_fire_r;
  bank_t                sweep_bank_last_r;
  logic                 sweep_meets_set_r;
  logic  [   BANKS-1:0] set_seen_r;
  logic  [   BANKS-1:0] clear_seen_r;
  logic  [   BANKS-1:0] tracker_last_r;
  logic  [CHANNELS-1:0] clear_meets_set;
  logic                 sweep_meets_set;
  logic  [   BANKS-1:0] set_seen;
  logic  [   BANKS-1:0] clear_seen;
  bank_t [CHANNELS-1:0] clear_full_bank;

  function automatic logic set_hits(input bank_t bank);
    logic hit;
    hit = i_own_valid && i_own_bank == bank;
    for (int unsigned p = 0; p < PEERS; p++) begin
      if (i_peer_valid[p] && i_peer_bank[p] == bank) hit = 1'b1;
    end
    return hit;
  endfunction

  always_comb begin
    set_seen   = '0;
    clear_seen = '0;
    if (i_own_valid) set_seen[i_own_bank] = 1'b1;
    for (int unsigned p = 0; p < PEERS; p++) begin
      if (i_peer_valid[p]) set_seen[i_peer_bank[p]] = 1'b1;
    end
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      clear_full_bank[c] = {CHANNEL_W'(c), i_clear_bank[c]};
      clear_meets_set[c] = set_hits(clear_full_bank[c]);
      if (i_clear_valid[c]) clear_seen[clear_full_bank[c]] = 1'b1;
    end
    sweep_meets_set = set_hits(sweep_bank_r);
    if (sweep_fire) clear_seen[sweep_bank_r] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    live_r            <= i_rst_n;
    own_valid_r       <= i_rst_n && i_own_valid;
    own_bank_r        <= i_own_bank;
    peer_valid_r      <= i_rst_n ? i_peer_valid : '0;
    peer_bank_r       <= i_peer_bank;
    clear_valid_r     <= i_rst_n ? i_clear_valid : '0;
    clear_full_bank_r <= clear_full_bank;
    clear_meets_set_r <= clear_meets_set;
    sweep_fire_r      <= i_rst_n && sweep_fire;
    sweep_bank_last_r <= sweep_bank_r;
    sweep_meets_set_r <= sweep_meets_set;
    set_seen_r        <= set_seen;
    clear_seen_r      <= clear_seen;
    tracker_last_r    <= o_tracker;
  end

  // Sweep reference. A span starts after reset, a fire or a cycle with the
  // sweep off, and it is steady while the interval keeps one value.
  logic [SWEEP_W-1:0] interval_r;
  logic [SWEEP_W-1:0] since_fire_r;
  logic               span_first_r;
  logic               span_steady_r;
  logic               steady;

  assign steady = span_steady_r && (span_first_r || i_sweep_interval == interval_r);

  always_ff @(posedge i_clk) begin
    interval_r <= i_sweep_interval;
    if (!i_rst_n || sweep_fire || i_sweep_interval == '0) begin
      since_fire_r  <= '0;
      span_first_r  <= 1'b1;
      span_steady_r <= 1'b1;
    end else begin
      since_fire_r  <= since_fire_r + 1'b1;
      span_first_r  <= 1'b0;
      span_steady_r <= steady;
    end
  end

  // An own or a peer set shows in the tracker in the next cycle.
  a_own_set :
  assert property (@(posedge i_clk) !i_rst_n || !own_valid_r || o_tracker[own_bank_r]);

  for (genvar p = 0; p < PEERS; p++) begin : g_peer_check
    a_peer_set :
    assert property (@(posedge i_clk) !i_rst_n || !peer_valid_r[p] || o_tracker[peer_bank_r[p]]);
  end

  // A clear takes effect unless a set of the same bank came in the same cycle.
  for (genvar c = 0; c < CHANNELS; c++) begin : g_clear_check
    a_set_wins_clear :
    assert property (@(posedge i_clk) !i_rst_n || !clear_valid_r[c] ||
                     o_tracker[clear_full_bank_r[c]] == clear_meets_set_r[c]);
  end

  a_set_wins_sweep :
  assert property (@(posedge i_clk) !i_rst_n || !sweep_fire_r ||
                   o_tracker[sweep_bank_last_r] == sweep_meets_set_r);

  // Bits change only through a request of the previous cycle.
  a_rise_has_set :
  assert property (@(posedge i_clk) !i_rst_n || !live_r ||
                   (o_tracker & ~tracker_last_r & ~set_seen_r) == '0);

  a_fall_has_clear :
  assert property (@(posedge i_clk) !i_rst_n || !live_r ||
                   (~o_tracker & tracker_last_r & ~clear_seen_r) == '0);

  a_reset_empties :
  assert property (@(posedge i_clk) !i_rst_n || live_r || o_tracker == '0);

  // The sweep clears one bank per interval and steps the pointer by one.
  a_sweep_period :
  assert property (@(posedge i_clk) !i_rst_n || !steady || i_sweep_interval == '0 ||
                   sweep_fire == ({1'b0, since_fire_r} + 1'b1 == {1'b0, i_sweep_interval}));

  a_sweep_count :
  assert property (@(posedge i_clk) !i_rst_n || !steady || i_sweep_interval == '0 ||
                   (sweep_count_r == since_fire_r && sweep_count_r < i_sweep_interval));

  a_sweep_step :
  assert property (@(posedge i_clk) !i_rst_n || !live_r ||
                   sweep_bank_r == sweep_bank_last_r + BANK_W'(sweep_fire_r));
`endif

endmodule
