// Formal harness of the maintenance sequencer with four WBQ entries and a four-step walk.
module cml_csr_maint_formal
  import cml_pkg::*;
#(
    parameter int unsigned WBQ_SIZE   = 4,
    parameter int unsigned WALK_STEPS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // REGISTERS
    input logic       i_setway_go,
    input maint_req_t i_setway,
    input logic       i_cleanall_go,

    // TAG PIPELINE
    input logic          i_maint_accept,
    input logic          i_maint_done_valid,
    input maint_result_t i_maint_result,

    // WRITE-BACK BUFFER
    input logic     i_alloc_valid,  // write-back from request traffic
    input wbq_idx_t i_alloc_idx,
    input logic     i_b_valid,
    input wbq_idx_t i_b_idx,
    input logic     i_b_err
);

  // DEVICE UNDER TEST
  logic                         setway_busy;
  logic                         setway_fail;
  logic                         setway_done;
  logic                         cleanall_busy;
  logic                         cleanall_fail;
  logic                         cleanall_done;
  logic                         maint_valid;
  maint_req_t                   maint;
  logic       [WBQ_ENTRIES-1:0] occupied;
  logic                         b_done_valid_r;
  wbq_idx_t                     b_done_idx_r;
  logic                         b_done_err_r;

  cml_csr_maint #(
      .WBQ_SIZE  (WBQ_SIZE),
      .WALK_STEPS(WALK_STEPS)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_setway_go       (i_setway_go),
      .i_setway          (i_setway),
      .i_cleanall_go     (i_cleanall_go),
      .o_setway_busy     (setway_busy),
      .o_setway_fail     (setway_fail),
      .o_setway_done     (setway_done),
      .o_cleanall_busy   (cleanall_busy),
      .o_cleanall_fail   (cleanall_fail),
      .o_cleanall_done   (cleanall_done),
      .o_maint_valid     (maint_valid),
      .o_maint           (maint),
      .i_maint_accept    (i_maint_accept),
      .i_maint_done_valid(i_maint_done_valid),
      .i_maint_result    (i_maint_result),
      .i_wbq_occupied    (occupied),
      .i_wbq_b_done_valid(b_done_valid_r),
      .i_wbq_b_done_idx  (b_done_idx_r),
      .i_wbq_b_done_err  (b_done_err_r)
  );

  // RESET
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // REGISTER BLOCK
  // A GO is passed on only while both operations are idle, and one register is written per cycle.
  assume property (@(posedge i_clk) !i_rst_n || !(i_setway_go && i_cleanall_go));
  assume property (@(posedge i_clk)
    !i_rst_n || !(i_setway_go || i_cleanall_go) || !(setway_busy || cleanall_busy));

  // TAG PIPELINE
  // An offer is accepted when its pass issues, and results come back in pass order at W, some
  // cycles later. A step that writes back takes a WBQ entry at its W, so no other allocation
  // happens in that cycle.
  logic [2:0] in_flight_r;

  assume property (@(posedge i_clk) !i_rst_n || !i_maint_accept || maint_valid);
  assume property (@(posedge i_clk) !i_rst_n || !i_maint_done_valid || in_flight_r != '0);
  assume property (@(posedge i_clk)
    !i_rst_n || !i_maint_done_valid || !(i_maint_result.retry && i_maint_result.wrote_back));
  assume property (@(posedge i_clk)
    !i_rst_n || !(i_maint_done_valid && i_maint_result.wrote_back && i_alloc_valid));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) in_flight_r <= '0;
    else begin
      in_flight_r <= in_flight_r + 3'(maint_valid && i_maint_accept) - 3'(i_maint_done_valid);
    end
  end

  // WBQ MODEL
  // An entry shows as occupied from the cycle after its allocation, and its B report comes in the
  // cycle its occupied bit drops.
  logic     [WBQ_SIZE-1:0] occupied_r;
  logic                    own_alloc;
  wbq_idx_t                free_idx;
  logic                    free_found;

  assign own_alloc = i_maint_done_valid && i_maint_result.wrote_back;
  assign occupied  = WBQ_ENTRIES'(occupied_r);

  always_comb begin
    free_idx   = '0;
    free_found = 1'b0;
    for (int e = WBQ_SIZE - 1; e >= 0; e--) begin
      if (!occupied_r[e]) begin
        free_idx   = wbq_idx_t'(e);
        free_found = 1'b1;
      end
    end
  end

  assume property (@(posedge i_clk) !i_rst_n || !own_alloc || free_found);
  assume property (@(posedge i_clk)
    !i_rst_n || !i_alloc_valid || (32'(i_alloc_idx) < WBQ_SIZE && !occupied_r[i_alloc_idx]));
  assume property (@(posedge i_clk)
    !i_rst_n || !i_b_valid || (32'(i_b_idx) < WBQ_SIZE && occupied_r[i_b_idx]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupied_r     <= '0;
      b_done_valid_r <= 1'b0;
      b_done_idx_r   <= '0;
      b_done_err_r   <= 1'b0;
    end else begin
      b_done_valid_r <= i_b_valid;
      b_done_idx_r   <= i_b_idx;
      b_done_err_r   <= i_b_err;
      for (int e = 0; e < WBQ_SIZE; e++) begin
        if (i_b_valid && i_b_idx == wbq_idx_t'(e)) occupied_r[e] <= 1'b0;
        if (own_alloc && free_idx == wbq_idx_t'(e)) occupied_r[e] <= 1'b1;
        if (i_alloc_valid && i_alloc_idx == wbq_idx_t'(e)) occupied_r[e] <= 1'b1;
      end
    end
  end

  // REACHABILITY
  logic retried_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || u_dut.start) retried_r <= 1'b0;
    else if (i_maint_done_valid && i_maint_result.retry) retried_r <= 1'b1;
  end

  c_setway_done :
  cover property (@(posedge i_clk) i_rst_n && setway_done && u_dut.wait_b_r != '0);
  c_setway_fail :
  cover property (@(posedge i_clk) i_rst_n && setway_done && u_dut.b_error);
  c_cleanall_done :
  cover property (@(posedge i_clk) i_rst_n && cleanall_done && retried_r);
  c_cleanall_fail :
  cover property (@(posedge i_clk) i_rst_n && u_dut.done_r && cleanall_fail && !setway_fail);
  c_own_error_early :
  cover property (@(posedge i_clk) i_rst_n && u_dut.b_error && u_dut.wait_b_r == '0);
  c_queues_full :
  cover property (@(posedge i_clk) i_rst_n && u_dut.step_count == 3'd2 && u_dut.retry_count == 3'd2);

endmodule
