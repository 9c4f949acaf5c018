// Synchronous FIFO in flops, head visible while not empty.
module cml_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_data,
    output logic               o_empty,
    output logic               o_full,
    output logic [COUNT_W-1:0] o_count
);

  logic [  WIDTH-1:0] storage [DEPTH];
  logic [  PTR_W-1:0] head_r;
  logic [  PTR_W-1:0] tail_r;
  logic [COUNT_W-1:0] count_r;

  function automatic logic [PTR_W-1:0] advance(input logic [PTR_W-1:0] pointer);
    return (pointer == PTR_W'(DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_push) tail_r <= advance(tail_r);
      if (i_pop) head_r <= advance(head_r);
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) storage[tail_r] <= i_data;
  end

  assign o_data  = storage[head_r];
  assign o_empty = (count_r == '0);
  assign o_full  = (count_r == COUNT_W'(DEPTH));
  assign o_count = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // One push in every 2**FOLLOW_W is followed until it leaves. The phase register is kept out
  // of reset on purpose, so a proof covers every phase and each simulation run follows a
  // random one.
  localparam int unsigned FOLLOW_W = $clog2(DEPTH + 1);

  logic [FOLLOW_W-1:0] follow_phase_r;
  logic [FOLLOW_W-1:0] push_number_r;
  logic                follow_valid_r;
  logic [   WIDTH-1:0] follow_data_r;
  logic [ COUNT_W-1:0] follow_ahead_r;  // elements in front of the followed one
  logic                follow_start;
  logic                follow_leave;

  assign follow_start = i_push && push_number_r == follow_phase_r;
  assign follow_leave = follow_valid_r && i_pop && follow_ahead_r == '0;

  always_ff @(posedge i_clk) begin
    follow_phase_r <= follow_phase_r;
    if (!i_rst_n) begin
      push_number_r  <= '0;
      follow_valid_r <= 1'b0;
      follow_ahead_r <= '0;
    end else begin
      if (i_push) push_number_r <= push_number_r + 1'b1;
      if (follow_start) begin
        follow_valid_r <= 1'b1;
        follow_data_r  <= i_data;
        follow_ahead_r <= count_r - COUNT_W'(i_pop);
      end else if (follow_leave) begin
        follow_valid_r <= 1'b0;
      end else if (follow_valid_r && i_pop) begin
        follow_ahead_r <= follow_ahead_r - 1'b1;
      end
    end
  end

  // Tail position implied by head and count
  logic [COUNT_W:0] tail_from_head;

  always_comb begin
    tail_from_head = (COUNT_W + 1)'(head_r) + (COUNT_W + 1)'(count_r);
    if (tail_from_head >= (COUNT_W + 1)'(DEPTH)) tail_from_head -= (COUNT_W + 1)'(DEPTH);
  end

  a_no_overflow :
  assert property (@(posedge i_clk) !i_rst_n || !i_push || !o_full || i_pop);
  a_no_underflow :
  assert property (@(posedge i_clk) !i_rst_n || !i_pop || !o_empty);
  a_count_range :
  assert property (@(posedge i_clk) !i_rst_n || 32'(count_r) <= DEPTH);
  a_pointers :
  assert property (@(posedge i_clk) !i_rst_n || (COUNT_W + 1)'(tail_r) == tail_from_head);
  a_follow_kept :
  assert property (@(posedge i_clk) !i_rst_n || !follow_valid_r || follow_ahead_r < count_r);
  a_follow_one :
  assert property (@(posedge i_clk) !i_rst_n || !follow_start || !follow_valid_r || follow_leave);
  a_data_order :
  assert property (@(posedge i_clk)
    !i_rst_n || !follow_valid_r || follow_ahead_r != '0 || o_data == follow_data_r);
`endif

endmodule
