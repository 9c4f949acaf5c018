// Bank tracker with its set, clear and sweep sources and the outgoing hint.
module cml_blp
  import cml_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  // OWN VICTIM SELECTION
  input  logic                             i_own_valid,
  input  bank_t                            i_own_bank,

  // HINT SIDEBAND
  input  logic [PEERS-1:0]                 i_peer_valid,
  input  bank_t [PEERS-1:0]                i_peer_bank,
  input  logic [CHANNELS-1:0]              i_clear_valid,
  input  channel_bank_t [CHANNELS-1:0]     i_clear_bank,
  output logic                             o_hint_valid,
  output bank_t                            o_hint_bank,

  // CONFIGURATION
  input  logic [SWEEP_W-1:0]               i_sweep_interval,

  output logic [BANKS-1:0]                 o_tracker
);

endmodule
