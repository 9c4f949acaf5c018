// Write data buffer that gathers W beats and strobes into line images.
module cml_req_wdb
  import cml_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // AXI4 SLAVE W
    input  logic                  i_s_wvalid,
    output logic                  o_s_wready,
    input  logic [AXI_DATA_W-1:0] i_s_wdata,
    input  logic [    STRB_W-1:0] i_s_wstrb,
    input  logic                  i_s_wlast,

    // OLDEST BURST
    output logic     o_head_valid,       // oldest burst has seen WLAST
    output wdb_idx_t o_head_idx,
    output logic     o_head_full_line,
    input  logic     i_head_pop,
    input  logic     i_head_first_beat,
    input  logic     i_head_discard,     // unsupported write, entry freed at once

    // BURST BEHIND THE OLDEST
    output logic     o_next_valid,       // second oldest burst has seen WLAST
    output wdb_idx_t o_next_idx,
    output logic     o_next_full_line,

    // READ PORT AND RELEASE
    input  wdb_idx_t                   i_rd_idx,
    output logic     [LINE_DATA_W-1:0] o_rd_data,
    output logic     [ LINE_BYTES-1:0] o_rd_mask,
    input  logic                       i_release_valid,
    input  wdb_idx_t                   i_release_idx
);

  // ENTRY STATE
  logic [WDB_ENTRIES-1:0] free_r;
  logic [WDB_ENTRIES-1:0] free_nxt;
  logic [WDB_ENTRIES-1:0] complete_r;
  logic [WDB_ENTRIES-1:0] first_full_r;  // every strobe of the first beat set
  logic [WDB_ENTRIES-1:0] second_full_r;
  logic [WDB_ENTRIES-1:0] swap_r;  // first beat belongs in the upper half

  // Beats are kept in arrival order, because W can arrive before the AW that places them.
  // The read port swaps the halves once the AW has given the first beat.
  logic [BEAT_W-1:0] first_data_r[WDB_ENTRIES];
  logic [BEAT_W-1:0] second_data_r[WDB_ENTRIES];
  logic [STRB_W-1:0] first_strb_r[WDB_ENTRIES];
  logic [STRB_W-1:0] second_strb_r[WDB_ENTRIES];

  // BURST IN PROGRESS
  logic burst_active_r;
  wdb_idx_t burst_entry_r;
  logic second_taken_r;  // later beats of a long burst are dropped

  // ALLOCATION ORDER
  logic w_take;
  logic first_beat_take;
  logic second_beat_take;
  wdb_idx_t alloc_idx;
  wdb_idx_t beat_entry;
  logic order_full;
  logic [WDB_W:0] order_count;
  logic order_head_valid_r;
  wdb_idx_t order_head_r;
  wdb_idx_t order_next;
  logic order_head_load;
  logic order_rest_empty;
  logic order_rest_full;
  logic order_rest_push;
  logic order_rest_pop;
  logic [WDB_W-1:0] order_rest_count;

  // LOWEST FREE ENTRY
  always_comb begin
    alloc_idx = '0;
    for (int entry = WDB_ENTRIES - 1; entry >= 0; entry--) begin
      if (free_r[entry]) alloc_idx = wdb_idx_t'(entry);
    end
  end

  // W HANDSHAKE
  assign o_s_wready       = i_rst_n && i_init_done && (burst_active_r || (|free_r));
  assign w_take           = i_s_wvalid && o_s_wready;
  assign first_beat_take  = w_take && !burst_active_r;
  assign second_beat_take = w_take && burst_active_r && !second_taken_r;
  assign beat_entry       = burst_active_r ? burst_entry_r : alloc_idx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_active_r <= 1'b0;
      burst_entry_r  <= '0;
      second_taken_r <= 1'b0;
    end else if (w_take) begin
      burst_active_r <= !i_s_wlast;
      burst_entry_r  <= beat_entry;
      second_taken_r <= burst_active_r;
    end
  end

  // BURST ORDER
  // The oldest burst sits in its own register in front of a FIFO, so the burst behind it is
  // visible to the issue stage in the cycle that the oldest leaves.
  assign order_head_load = !order_head_valid_r || i_head_pop;
  assign order_rest_pop  = order_head_load && !order_rest_empty;
  assign order_rest_push = first_beat_take && !(order_head_load && order_rest_empty);

  cml_fifo #(
      .WIDTH(WDB_W),
      .DEPTH(WDB_ENTRIES - 1)
  ) u_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (order_rest_push),
      .i_data (alloc_idx),
      .i_pop  (order_rest_pop),
      .o_data (order_next),
      .o_empty(order_rest_empty),
      .o_full (order_rest_full),
      .o_count(order_rest_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) order_head_valid_r <= 1'b0;
    else if (order_head_load) order_head_valid_r <= !order_rest_empty || first_beat_take;
  end

  always_ff @(posedge i_clk) begin
    if (order_head_load) order_head_r <= order_rest_empty ? alloc_idx : order_next;
  end

  assign order_count      = (WDB_W + 1)'(order_head_valid_r) + (WDB_W + 1)'(order_rest_count);
  assign order_full       = 32'(order_count) == WDB_ENTRIES;
  assign o_head_idx       = order_head_r;
  assign o_head_valid     = order_head_valid_r && complete_r[o_head_idx];
  assign o_head_full_line = first_full_r[o_head_idx] && second_full_r[o_head_idx];
  assign o_next_idx       = order_next;
  assign o_next_valid     = !order_rest_empty && complete_r[order_next];
  assign o_next_full_line = first_full_r[order_next] && second_full_r[order_next];

  // FREE LIST
  always_comb begin
    free_nxt = free_r;
    if (first_beat_take) free_nxt[alloc_idx] = 1'b0;
    if (i_release_valid) free_nxt[i_release_idx] = 1'b1;
    if (i_head_pop && i_head_discard) free_nxt[o_head_idx] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r     <= '1;
      complete_r <= '0;
    end else begin
      free_r <= free_nxt;
      if (w_take) complete_r[beat_entry] <= i_s_wlast;
    end
  end

  // BEAT STORE
  always_ff @(posedge i_clk) begin
    if (first_beat_take) begin
      first_data_r[alloc_idx]  <= i_s_wdata;
      first_strb_r[alloc_idx]  <= i_s_wstrb;
      first_full_r[alloc_idx]  <= &i_s_wstrb;
      second_strb_r[alloc_idx] <= '0;
      second_full_r[alloc_idx] <= 1'b0;
    end else if (second_beat_take) begin
      second_data_r[burst_entry_r] <= i_s_wdata;
      second_strb_r[burst_entry_r] <= i_s_wstrb;
      second_full_r[burst_entry_r] <= &i_s_wstrb;
    end
    if (i_head_pop) swap_r[o_head_idx] <= i_head_first_beat;
  end

  // READ PORT
  always_comb begin
    if (swap_r[i_rd_idx]) begin
      o_rd_data = {first_data_r[i_rd_idx], second_data_r[i_rd_idx]};
      o_rd_mask = {first_strb_r[i_rd_idx], second_strb_r[i_rd_idx]};
    end else begin
      o_rd_data = {second_data_r[i_rd_idx], first_data_r[i_rd_idx]};
      o_rd_mask = {second_strb_r[i_rd_idx], first_strb_r[i_rd_idx]};
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [WDB_ENTRIES-1:0] issued_r;  // popped and waiting for its release

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= '0;
    end else begin
      if (i_head_pop && !i_head_discard) issued_r[o_head_idx] <= 1'b1;
      if (i_release_valid) issued_r[i_release_idx] <= 1'b0;
    end
  end

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_beat_take |-> free_r[alloc_idx]);
  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_beat_take |-> !order_full);
  a_order_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(order_count) + 32'($countones(
      free_r
  )) + 32'($countones(
      issued_r
  )) == WDB_ENTRIES);
  a_pop_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_pop |-> o_head_valid);
  a_release_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_valid |-> issued_r[i_release_idx] && !free_r[i_release_idx]);
  a_release_not_discard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_valid && i_head_pop && i_head_discard |-> i_release_idx != o_head_idx);
  a_order_head_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_head_valid_r || order_rest_empty);
  a_order_rest_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    order_rest_push |-> !order_rest_full);
  a_burst_entry_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_active_r |-> !free_r[burst_entry_r]);
  a_no_ready_in_init :
  assert property (@(posedge i_clk) o_s_wready |-> i_rst_n && i_init_done);
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s_wvalid && !o_s_wready |=> i_s_wvalid);
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s_wvalid && !o_s_wready |=> $stable(
      {i_s_wdata, i_s_wstrb, i_s_wlast}
  ));

`endif

endmodule
