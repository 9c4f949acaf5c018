// Formal harness of the AXI4 slave front end, with the write data buffer cut out.
module cml_req_in_formal
  import cml_pkg::*;
#(
    parameter  int unsigned IDS        = 4,
    localparam int unsigned ID_INDEX_W = $clog2(IDS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // AXI4 SLAVE
    input logic                  i_arvalid,
    input logic [ID_INDEX_W-1:0] i_arid,
    input logic [           3:0] i_araddr,     // upper half, set, two tag bits
    input logic [           1:0] i_arlen,
    input logic                  i_arsize_ok,
    input logic [           1:0] i_arburst,
    input logic                  i_awvalid,
    input logic [ID_INDEX_W-1:0] i_awid,
    input logic [           3:0] i_awaddr,
    input logic [           1:0] i_awlen,
    input logic                  i_awsize_ok,
    input logic [           1:0] i_awburst,
    input logic                  i_bready,

    // TAG PIPELINE AND UNITS
    input logic                  i_slot_open,
    input logic [BUSY_SLOTS-1:0] i_busy_valid,
    input logic [BUSY_SLOTS-1:0] i_busy_set,
    input logic                  i_stream_valid,
    input logic                  i_stream_set,
    input logic                  i_merge_full,
    input logic                  i_set_full,
    input logic                  i_miss,
    input logic                  i_release,
    input logic [ID_INDEX_W-1:0] i_release_id,
    input logic [      MSHR_W:0] i_mshr_free,
    input logic [       WBQ_W:0] i_wbq_free,
    input logic [       OPQ_W:0] i_opq_free,
    input logic                  i_b_fire,            // the oldest write in flight reaches W
    input logic                  i_maint_valid,
    input logic                  i_maint_invalidate,
    input logic                  i_maint_set
);

  function automatic logic [ADDR_W-1:0] make_test_address(input logic [3:0] bits);
    logic [ADDR_W-1:0] address;
    address                              = '0;
    address[5]                           = bits[0];
    address[OFFSET_W+INDEX_POS]          = bits[1];
    address[OFFSET_W+INDEX_POS+SET_W+:2] = bits[3:2];
    return address;
  endfunction

  function automatic set_t make_test_set(input logic set);
    set_t value;
    value    = '0;
    value[0] = set;
    return value;
  endfunction

  logic       [     ADDR_W-1:0] araddr;
  logic       [     ADDR_W-1:0] awaddr;
  logic       [      LEN_W-1:0] arlen;
  logic       [      LEN_W-1:0] awlen;
  logic       [            2:0] arsize;
  logic       [            2:0] awsize;
  set_t       [ BUSY_SLOTS-1:0] busy_set;
  maint_req_t                   maint;
  logic                         awready;
  logic                         wready;
  logic                         bvalid;
  axi_id_t                      bid;
  logic       [            1:0] bresp;
  logic                         arready;
  logic                         slot_free;
  logic                         pass_valid;
  pass_t                        pass;
  line_addr_t                   check_line;
  logic                         rd_miss_valid;
  axi_id_t                      rd_miss_id;
  logic                         b_valid;
  logic       [       ID_W+1:0] b_entry;
  logic       [LINE_DATA_W-1:0] wdb_data;
  logic       [ LINE_BYTES-1:0] wdb_mask;
  logic                         maint_accept;

  assign araddr = make_test_address(i_araddr);
  assign awaddr = make_test_address(i_awaddr);
  assign arlen  = LEN_W'(i_arlen);
  assign awlen  = LEN_W'(i_awlen);
  assign arsize = i_arsize_ok ? AXI_SIZE_32B : 3'd6;
  assign awsize = i_awsize_ok ? AXI_SIZE_32B : 3'd6;

  always_comb begin
    maint            = '0;
    maint.invalidate = i_maint_invalidate;
    maint.set        = make_test_set(i_maint_set);
    for (int slot = 0; slot < BUSY_SLOTS; slot++) busy_set[slot] = make_test_set(i_busy_set[slot]);
  end

  cml_req_in #(
      .IDS(IDS)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_init_done        (i_init_done),
      .i_s_awvalid        (i_awvalid),
      .o_s_awready        (awready),
      .i_s_awid           (axi_id_t'(i_awid)),
      .i_s_awaddr         (awaddr),
      .i_s_awlen          (awlen),
      .i_s_awsize         (awsize),
      .i_s_awburst        (i_awburst),
      .i_s_wvalid         (1'b0),
      .o_s_wready         (wready),
      .i_s_wdata          ('0),
      .i_s_wstrb          ('0),
      .i_s_wlast          (1'b0),
      .o_s_bvalid         (bvalid),
      .i_s_bready         (i_bready),
      .o_s_bid            (bid),
      .o_s_bresp          (bresp),
      .i_s_arvalid        (i_arvalid),
      .o_s_arready        (arready),
      .i_s_arid           (axi_id_t'(i_arid)),
      .i_s_araddr         (araddr),
      .i_s_arlen          (arlen),
      .i_s_arsize         (arsize),
      .i_s_arburst        (i_arburst),
      .i_slot_free        (slot_free),
      .o_pass_valid       (pass_valid),
      .o_pass             (pass),
      .i_busy_valid       (i_busy_valid),
      .i_busy_set         (busy_set),
      .i_stream_valid     (i_stream_valid),
      .i_stream_set       (make_test_set(i_stream_set)),
      .o_mshr_check_line  (check_line),
      .i_mshr_merge_full  (i_merge_full),
      .i_mshr_set_full    (i_set_full),
      .i_rd_miss_valid    (rd_miss_valid),
      .i_rd_miss_id       (rd_miss_id),
      .i_id_release_valid (i_release),
      .i_id_release_id    (axi_id_t'(i_release_id)),
      .i_mshr_free        (i_mshr_free),
      .i_wbq_free         (i_wbq_free),
      .i_opq_free         (i_opq_free),
      .i_b_valid          (b_valid),
      .i_b_id             (b_entry[ID_W+1:2]),
      .i_b_resp           (b_entry[1:0]),
      .i_wdb_rd_idx       ('0),
      .o_wdb_rd_data      (wdb_data),
      .o_wdb_rd_mask      (wdb_mask),
      .i_wdb_release_valid(1'b0),
      .i_wdb_release_idx  ('0),
      .i_maint_valid      (i_maint_valid),
      .i_maint            (maint),
      .o_maint_accept     (maint_accept)
  );

  // RESET AND INITIALIZATION
  logic started_r = 1'b0;
  logic init_done_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) init_done_r <= 1'b0;
    else init_done_r <= i_init_done;
  end

  assume property (@(posedge i_clk) started_r || !i_rst_n);
  assume property (@(posedge i_clk) !i_rst_n || !init_done_r || i_init_done);

  // AXI4 MASTER
  // A request keeps its fields until it is taken.
  logic                        ar_stall_r;
  logic                        aw_stall_r;
  logic                        maint_stall_r;
  logic       [ID_INDEX_W+8:0] ar_last_r;
  logic       [ID_INDEX_W+8:0] aw_last_r;
  maint_req_t                  maint_last_r;

  always_ff @(posedge i_clk) begin
    ar_last_r    <= {i_arid, i_araddr, i_arlen, i_arsize_ok, i_arburst};
    aw_last_r    <= {i_awid, i_awaddr, i_awlen, i_awsize_ok, i_awburst};
    maint_last_r <= maint;
    if (!i_rst_n) begin
      ar_stall_r    <= 1'b0;
      aw_stall_r    <= 1'b0;
      maint_stall_r <= 1'b0;
    end else begin
      ar_stall_r    <= i_arvalid && !arready;
      aw_stall_r    <= i_awvalid && !awready;
      maint_stall_r <= i_maint_valid && !maint_accept;
    end
  end

  assume property (@(posedge i_clk)
    !i_rst_n || !ar_stall_r
      || i_arvalid && {i_arid, i_araddr, i_arlen, i_arsize_ok, i_arburst} == ar_last_r);
  assume property (@(posedge i_clk)
    !i_rst_n || !aw_stall_r
      || i_awvalid && {i_awid, i_awaddr, i_awlen, i_awsize_ok, i_awburst} == aw_last_r);

  // MAINTENANCE SEQUENCER
  // A step is offered until the front end takes it.
  assume property (@(posedge i_clk)
    !i_rst_n || !maint_stall_r || i_maint_valid && maint == maint_last_r);

  // WRITE DATA BUFFER
  // The buffer is a black box here, and its outputs are held to what the AW queue relies on.
  // Its own assertions (a_order_head_first, a_order_rest_room and the rest) are checked in
  // simulation only.
  logic     wdb_head_kept_r;
  wdb_idx_t wdb_head_idx_r;
  logic     wdb_head_full_r;
  logic     wdb_next_kept_r;
  wdb_idx_t wdb_next_idx_r;
  logic     wdb_next_full_r;

  always_ff @(posedge i_clk) begin
    wdb_head_idx_r  <= u_dut.aw_pop ? u_dut.wdb_next_idx : u_dut.wdb_head_idx;
    wdb_head_full_r <= u_dut.aw_pop ? u_dut.wdb_next_full_line : u_dut.wdb_head_full_line;
    wdb_next_idx_r  <= u_dut.wdb_next_idx;
    wdb_next_full_r <= u_dut.wdb_next_full_line;
    if (!i_rst_n) begin
      wdb_head_kept_r <= 1'b0;
      wdb_next_kept_r <= 1'b0;
    end else begin
      wdb_head_kept_r <= u_dut.aw_pop ? u_dut.wdb_next_valid : u_dut.wdb_head_valid;
      wdb_next_kept_r <= u_dut.wdb_next_valid && !u_dut.aw_pop;
    end
  end

  // W opens only after initialization, so no burst is complete before the cycle after it.
  assume property (@(posedge i_clk)
    !i_rst_n || init_done_r || !u_dut.wdb_head_valid && !u_dut.wdb_next_valid);

  // The oldest burst and the one behind it hold until a pop, and a pop moves the second up.
  assume property (@(posedge i_clk)
    !i_rst_n || !wdb_head_kept_r || u_dut.wdb_head_valid && u_dut.wdb_head_idx == wdb_head_idx_r
      && u_dut.wdb_head_full_line == wdb_head_full_r);
  assume property (@(posedge i_clk)
    !i_rst_n || !wdb_next_kept_r || u_dut.wdb_next_valid && u_dut.wdb_next_idx == wdb_next_idx_r
      && u_dut.wdb_next_full_line == wdb_next_full_r);

  // Bursts complete in arrival order and sit in different entries.
  assume property (@(posedge i_clk)
    !i_rst_n || !u_dut.wdb_next_valid
      || u_dut.wdb_head_valid && u_dut.wdb_head_idx != u_dut.wdb_next_idx);

  // TAG PIPELINE
  // Slots open in even cycles of the issue stage's own phase. A read can miss at T1, the cycle
  // after its issue, and its ID is released later by its MSHR. Writes in flight get their B in
  // pass order, and two writes in flight close the slot.
  logic    t1_read_r;
  axi_id_t t1_id_r;
  logic    flight_empty;
  logic    flight_full;
  logic    write_issue;

  assign write_issue   = pass_valid && pass.kind inside {PASS_WRITE, PASS_WRITE_ERR};
  assign b_valid       = i_b_fire && !flight_empty;
  assign slot_free     = !u_dut.u_issue.odd_r && i_slot_open && (!flight_full || b_valid);
  assign rd_miss_valid = t1_read_r && i_miss;
  assign rd_miss_id    = t1_id_r;

  cml_fifo #(
      .WIDTH(ID_W + 2),
      .DEPTH(BUSY_SLOTS)
  ) u_flight (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (write_issue),
      .i_data ({pass.id, (pass.kind == PASS_WRITE_ERR) ? RESP_SLVERR : RESP_OKAY}),
      .i_pop  (b_valid),
      .o_data (b_entry),
      .o_empty(flight_empty),
      .o_full (flight_full),
      .o_count()
  );

  always_ff @(posedge i_clk) begin
    t1_id_r <= pass.id;
    if (!i_rst_n) t1_read_r <= 1'b0;
    else t1_read_r <= pass_valid && pass.kind inside {PASS_READ, PASS_READ_ERR};
  end

  assume property (@(posedge i_clk)
    !i_rst_n || !i_release || u_dut.u_issue.pending_r[i_release_id]);

  // REACHABILITY
  logic write_issue_r;
  logic write_issue_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_issue_r      <= 1'b0;
      write_issue_last_r <= 1'b0;
    end else begin
      write_issue_r      <= write_issue;
      write_issue_last_r <= write_issue_r;
    end
  end

  c_b_behind_two :
  cover property (@(posedge i_clk) i_rst_n && u_dut.follow_start && u_dut.issue_b_open == 2);
  c_b_error_in_order :
  cover property (@(posedge i_clk)
    i_rst_n && u_dut.follow_id_b && u_dut.follow_ahead_r == '0 && bresp == RESP_SLVERR
      && u_dut.b_count > 1);
  c_b_queue_full :
  cover property (@(posedge i_clk) i_rst_n && u_dut.b_full && !i_bready);
  c_read_diverted :
  cover property (@(posedge i_clk) i_rst_n && u_dut.u_issue.divert);
  c_read_from_wait :
  cover property (@(posedge i_clk) i_rst_n && u_dut.u_issue.wait_remove);
  c_ar_queue_full :
  cover property (@(posedge i_clk) i_rst_n && i_arvalid && !arready);
  c_aw_queue_full :
  cover property (@(posedge i_clk) i_rst_n && i_init_done && i_awvalid && !awready);
  c_aw_next_picked :
  cover property (@(posedge i_clk)
    i_rst_n && u_dut.aw_pop && u_dut.u_issue.cand_load && u_dut.u_issue.pick_source == 2'd2);
  c_write_back_to_back :
  cover property (@(posedge i_clk) i_rst_n && write_issue_last_r && write_issue);
  c_write_discarded :
  cover property (@(posedge i_clk) i_rst_n && u_dut.aw_pop && u_dut.aw_head_r.error);
  c_maint_offer_waits :
  cover property (@(posedge i_clk) i_rst_n && u_dut.maint_valid_r && i_maint_valid && !maint_accept);
  c_maint_next_picked :
  cover property (@(posedge i_clk)
    i_rst_n && u_dut.maint_pop && u_dut.u_issue.cand_load && u_dut.u_issue.pick_source == 2'd3);

endmodule
