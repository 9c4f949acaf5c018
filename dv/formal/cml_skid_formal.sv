// Formal harness of the two-entry register slice.
module cml_skid_formal #(
    parameter int unsigned WIDTH = 2
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready
);

  logic             ready;
  logic             valid;
  logic [WIDTH-1:0] data;

  cml_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(ready),
      .i_data (i_data),
      .o_valid(valid),
      .i_ready(i_ready),
      .o_data (data)
  );

  // RESET
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // REACHABILITY
  logic [2:0] delivered_r;  // saturating

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) delivered_r <= '0;
    else if (valid && i_ready && delivered_r != '1) delivered_r <= delivered_r + 1'b1;
  end

  c_both_full :
  cover property (@(posedge i_clk) i_rst_n && valid && !ready);
  c_stall_offered :
  cover property (@(posedge i_clk) i_rst_n && !ready && i_valid && i_ready);
  c_streaming :
  cover property (@(posedge i_clk) i_rst_n && delivered_r == 3'd5 && valid && i_ready);

endmodule
