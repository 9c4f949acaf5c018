// AXI4 slave front end, write data buffer and pass issue.
module cml_req_in
  import cml_pkg::*;
#(
    parameter int unsigned IDS = 1 << ID_W  // pending-miss bits of the issue stage
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // AXI4 SLAVE AW
    input  logic                 i_s_awvalid,
    output logic                 o_s_awready,
    input  axi_id_t              i_s_awid,
    input  logic    [ADDR_W-1:0] i_s_awaddr,
    input  logic    [ LEN_W-1:0] i_s_awlen,
    input  logic    [       2:0] i_s_awsize,
    input  logic    [       1:0] i_s_awburst,

    // AXI4 SLAVE W
    input  logic                  i_s_wvalid,
    output logic                  o_s_wready,
    input  logic [AXI_DATA_W-1:0] i_s_wdata,
    input  logic [    STRB_W-1:0] i_s_wstrb,
    input  logic                  i_s_wlast,

    // AXI4 SLAVE B
    output logic          o_s_bvalid,
    input  logic          i_s_bready,
    output axi_id_t       o_s_bid,
    output logic    [1:0] o_s_bresp,

    // AXI4 SLAVE AR
    input  logic                 i_s_arvalid,
    output logic                 o_s_arready,
    input  axi_id_t              i_s_arid,
    input  logic    [ADDR_W-1:0] i_s_araddr,
    input  logic    [ LEN_W-1:0] i_s_arlen,
    input  logic    [       2:0] i_s_arsize,
    input  logic    [       1:0] i_s_arburst,

    // PASS ISSUE
    input  logic  i_slot_free,
    output logic  o_pass_valid,
    output pass_t o_pass,

    // HOLDS
    input  logic       [BUSY_SLOTS-1:0] i_busy_valid,
    input  set_t       [BUSY_SLOTS-1:0] i_busy_set,
    input  logic                        i_stream_valid,
    input  set_t                        i_stream_set,
    output line_addr_t                  o_mshr_check_line,
    input  logic                        i_mshr_merge_full,
    input  logic                        i_mshr_set_full,
    input  logic                        i_rd_miss_valid,
    input  axi_id_t                     i_rd_miss_id,
    input  logic                        i_id_release_valid,
    input  axi_id_t                     i_id_release_id,

    // CREDITS
    input logic [MSHR_W:0] i_mshr_free,
    input logic [ WBQ_W:0] i_wbq_free,
    input logic [ OPQ_W:0] i_opq_free,

    // B FROM THE W STAGE
    input logic          i_b_valid,
    input axi_id_t       i_b_id,
    input logic    [1:0] i_b_resp,

    // WDB READ PORT
    input  wdb_idx_t                   i_wdb_rd_idx,
    output logic     [LINE_DATA_W-1:0] o_wdb_rd_data,
    output logic     [ LINE_BYTES-1:0] o_wdb_rd_mask,
    input  logic                       i_wdb_release_valid,
    input  wdb_idx_t                   i_wdb_release_idx,

    // MAINTENANCE STEPS
    input  logic       i_maint_valid,
    input  maint_req_t i_maint,
    output logic       o_maint_accept
);

  typedef struct packed {
    logic       error;
    line_addr_t line;
    axi_id_t    id;
    burst_t     burst;
  } queued_req_t;

  localparam int unsigned BQ_COUNT_W = $clog2(BQ_DEPTH + 1);

  // Only 32-byte beats in bursts of one or two that stay inside one line are served. A WRAP
  // burst must start on a beat boundary and an INCR pair must start in the lower half.
  function automatic queued_req_t check_request(input axi_id_t id, input logic [ADDR_W-1:0] addr,
                                                input logic [LEN_W-1:0] len, input logic [2:0] size,
                                                input logic [1:0] burst);
    queued_req_t request;
    logic        incr_ok;
    logic        wrap_ok;
    incr_ok                  = burst == BURST_INCR && (len == '0 || (len == LEN_W'(1) && !addr[5]));
    wrap_ok                  = burst == BURST_WRAP && len == LEN_W'(1) && addr[4:0] == '0;
    request.error            = !(size == AXI_SIZE_32B && (incr_ok || wrap_ok));
    request.line             = addr[ADDR_W-1:OFFSET_W];
    request.id               = id;
    request.burst.first_beat = addr[5];
    request.burst.two_beats  = len == LEN_W'(1);
    request.burst.len        = len;
    return request;
  endfunction

  // AR QUEUE
  // The head sits in its own register in front of a FIFO, so the issue stage can pick the
  // entry behind it in the cycle that the head leaves.
  localparam int unsigned ARQ_COUNT_W = $clog2(ARQ_DEPTH + 1);
  localparam int unsigned ARQ_REST_W = $clog2(ARQ_DEPTH);

  queued_req_t                   ar_request;
  queued_req_t                   ar_head_r;
  logic                          ar_valid_r;  // head register holds a request
  queued_req_t                   ar_next;
  logic                          ar_rest_empty;
  logic                          ar_rest_full;
  logic                          ar_rest_push;
  logic                          ar_rest_pop;
  logic        [ ARQ_REST_W-1:0] ar_rest_count;
  logic                          ar_head_load;
  logic                          ar_full;
  logic                          ar_pop;
  logic                          ar_push;
  pass_t                         ar_pass;
  pass_t                         ar_next_pass;
  logic        [ARQ_COUNT_W-1:0] ar_count;

  assign ar_request   = check_request(i_s_arid, i_s_araddr, i_s_arlen, i_s_arsize, i_s_arburst);
  assign ar_count     = ARQ_COUNT_W'(ar_valid_r) + ARQ_COUNT_W'(ar_rest_count);
  assign ar_full      = 32'(ar_count) == ARQ_DEPTH;
  assign o_s_arready  = i_rst_n && i_init_done && !ar_full;
  assign ar_push      = i_s_arvalid && o_s_arready;
  assign ar_head_load = !ar_valid_r || ar_pop;
  assign ar_rest_pop  = ar_head_load && !ar_rest_empty;
  assign ar_rest_push = ar_push && !(ar_head_load && ar_rest_empty);

  cml_fifo #(
      .WIDTH($bits(queued_req_t)),
      .DEPTH(ARQ_DEPTH - 1)
  ) u_ar_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ar_rest_push),
      .i_data (ar_request),
      .i_pop  (ar_rest_pop),
      .o_data (ar_next),
      .o_empty(ar_rest_empty),
      .o_full (ar_rest_full),
      .o_count(ar_rest_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ar_valid_r <= 1'b0;
    else if (ar_head_load) ar_valid_r <= !ar_rest_empty || ar_push;
  end

  always_ff @(posedge i_clk) begin
    if (ar_head_load) ar_head_r <= ar_rest_empty ? ar_request : ar_next;
  end

  function automatic pass_t read_pass(input queued_req_t request);
    pass_t pass;
    pass       = '0;
    pass.kind  = request.error ? PASS_READ_ERR : PASS_READ;
    pass.line  = request.line;
    pass.id    = request.id;
    pass.burst = request.burst;
    return pass;
  endfunction

  assign ar_pass      = read_pass(ar_head_r);
  assign ar_next_pass = read_pass(ar_next);

  // AW QUEUE
  // Built like the AR queue, so the write behind the head can be picked as the head leaves.
  localparam int unsigned AWQ_COUNT_W = $clog2(AWQ_DEPTH + 1);
  localparam int unsigned AWQ_REST_W = $clog2(AWQ_DEPTH);

  queued_req_t                   aw_request;
  queued_req_t                   aw_head_r;
  logic                          aw_head_valid_r;
  queued_req_t                   aw_next;
  logic                          aw_rest_empty;
  logic                          aw_rest_full;
  logic                          aw_rest_push;
  logic                          aw_rest_pop;
  logic        [ AWQ_REST_W-1:0] aw_rest_count;
  logic                          aw_head_load;
  logic                          aw_full;
  logic                          aw_pop;
  logic                          aw_push;
  logic                          aw_valid;
  logic                          aw_next_valid;
  pass_t                         aw_pass;
  pass_t                         aw_next_pass;
  logic        [AWQ_COUNT_W-1:0] aw_count;

  assign aw_request   = check_request(i_s_awid, i_s_awaddr, i_s_awlen, i_s_awsize, i_s_awburst);
  assign aw_count     = AWQ_COUNT_W'(aw_head_valid_r) + AWQ_COUNT_W'(aw_rest_count);
  assign aw_full      = 32'(aw_count) == AWQ_DEPTH;
  assign o_s_awready  = i_rst_n && i_init_done && !aw_full;
  assign aw_push      = i_s_awvalid && o_s_awready;
  assign aw_head_load = !aw_head_valid_r || aw_pop;
  assign aw_rest_pop  = aw_head_load && !aw_rest_empty;
  assign aw_rest_push = aw_push && !(aw_head_load && aw_rest_empty);

  cml_fifo #(
      .WIDTH($bits(queued_req_t)),
      .DEPTH(AWQ_DEPTH - 1)
  ) u_aw_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_rest_push),
      .i_data (aw_request),
      .i_pop  (aw_rest_pop),
      .o_data (aw_next),
      .o_empty(aw_rest_empty),
      .o_full (aw_rest_full),
      .o_count(aw_rest_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) aw_head_valid_r <= 1'b0;
    else if (aw_head_load) aw_head_valid_r <= !aw_rest_empty || aw_push;
  end

  always_ff @(posedge i_clk) begin
    if (aw_head_load) aw_head_r <= aw_rest_empty ? aw_request : aw_next;
  end

  // WRITE DATA BUFFER
  logic     wdb_head_valid;
  wdb_idx_t wdb_head_idx;
  logic     wdb_head_full_line;
  logic     wdb_next_valid;
  wdb_idx_t wdb_next_idx;
  logic     wdb_next_full_line;

  cml_req_wdb u_wdb (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (i_init_done),
      .i_s_wvalid       (i_s_wvalid),
      .o_s_wready       (o_s_wready),
      .i_s_wdata        (i_s_wdata),
      .i_s_wstrb        (i_s_wstrb),
      .i_s_wlast        (i_s_wlast),
      .o_head_valid     (wdb_head_valid),
      .o_head_idx       (wdb_head_idx),
      .o_head_full_line (wdb_head_full_line),
      .i_head_pop       (aw_pop),
      .i_head_first_beat(aw_head_r.burst.first_beat),
      .i_head_discard   (aw_head_r.error),
      .o_next_valid     (wdb_next_valid),
      .o_next_idx       (wdb_next_idx),
      .o_next_full_line (wdb_next_full_line),
      .i_rd_idx         (i_wdb_rd_idx),
      .o_rd_data        (o_wdb_rd_data),
      .o_rd_mask        (o_wdb_rd_mask),
      .i_release_valid  (i_wdb_release_valid),
      .i_release_idx    (i_wdb_release_idx)
  );

  // A write is offered once its AW and the whole of its W burst are in. AW and W bursts pair
  // in order, so the write behind the head takes the burst behind the oldest.
  assign aw_valid      = aw_head_valid_r && wdb_head_valid;
  assign aw_next_valid = !aw_rest_empty && wdb_next_valid;

  function automatic pass_t write_pass(input queued_req_t request, input wdb_idx_t wdb,
                                       input logic full_line);
    pass_t pass;
    pass           = '0;
    pass.kind      = request.error ? PASS_WRITE_ERR : PASS_WRITE;
    pass.line      = request.line;
    pass.id        = request.id;
    pass.burst     = request.burst;
    pass.wdb       = wdb;
    pass.full_line = full_line && !request.error;
    return pass;
  endfunction

  assign aw_pass      = write_pass(aw_head_r, wdb_head_idx, wdb_head_full_line);
  assign aw_next_pass = write_pass(aw_next, wdb_next_idx, wdb_next_full_line);

  // MAINTENANCE STEP REGISTER
  // A step is taken from the sequencer into this register, and the sequencer's next offer
  // stands behind it, so a step can be picked in the cycle the one ahead of it issues. An offer
  // into an empty register is shown to the pick in the same cycle, so a step waits no longer
  // than it did without the register.
  logic       maint_valid_r;
  maint_req_t maint_r;
  logic       maint_pop;
  logic       maint_load;
  logic       maint_head_valid;
  maint_req_t maint_head;

  assign maint_load       = !maint_valid_r || maint_pop;
  assign o_maint_accept   = i_maint_valid && maint_load;
  assign maint_head_valid = maint_valid_r || i_maint_valid;
  assign maint_head       = maint_valid_r ? maint_r : i_maint;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) maint_valid_r <= 1'b0;
    else if (maint_load) maint_valid_r <= i_maint_valid;
  end

  always_ff @(posedge i_clk) begin
    if (o_maint_accept) maint_r <= i_maint;
  end

  // B QUEUE
  logic                  b_empty;
  logic                  b_full;
  logic                  b_pop;
  logic                  write_issue;
  logic                  b_credit;
  logic [BQ_COUNT_W-1:0] b_count;
  logic [BQ_COUNT_W-1:0] b_reserved_r;  // issued writes whose B has not left the port

  cml_fifo #(
      .WIDTH(ID_W + 2),
      .DEPTH(BQ_DEPTH)
  ) u_b_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_b_valid),
      .i_data ({i_b_id, i_b_resp}),
      .i_pop  (b_pop),
      .o_data ({o_s_bid, o_s_bresp}),
      .o_empty(b_empty),
      .o_full (b_full),
      .o_count(b_count)
  );

  assign o_s_bvalid  = i_rst_n && !b_empty;
  assign b_pop       = o_s_bvalid && i_s_bready;
  assign write_issue = o_pass_valid && o_pass.kind inside {PASS_WRITE, PASS_WRITE_ERR};
  assign b_credit    = 32'(b_reserved_r) < BQ_DEPTH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) b_reserved_r <= '0;
    else b_reserved_r <= b_reserved_r + BQ_COUNT_W'(write_issue) - BQ_COUNT_W'(b_pop);
  end

  // ISSUE STAGE
  cml_req_issue #(
      .IDS(IDS)
  ) u_issue (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ar_valid        (ar_valid_r),
      .i_ar_pass         (ar_pass),
      .i_ar_next_valid   (!ar_rest_empty),
      .i_ar_next_pass    (ar_next_pass),
      .o_ar_pop          (ar_pop),
      .i_aw_valid        (aw_valid),
      .i_aw_pass         (aw_pass),
      .i_aw_next_valid   (aw_next_valid),
      .i_aw_next_pass    (aw_next_pass),
      .o_aw_pop          (aw_pop),
      .i_maint_valid     (maint_head_valid),
      .i_maint           (maint_head),
      .i_maint_next_valid(maint_valid_r && i_maint_valid),
      .i_maint_next      (i_maint),
      .o_maint_pop       (maint_pop),
      .i_slot_free       (i_slot_free),
      .o_pass_valid      (o_pass_valid),
      .o_pass            (o_pass),
      .i_busy_valid      (i_busy_valid),
      .i_busy_set        (i_busy_set),
      .i_stream_valid    (i_stream_valid),
      .i_stream_set      (i_stream_set),
      .o_mshr_check_line (o_mshr_check_line),
      .i_mshr_merge_full (i_mshr_merge_full),
      .i_mshr_set_full   (i_mshr_set_full),
      .i_rd_miss_valid   (i_rd_miss_valid),
      .i_rd_miss_id      (i_rd_miss_id),
      .i_id_release_valid(i_id_release_valid),
      .i_id_release_id   (i_id_release_id),
      .i_mshr_free       (i_mshr_free),
      .i_wbq_free        (i_wbq_free),
      .i_opq_free        (i_opq_free),
      .i_b_credit        (b_credit)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned HOLD_W = $clog2(IDS);
  localparam int unsigned OPEN_W = $clog2(BQ_DEPTH + 1);
  localparam int unsigned FOLLOW_W = 4;

  // Request channel history
  logic                           ar_stall_r;
  logic                           aw_stall_r;
  logic                           b_stall_r;
  logic [ID_W+ADDR_W+LEN_W+5-1:0] ar_last_r;
  logic [ID_W+ADDR_W+LEN_W+5-1:0] aw_last_r;
  logic [             ID_W+2-1:0] b_last_r;

  always_ff @(posedge i_clk) begin
    ar_last_r <= {i_s_arid, i_s_araddr, i_s_arlen, i_s_arsize, i_s_arburst};
    aw_last_r <= {i_s_awid, i_s_awaddr, i_s_awlen, i_s_awsize, i_s_awburst};
    b_last_r  <= {o_s_bid, o_s_bresp};
    if (!i_rst_n) begin
      ar_stall_r <= 1'b0;
      aw_stall_r <= 1'b0;
      b_stall_r  <= 1'b0;
    end else begin
      ar_stall_r <= i_s_arvalid && !o_s_arready;
      aw_stall_r <= i_s_awvalid && !o_s_awready;
      b_stall_r  <= o_s_bvalid && !i_s_bready;
    end
  end

  // Writes issued and not yet answered on B, per ID
  logic [   IDS-1:0][OPEN_W-1:0] b_open_r;
  logic                          issue_id_tracked;
  logic [OPEN_W-1:0]             issue_b_open;
  logic [OPEN_W-1:0]             bid_open;

  assign issue_id_tracked = 32'(o_pass.id) < IDS;
  assign issue_b_open     = issue_id_tracked ? b_open_r[o_pass.id[HOLD_W-1:0]] : '0;
  assign bid_open         = (32'(o_s_bid) < IDS) ? b_open_r[o_s_bid[HOLD_W-1:0]] : OPEN_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_open_r <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        b_open_r[id] <= b_open_r[id] + OPEN_W'(write_issue && o_pass.id == axi_id_t'(id))
            - OPEN_W'(b_pop && o_s_bid == axi_id_t'(id));
      end
    end
  end

  // One write in every 2**FOLLOW_W issued is followed until its B leaves, and the B responses
  // of its ID that are ahead of it are counted down. The phase register is kept out of reset on
  // purpose, so a proof covers every phase and each simulation run follows a random one.
  logic    [FOLLOW_W-1:0] follow_phase_r;
  logic    [FOLLOW_W-1:0] write_number_r;
  logic                   follow_start;
  logic                   follow_valid_r;
  axi_id_t                follow_id_r;
  logic    [         1:0] follow_resp_r;
  logic    [  OPEN_W-1:0] follow_ahead_r;
  logic                   follow_id_b;

  assign follow_start = write_issue && issue_id_tracked && write_number_r == follow_phase_r
      && !follow_valid_r;
  assign follow_id_b = follow_valid_r && b_pop && o_s_bid == follow_id_r;

  always_ff @(posedge i_clk) begin
    follow_phase_r <= follow_phase_r;
    if (!i_rst_n) begin
      write_number_r <= '0;
      follow_valid_r <= 1'b0;
      follow_ahead_r <= '0;
    end else begin
      if (write_issue) write_number_r <= write_number_r + 1'b1;
      if (follow_start) begin
        follow_valid_r <= 1'b1;
        follow_id_r    <= o_pass.id;
        follow_resp_r  <= (o_pass.kind == PASS_WRITE_ERR) ? RESP_SLVERR : RESP_OKAY;
        follow_ahead_r <= issue_b_open - OPEN_W'(b_pop && o_s_bid == o_pass.id);
      end else if (follow_id_b) begin
        if (follow_ahead_r == '0) follow_valid_r <= 1'b0;
        else follow_ahead_r <= follow_ahead_r - 1'b1;
      end
    end
  end

  // Port rules
  a_no_ready_in_init :
  assert property (@(posedge i_clk) !(o_s_arready || o_s_awready) || i_rst_n && i_init_done);
  a_ar_hold :
  assert property (@(posedge i_clk)
    !i_rst_n || !ar_stall_r
      || i_s_arvalid && {i_s_arid, i_s_araddr, i_s_arlen, i_s_arsize, i_s_arburst} == ar_last_r);
  a_aw_hold :
  assert property (@(posedge i_clk)
    !i_rst_n || !aw_stall_r
      || i_s_awvalid && {i_s_awid, i_s_awaddr, i_s_awlen, i_s_awsize, i_s_awburst} == aw_last_r);
  a_b_hold :
  assert property (@(posedge i_clk)
    !i_rst_n || !b_stall_r || o_s_bvalid && {o_s_bid, o_s_bresp} == b_last_r);

  // B order per ID
  a_b_for_open_write :
  assert property (@(posedge i_clk) !i_rst_n || !b_pop || bid_open != '0);
  a_b_order :
  assert property (@(posedge i_clk)
    !i_rst_n || !follow_id_b || follow_ahead_r != '0 || o_s_bresp == follow_resp_r);

  // Queues and credits
  a_pass_slot_free :
  assert property (@(posedge i_clk) !i_rst_n || !o_pass_valid || i_slot_free);
  a_b_queue_room :
  assert property (@(posedge i_clk) !i_rst_n || !i_b_valid || !b_full || b_pop);
  a_b_reserved :
  assert property (@(posedge i_clk)
    !i_rst_n || 32'(b_reserved_r) <= BQ_DEPTH && b_count <= b_reserved_r);
  a_b_for_issued_write :
  assert property (@(posedge i_clk) !i_rst_n || !i_b_valid || b_reserved_r > b_count);
  a_queue_counts :
  assert property (@(posedge i_clk)
    !i_rst_n || 32'(ar_count) <= ARQ_DEPTH && 32'(aw_count) <= AWQ_DEPTH);
  a_ar_head_first :
  assert property (@(posedge i_clk) !i_rst_n || ar_valid_r || ar_rest_empty);
  a_ar_rest_room :
  assert property (@(posedge i_clk) !i_rst_n || !ar_rest_push || !ar_rest_full);
  a_ar_pop_head :
  assert property (@(posedge i_clk) !i_rst_n || !ar_pop || ar_valid_r);
  a_aw_head_first :
  assert property (@(posedge i_clk) !i_rst_n || aw_head_valid_r || aw_rest_empty);
  a_aw_rest_room :
  assert property (@(posedge i_clk) !i_rst_n || !aw_rest_push || !aw_rest_full);
  a_aw_pop_head :
  assert property (@(posedge i_clk) !i_rst_n || !aw_pop || aw_valid);
  a_maint_pop_head :
  assert property (@(posedge i_clk) !i_rst_n || !maint_pop || maint_valid_r);
`endif

endmodule
