// Two-entry register slice that cuts the ready path.
module cml_skid #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             main_valid_r;
  logic [WIDTH-1:0] main_data_r;
  logic             spare_valid_r;
  logic [WIDTH-1:0] spare_data_r;

  assign o_ready = !spare_valid_r;
  assign o_valid = main_valid_r;
  assign o_data  = main_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      main_valid_r  <= 1'b0;
      spare_valid_r <= 1'b0;
    end else begin
      if (!main_valid_r || i_ready) begin
        main_valid_r  <= spare_valid_r || i_valid;
        spare_valid_r <= 1'b0;
      end else if (i_valid && o_ready) begin
        spare_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!main_valid_r || i_ready) main_data_r <= spare_valid_r ? spare_data_r : i_data;
    else if (i_valid && o_ready) spare_data_r <= i_data;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // One accepted element in every four is followed until it leaves. The phase register is kept
  // out of reset on purpose, so a proof covers every phase and each simulation run follows a
  // random one.
  logic             accept;
  logic             deliver;
  logic [      1:0] held_r;  // accepted and not yet delivered
  logic             stall_r;
  logic [WIDTH-1:0] stall_data_r;
  logic [      1:0] follow_phase_r;
  logic [      1:0] accept_number_r;
  logic             follow_valid_r;
  logic [WIDTH-1:0] follow_data_r;
  logic             follow_ahead_r;  // an element in front of the followed one
  logic             follow_start;
  logic             follow_leave;

  assign accept       = i_valid && o_ready;
  assign deliver      = o_valid && i_ready;
  assign follow_start = accept && accept_number_r == follow_phase_r;
  assign follow_leave = follow_valid_r && deliver && !follow_ahead_r;

  always_ff @(posedge i_clk) begin
    follow_phase_r <= follow_phase_r;
    stall_data_r   <= o_data;
    if (!i_rst_n) begin
      held_r          <= '0;
      stall_r         <= 1'b0;
      accept_number_r <= '0;
      follow_valid_r  <= 1'b0;
      follow_ahead_r  <= 1'b0;
    end else begin
      held_r  <= held_r + 2'(accept) - 2'(deliver);
      stall_r <= o_valid && !i_ready;
      if (accept) accept_number_r <= accept_number_r + 1'b1;
      if (follow_start) begin
        follow_valid_r <= 1'b1;
        follow_data_r  <= i_data;
        follow_ahead_r <= held_r - 2'(deliver) != '0;
      end else if (follow_leave) begin
        follow_valid_r <= 1'b0;
      end else if (follow_valid_r && deliver) begin
        follow_ahead_r <= 1'b0;
      end
    end
  end

  a_hold_valid :
  assert property (@(posedge i_clk) !i_rst_n || !stall_r || o_valid);
  a_hold_data :
  assert property (@(posedge i_clk) !i_rst_n || !stall_r || o_data == stall_data_r);
  a_no_overflow :
  assert property (@(posedge i_clk) !i_rst_n || held_r < 2'd2 || !o_ready);
  a_no_underflow :
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || held_r != '0);
  a_no_bubble :
  assert property (@(posedge i_clk) !i_rst_n || o_valid || held_r == '0);
  a_follow_kept :
  assert property (@(posedge i_clk) !i_rst_n || !follow_valid_r || held_r > 2'(follow_ahead_r));
  a_follow_one :
  assert property (@(posedge i_clk) !i_rst_n || !follow_start || !follow_valid_r || follow_leave);
  a_data_order :
  assert property (@(posedge i_clk)
    !i_rst_n || !follow_valid_r || follow_ahead_r || o_data == follow_data_r);
`endif

endmodule
