// AXI4 master of one controller port for the gate-level test, with its response checks.
module cml_mc_netlist_axi #(
    parameter real SKEW = 0.5,  // outputs change this long after the rising edge
    parameter int PORT = 0,
    parameter int RREADY_GAP = 7,  // RREADY is low one cycle in this many
    parameter int BREADY_GAP = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic        o_awvalid,
    input  logic        i_awready,
    output logic [ 8:0] o_awid,
    output logic [45:0] o_awaddr,
    output logic [ 7:0] o_awlen,
    output logic [ 2:0] o_awsize,
    output logic [ 1:0] o_awburst,

    output logic         o_wvalid,
    input  logic         i_wready,
    output logic [255:0] o_wdata,
    output logic [ 31:0] o_wstrb,
    output logic         o_wlast,
    output logic [  3:0] o_wuser,

    input  logic       i_bvalid,
    output logic       o_bready,
    input  logic [8:0] i_bid,
    input  logic [1:0] i_bresp,

    output logic        o_arvalid,
    input  logic        i_arready,
    output logic [ 8:0] o_arid,
    output logic [45:0] o_araddr,
    output logic [ 7:0] o_arlen,
    output logic [ 2:0] o_arsize,
    output logic [ 1:0] o_arburst,

    input  logic         i_rvalid,
    output logic         o_rready,
    input  logic [  8:0] i_rid,
    input  logic [255:0] i_rdata,
    input  logic [  1:0] i_rresp,
    input  logic         i_rlast,
    input  logic [  3:0] i_ruser
);

  // QUEUES
  // {id, addr, len, size, burst}
  logic [ 67:0] aw_queue           [$];
  logic [ 67:0] ar_queue           [$];
  // {data, strb, last}
  logic [288:0] w_queue            [$];
  // {id, resp}
  logic [ 10:0] b_expect           [$];
  // {id, resp, last, data}
  logic [267:0] r_expect           [$];

  logic         ar_fire;
  logic         aw_fire;
  logic         w_fire;
  int           cycle;
  logic         in_burst;
  logic [  8:0] burst_id;

  int           error_count;
  int           r_beats;
  int           b_responses;

  function automatic void fail(input string message);
    if (error_count < 20) $display("ERROR port %0d cycle %0d: %s", PORT, cycle, message);
    error_count++;
  endfunction

  // Icarus 13 returns 1 from $isunknown on any concatenation, so unknown bits
  // are found by reduction instead.
  function automatic logic has_x(input logic [255:0] value);
    return (^value) === 1'bx;
  endfunction

  // REQUESTS
  // The expected response goes in with the request.
  task automatic write(input logic [8:0] id, input logic [45:0] addr, input logic [7:0] len,
                       input logic [2:0] size, input logic [1:0] burst,
                       input logic [255:0] data0, input logic [255:0] data1,
                       input logic [1:0] resp);
    aw_queue.push_back({id, addr, len, size, burst});
    w_queue.push_back({data0, 32'hffff_ffff, len == 0});
    if (len == 1) w_queue.push_back({data1, 32'hffff_ffff, 1'b1});
    b_expect.push_back({id, resp});
  endtask

  task automatic read(input logic [8:0] id, input logic [45:0] addr, input logic [7:0] len,
                      input logic [2:0] size, input logic [1:0] burst,
                      input logic [255:0] data0, input logic [255:0] data1,
                      input logic [1:0] resp);
    ar_queue.push_back({id, addr, len, size, burst});
    r_expect.push_back({id, resp, len == 0, data0});
    if (len == 1) r_expect.push_back({id, resp, 1'b1, data1});
  endtask

  function automatic logic idle();
    return ar_queue.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0 &&
        b_expect.size() == 0 && r_expect.size() == 0;
  endfunction

  function automatic int outstanding();
    return b_expect.size() + r_expect.size();
  endfunction

  // DRIVE
  always @(posedge i_clk) begin
    logic [ 67:0] request;
    logic [288:0] beat;
    #(SKEW);
    cycle = cycle + 1;

    if (ar_fire) void'(ar_queue.pop_front());
    o_arvalid = i_rst_n && ar_queue.size() != 0;
    if (o_arvalid) begin
      request = ar_queue[0];
      {o_arid, o_araddr, o_arlen, o_arsize, o_arburst} = request;
    end

    if (aw_fire) void'(aw_queue.pop_front());
    o_awvalid = i_rst_n && aw_queue.size() != 0;
    if (o_awvalid) begin
      request = aw_queue[0];
      {o_awid, o_awaddr, o_awlen, o_awsize, o_awburst} = request;
    end

    if (w_fire) void'(w_queue.pop_front());
    o_wvalid = i_rst_n && w_queue.size() != 0;
    if (o_wvalid) begin
      beat = w_queue[0];
      {o_wdata, o_wstrb, o_wlast} = beat;
    end

    // Regular gaps on the response channels
    o_rready = i_rst_n && (cycle % RREADY_GAP != 3);
    o_bready = i_rst_n && (cycle % BREADY_GAP != 2);
  end

  // CHECK
  always @(negedge i_clk) begin
    logic [267:0] expected;
    logic [ 10:0] response;
    int           found;

    ar_fire = i_rst_n && o_arvalid && i_arready === 1'b1;
    aw_fire = i_rst_n && o_awvalid && i_awready === 1'b1;
    w_fire  = i_rst_n && o_wvalid && i_wready === 1'b1;

    // B in AW order
    if (i_rst_n && i_bvalid === 1'b1 && has_x({i_bid, i_bresp})) fail("unknown B payload");
    if (i_rst_n && i_bvalid === 1'b1 && o_bready) begin
      if (b_expect.size() == 0) begin
        fail($sformatf("B ID %h with no write outstanding", i_bid));
      end else begin
        response = b_expect.pop_front();
        if (i_bid !== response[10:2] || i_bresp !== response[1:0])
          fail($sformatf("B ID %h resp %b, expected ID %h resp %b", i_bid, i_bresp,
                         response[10:2], response[1:0]));
        b_responses++;
      end
    end

    // R bursts never interleave, and each answers the oldest read of its ID
    if (i_rst_n && i_rvalid === 1'b1 && has_x({i_rid, i_rresp, i_rlast, i_ruser}))
      fail("unknown R control payload");
    if (i_rst_n && i_rvalid === 1'b1 && o_rready) begin
      if (in_burst && i_rid !== burst_id)
        fail($sformatf("R ID %h inside the burst of ID %h", i_rid, burst_id));
      found = -1;
      for (int i = r_expect.size() - 1; i >= 0; i--) begin
        expected = r_expect[i];
        if (expected[267:259] === i_rid) found = i;
      end
      if (found < 0) begin
        fail($sformatf("R with unexpected ID %h", i_rid));
      end else begin
        expected = r_expect[found];
        if (i_rresp !== expected[258:257] || i_rlast !== expected[256] || i_ruser !== 4'h0)
          fail($sformatf("R ID %h resp %b last %b user %h, expected resp %b last %b user 0",
                         i_rid, i_rresp, i_rlast, i_ruser, expected[258:257], expected[256]));
        if (i_rdata !== expected[255:0])
          fail($sformatf("R ID %h data\n  seen     %h\n  expected %h", i_rid, i_rdata,
                         expected[255:0]));
        r_expect.delete(found);
        r_beats++;
      end
      in_burst = i_rlast !== 1'b1;
      burst_id = i_rid;
    end
  end

  initial begin
    cycle = 0;
    error_count = 0;
    r_beats = 0;
    b_responses = 0;
    in_burst = 1'b0;
    burst_id = '0;
    ar_fire = 1'b0;
    aw_fire = 1'b0;
    w_fire = 1'b0;
    o_awvalid = 1'b0;
    o_wvalid = 1'b0;
    o_arvalid = 1'b0;
    o_rready = 1'b0;
    o_bready = 1'b0;
    {o_awid, o_awaddr, o_awlen, o_awsize, o_awburst} = '0;
    {o_arid, o_araddr, o_arlen, o_arsize, o_arburst} = '0;
    {o_wdata, o_wstrb, o_wlast} = '0;
    o_wuser = '0;
  end

endmodule
