// Peer-slice and controller bank hints for the slice sideband.
module cml_hint_gen
  import cml_pkg::*;
  import cml_tb_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    output logic          [   PEERS-1:0] o_peer_valid,
    output bank_t         [   PEERS-1:0] o_peer_bank,
    output logic          [CHANNELS-1:0] o_clear_valid,
    output channel_bank_t [CHANNELS-1:0] o_clear_bank,
    input  logic                         i_hint_valid,
    input  bank_t                        i_hint_bank
);

  int unsigned peer_pct = 0;  // chance per cycle and input
  int unsigned peer_slices = 0;  // generators merged onto the peer inputs, excess dropped
  int unsigned slice_pct = 0;  // chance per cycle and generator
  int unsigned peers_dropped = 0;
  int unsigned clear_pct = 0;
  bit peer_hold = 0;  // peer input 0 announces peer_hold_bank every cycle
  bank_t peer_hold_bank = '0;
  int unsigned hints_seen = 0;
  longint last_hint = -10;
  bank_t hint_log[$];

  // One-cycle pulses queued by directed tests
  bank_t peer_pulse[PEERS][$];
  channel_bank_t clear_pulse[CHANNELS][$];

  always @(posedge i_clk) begin
    bank_t announced[$];
    announced.delete();
    for (int g = 0; g < peer_slices; g++) begin
      if ($urandom_range(99) < slice_pct) announced.push_back(bank_t'($urandom()));
    end
    if (announced.size() > PEERS) peers_dropped += announced.size() - PEERS;
    for (int p = 0; p < PEERS; p++) begin
      if (p < announced.size()) peer_pulse[p].push_front(announced[p]);
    end
    for (int p = 0; p < PEERS; p++) begin
      if (p == 0 && peer_hold) begin
        o_peer_valid[p] <= 1'b1;
        o_peer_bank[p]  <= peer_hold_bank;
      end else if (peer_pulse[p].size() > 0) begin
        o_peer_valid[p] <= 1'b1;
        o_peer_bank[p]  <= peer_pulse[p].pop_front();
      end else begin
        o_peer_valid[p] <= ($urandom_range(99) < peer_pct);
        o_peer_bank[p]  <= bank_t'($urandom());
      end
    end
    for (int c = 0; c < CHANNELS; c++) begin
      if (clear_pulse[c].size() > 0) begin
        o_clear_valid[c] <= 1'b1;
        o_clear_bank[c]  <= clear_pulse[c].pop_front();
      end else begin
        o_clear_valid[c] <= ($urandom_range(99) < clear_pct);
        o_clear_bank[c]  <= channel_bank_t'($urandom());
      end
    end

    if (i_rst_n && i_hint_valid) begin
      if ($isunknown(i_hint_bank)) tb_fail("X on o_hint_bank");
      if (cycle_count - last_hint < 2) tb_fail("outgoing hints closer than two cycles");
      last_hint = cycle_count;
      hints_seen++;
      hint_log.push_back(i_hint_bank);
      tb_trace($sformatf("hint bank %02h", i_hint_bank));
    end
  end

endmodule
