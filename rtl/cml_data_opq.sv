// In-order data-op queue with three push ports and one pop per cycle.
module cml_data_opq
  import cml_pkg::*;
#(
    parameter int unsigned PUSH_PORTS = 3
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic     [PUSH_PORTS-1:0] i_push_valid,
    input  data_op_t [PUSH_PORTS-1:0] i_push_op,
    input  logic                      i_pop,
    output logic                      o_head_valid,
    output data_op_t                  o_head,
    output logic     [       OPQ_W:0] o_free
);

  data_op_t             storage    [ OPQ_DEPTH];
  logic     [OPQ_W-1:0] head_r;
  logic     [OPQ_W-1:0] tail_r;
  logic     [  OPQ_W:0] free_r;
  logic     [OPQ_W-1:0] slot       [PUSH_PORTS];
  logic     [  OPQ_W:0] push_count;

  // PUSH SLOTS
  // Valid ports fill consecutive slots from the tail, port 0 first.
  always_comb begin
    push_count = '0;
    for (int unsigned p = 0; p < PUSH_PORTS; p++) begin
      slot[p]    = tail_r + push_count[OPQ_W-1:0];
      push_count = push_count + (OPQ_W + 1)'(i_push_valid[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < PUSH_PORTS; p++) begin
      if (i_push_valid[p]) storage[slot[p]] <= i_push_op[p];
    end
  end

  // POINTERS AND FREE COUNT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      free_r <= (OPQ_W + 1)'(OPQ_DEPTH);
    end else begin
      if (i_pop) head_r <= head_r + 1'b1;
      tail_r <= tail_r + push_count[OPQ_W-1:0];
      free_r <= free_r - push_count + (OPQ_W + 1)'(i_pop);
    end
  end

  assign o_head_valid = (free_r != (OPQ_W + 1)'(OPQ_DEPTH));
  assign o_head       = storage[head_r];
  assign o_free       = free_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial assert (OPQ_DEPTH == (1 << OPQ_W));

  // Pushes are limited by the free count of the previous cycle, never by this cycle's pop.
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_count <= free_r);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid);
  a_free_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r <= (OPQ_W + 1)'(OPQ_DEPTH));
`endif

endmodule
