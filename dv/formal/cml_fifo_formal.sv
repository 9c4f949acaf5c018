// Formal harness of the flop FIFO.
module cml_fifo_formal #(
    parameter  int unsigned WIDTH   = 2,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push,
    input logic [WIDTH-1:0] i_data,
    input logic             i_pop
);

  logic [  WIDTH-1:0] head;
  logic               empty;
  logic               full;
  logic [COUNT_W-1:0] count;

  cml_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (i_data),
      .i_pop  (i_pop),
      .o_data (head),
      .o_empty(empty),
      .o_full (full),
      .o_count(count)
  );

  // RESET
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // USER RULES
  assume property (@(posedge i_clk) !i_rst_n || !i_push || !full || i_pop);
  assume property (@(posedge i_clk) !i_rst_n || !i_pop || !empty);

  // REACHABILITY
  logic [COUNT_W:0] pops_r;  // saturating

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pops_r <= '0;
    else if (i_pop && pops_r != '1) pops_r <= pops_r + 1'b1;
  end

  c_full :
  cover property (@(posedge i_clk) i_rst_n && full);
  c_full_push_pop :
  cover property (@(posedge i_clk) i_rst_n && full && i_push && i_pop);
  c_wrapped :
  cover property (@(posedge i_clk) i_rst_n && pops_r > DEPTH && !empty && i_pop);
  c_drained :
  cover property (@(posedge i_clk) i_rst_n && pops_r > DEPTH && empty);

endmodule
