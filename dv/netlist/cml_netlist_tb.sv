// Gate-level test of the synthesized layout build, started from unknown state.
`timescale 1ns / 1ps

module cml_netlist_tb;

  // PARAMETERS
  localparam real PERIOD = 2.5;
  localparam real SKEW = 0.5;  // inputs change this long after the rising edge
  localparam int SETS = 256;
  localparam int TAG_LSB = 14;
  localparam int RESET_CYCLES = 8;
  localparam int INIT_CYCLES = SETS + 8;
  localparam int MAX_CYCLES = 3000;
  localparam int LINES = 64;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] INCR = 2'd1;
  localparam logic [1:0] WRAP = 2'd2;

  localparam logic [11:0] ID_ADDR = 12'h000;
  localparam logic [11:0] SWEEP_ADDR = 12'h008;
  localparam logic [11:0] UNMAPPED_ADDR = 12'h00c;
  localparam logic [11:0] IRQ_STATUS_ADDR = 12'h020;
  localparam logic [11:0] ERR_COUNT_ADDR = 12'h03c;
  localparam logic [11:0] HASH_MASK_LO3_ADDR = 12'h058;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  // SLAVE PORT
  logic s_awvalid, s_awlock;
  logic [7:0] s_awid, s_awlen;
  logic [45:0] s_awaddr;
  logic [2:0] s_awsize, s_awprot;
  logic [1:0] s_awburst;
  logic [3:0] s_awcache;
  logic s_wvalid, s_wlast;
  logic [255:0] s_wdata;
  logic [31:0] s_wstrb;
  logic s_bready;
  logic s_arvalid, s_arlock;
  logic [7:0] s_arid, s_arlen;
  logic [45:0] s_araddr;
  logic [2:0] s_arsize, s_arprot;
  logic [1:0] s_arburst;
  logic [3:0] s_arcache;
  logic s_rready;

  wire o_s_awready, o_s_wready, o_s_bvalid, o_s_arready, o_s_rvalid, o_s_rlast;
  wire [7:0] o_s_bid, o_s_rid;
  wire [1:0] o_s_bresp, o_s_rresp;
  wire [255:0] o_s_rdata;

  // MASTER PORT
  wire m_arvalid, m_arready, m_rvalid, m_rready, m_rlast;
  wire m_awvalid, m_awready, m_wvalid, m_wready, m_wlast, m_bvalid, m_bready;
  wire [4:0] m_arid, m_rid, m_awid, m_bid;
  wire [45:0] m_araddr, m_awaddr;
  wire [7:0] m_arlen, m_awlen;
  wire [2:0] m_arsize, m_awsize;
  wire [1:0] m_arburst, m_awburst, m_rresp, m_bresp;
  wire [255:0] m_rdata, m_wdata;
  wire [3:0] m_ruser, m_wuser;
  wire [31:0] m_wstrb;

  // APB AND SIDEBAND
  logic psel, penable, pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  wire  [31:0] o_prdata;
  wire o_pready, o_pslverr, o_hint_valid, o_irq;
  wire [7:0] o_hint_bank;

  // DESIGN
  cml_llc u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_s_awvalid  (s_awvalid),
      .o_s_awready  (o_s_awready),
      .i_s_awid     (s_awid),
      .i_s_awaddr   (s_awaddr),
      .i_s_awlen    (s_awlen),
      .i_s_awsize   (s_awsize),
      .i_s_awburst  (s_awburst),
      .i_s_awlock   (s_awlock),
      .i_s_awcache  (s_awcache),
      .i_s_awprot   (s_awprot),
      .i_s_wvalid   (s_wvalid),
      .o_s_wready   (o_s_wready),
      .i_s_wdata    (s_wdata),
      .i_s_wstrb    (s_wstrb),
      .i_s_wlast    (s_wlast),
      .o_s_bvalid   (o_s_bvalid),
      .i_s_bready   (s_bready),
      .o_s_bid      (o_s_bid),
      .o_s_bresp    (o_s_bresp),
      .i_s_arvalid  (s_arvalid),
      .o_s_arready  (o_s_arready),
      .i_s_arid     (s_arid),
      .i_s_araddr   (s_araddr),
      .i_s_arlen    (s_arlen),
      .i_s_arsize   (s_arsize),
      .i_s_arburst  (s_arburst),
      .i_s_arlock   (s_arlock),
      .i_s_arcache  (s_arcache),
      .i_s_arprot   (s_arprot),
      .o_s_rvalid   (o_s_rvalid),
      .i_s_rready   (s_rready),
      .o_s_rid      (o_s_rid),
      .o_s_rdata    (o_s_rdata),
      .o_s_rresp    (o_s_rresp),
      .o_s_rlast    (o_s_rlast),
      .o_m_arvalid  (m_arvalid),
      .i_m_arready  (m_arready),
      .o_m_arid     (m_arid),
      .o_m_araddr   (m_araddr),
      .o_m_arlen    (m_arlen),
      .o_m_arsize   (m_arsize),
      .o_m_arburst  (m_arburst),
      .i_m_rvalid   (m_rvalid),
      .o_m_rready   (m_rready),
      .i_m_rid      (m_rid),
      .i_m_rdata    (m_rdata),
      .i_m_rresp    (m_rresp),
      .i_m_rlast    (m_rlast),
      .i_m_ruser    (m_ruser),
      .o_m_awvalid  (m_awvalid),
      .i_m_awready  (m_awready),
      .o_m_awid     (m_awid),
      .o_m_awaddr   (m_awaddr),
      .o_m_awlen    (m_awlen),
      .o_m_awsize   (m_awsize),
      .o_m_awburst  (m_awburst),
      .o_m_wvalid   (m_wvalid),
      .i_m_wready   (m_wready),
      .o_m_wdata    (m_wdata),
      .o_m_wstrb    (m_wstrb),
      .o_m_wlast    (m_wlast),
      .o_m_wuser    (m_wuser),
      .i_m_bvalid   (m_bvalid),
      .o_m_bready   (m_bready),
      .i_m_bid      (m_bid),
      .i_m_bresp    (m_bresp),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_hint_valid (o_hint_valid),
      .o_hint_bank  (o_hint_bank),
      .i_peer_valid (2'b00),
      .i_peer_bank  (16'h0000),
      .i_clear_valid(4'b0000),
      .i_clear_bank (24'h000000),
      .o_irq        (o_irq)
  );

  // MEMORY
  cml_netlist_mem #(
      .SKEW(SKEW)
  ) u_memory (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_arvalid(m_arvalid),
      .o_arready(m_arready),
      .i_arid   (m_arid),
      .i_araddr (m_araddr),
      .i_arlen  (m_arlen),
      .i_arsize (m_arsize),
      .i_arburst(m_arburst),
      .o_rvalid (m_rvalid),
      .i_rready (m_rready),
      .o_rid    (m_rid),
      .o_rdata  (m_rdata),
      .o_rresp  (m_rresp),
      .o_rlast  (m_rlast),
      .o_ruser  (m_ruser),
      .i_awvalid(m_awvalid),
      .o_awready(m_awready),
      .i_awid   (m_awid),
      .i_awaddr (m_awaddr),
      .i_awlen  (m_awlen),
      .i_awsize (m_awsize),
      .i_awburst(m_awburst),
      .i_wvalid (m_wvalid),
      .o_wready (m_wready),
      .i_wdata  (m_wdata),
      .i_wstrb  (m_wstrb),
      .i_wlast  (m_wlast),
      .i_wuser  (m_wuser),
      .o_bvalid (m_bvalid),
      .i_bready (m_bready),
      .o_bid    (m_bid),
      .o_bresp  (m_bresp)
  );

  // TEST STATE
  int edges = 0;  // rising edges since time zero
  int cycle = 0;  // 1 in the first cycle with reset released
  int errors = 0;
  int x_errors = 0;
  int hint_count = 0;
  int r_beats = 0;
  int b_responses = 0;

  // {id, addr, len, size, burst}
  logic [66:0] ar_queue[$];
  // {id, addr, len, burst}
  logic [63:0] aw_queue[$];
  // {data, strb, last}
  logic [288:0] w_queue[$];
  // {id, resp}
  logic [9:0] b_expect[$];
  // {id, resp, last, data}
  logic [266:0] r_expect[$];

  logic ar_fire, aw_fire, w_fire;

  // Expected line contents, from the writes of this test over the memory's own pattern
  logic [39:0] shadow_line[LINES];
  logic [511:0] shadow_data[LINES];
  int shadow_count = 0;

  // Icarus 13 returns 1 from $isunknown on any concatenation, so unknown bits
  // are found by reduction instead.
  function automatic logic has_x(input logic [511:0] value);
    return (^value) === 1'bx;
  endfunction

  function automatic void fail(input string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // DATA
  function automatic logic [255:0] make_beat(input int seed);
    logic [31:0] word;
    word = 32'(seed) * 32'h2545f491 + 32'h6b43a9b5;
    for (int i = 0; i < 8; i++) begin
      word = word ^ (word << 13);
      word = word ^ (word >> 17);
      word = word ^ (word << 5);
      make_beat[32*i+:32] = word;
    end
  endfunction

  function automatic logic [45:0] line_addr(input int tag, input int set);
    return (46'(tag) << TAG_LSB) | (46'(set) << 6);
  endfunction

  function automatic int shadow_index(input logic [39:0] line);
    for (int i = 0; i < shadow_count; i++) begin
      if (shadow_line[i] == line) return i;
    end
    if (shadow_count == LINES) $fatal(1, "shadow table full");
    shadow_line[shadow_count] = line;
    shadow_data[shadow_count] = {
      u_memory.initial_beat(line, 1'b1), u_memory.initial_beat(line, 1'b0)
    };
    shadow_count++;
    return shadow_count - 1;
  endfunction

  function automatic logic [255:0] shadow_beat(input logic [39:0] line, input logic half);
    logic [511:0] data;
    data = shadow_data[shadow_index(line)];
    return half ? data[511:256] : data[255:0];
  endfunction

  function automatic void shadow_write(input logic [39:0] line, input logic half,
                                       input logic [255:0] data, input logic [31:0] strb);
    int index;
    logic [511:0] merged;
    index  = shadow_index(line);
    merged = shadow_data[index];
    for (int i = 0; i < 32; i++) begin
      if (strb[i]) merged[256*half+8*i+:8] = data[8*i+:8];
    end
    shadow_data[index] = merged;
  endfunction

  // REQUESTS
  // A request goes into the channel queues at once and its expected response is
  // taken from the shadow at that moment. Reads never overlap writes to their line.
  task automatic write(input logic [7:0] id, input logic [45:0] addr, input logic [7:0] len,
                       input logic [1:0] burst, input logic [255:0] data0, input logic [31:0] strb0,
                       input logic [255:0] data1, input logic [31:0] strb1);
    aw_queue.push_back({id, addr, len, burst});
    w_queue.push_back({data0, strb0, len == 0});
    shadow_write(addr[45:6], addr[5], data0, strb0);
    if (len == 1) begin
      w_queue.push_back({data1, strb1, 1'b1});
      shadow_write(addr[45:6], ~addr[5], data1, strb1);
    end
    b_expect.push_back({id, OKAY});
  endtask

  task automatic write_line(input logic [7:0] id, input logic [45:0] addr, input int seed);
    write(id, addr, 8'd1, INCR, make_beat(seed), '1, make_beat(seed + 1), '1);
  endtask

  task automatic read(input logic [7:0] id, input logic [45:0] addr, input logic [7:0] len,
                      input logic [1:0] burst);
    ar_queue.push_back({id, addr, len, 3'd5, burst});
    for (int i = 0; i <= len; i++) begin
      r_expect.push_back({id, OKAY, i == len, shadow_beat(addr[45:6], addr[5] ^ i[0])});
    end
  endtask

  task automatic read_line(input logic [7:0] id, input logic [45:0] addr);
    read(id, addr, 8'd1, INCR);
  endtask

  task automatic next_cycle;
    @(posedge clk);
    #(SKEW);
  endtask

  task automatic wait_idle;
    while (ar_queue.size() != 0 || aw_queue.size() != 0 || w_queue.size() != 0 ||
           b_expect.size() != 0 || r_expect.size() != 0) begin
      next_cycle();
    end
  endtask

  task automatic apb_read(input logic [11:0] addr, input logic [31:0] expected,
                          input logic expected_error);
    int waits;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    next_cycle();
    penable = 1'b1;
    waits   = 0;
    @(negedge clk);
    while (o_pready !== 1'b1) begin
      waits++;
      @(negedge clk);
    end
    if (o_prdata !== expected || o_pslverr !== expected_error)
      fail($sformatf(
           "APB read %h: data %h error %b, expected %h error %b",
           addr,
           o_prdata,
           o_pslverr,
           expected,
           expected_error
           ));
    if (waits != 0) fail($sformatf("APB read %h took %0d wait cycles", addr, waits));
    next_cycle();
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // SLAVE PORT DRIVERS
  always @(posedge clk) begin
    logic [ 66:0] ar;
    logic [ 63:0] aw;
    logic [288:0] w;
    #(SKEW);

    if (ar_fire) void'(ar_queue.pop_front());
    s_arvalid = ar_queue.size() != 0;
    if (s_arvalid) begin
      ar = ar_queue[0];
      {s_arid, s_araddr, s_arlen, s_arsize, s_arburst} = ar;
    end

    if (aw_fire) void'(aw_queue.pop_front());
    s_awvalid = aw_queue.size() != 0;
    if (s_awvalid) begin
      aw = aw_queue[0];
      {s_awid, s_awaddr, s_awlen, s_awburst} = aw;
    end

    if (w_fire) void'(w_queue.pop_front());
    s_wvalid = w_queue.size() != 0;
    if (s_wvalid) begin
      w = w_queue[0];
      {s_wdata, s_wstrb, s_wlast} = w;
    end

    // Regular gaps on the response channels
    s_rready = rst_n && (edges % 7 != 3);
    s_bready = rst_n && (edges % 5 != 2);
  end

  // RESPONSE CHECKS
  always @(negedge clk) begin
    logic [266:0] beat;
    logic [9:0] response;
    int found;

    ar_fire = rst_n && s_arvalid && o_s_arready;
    aw_fire = rst_n && s_awvalid && o_s_awready;
    w_fire  = rst_n && s_wvalid && o_s_wready;

    if (rst_n && o_s_bvalid && s_bready) begin
      found = -1;
      for (int i = b_expect.size() - 1; i >= 0; i--) begin
        response = b_expect[i];
        if (response[9:2] == o_s_bid) found = i;
      end
      if (found < 0) begin
        fail($sformatf("B with unexpected ID %h", o_s_bid));
      end else begin
        response = b_expect[found];
        if (o_s_bresp !== response[1:0])
          fail($sformatf("B ID %h resp %b, expected %b", o_s_bid, o_s_bresp, response[1:0]));
        b_expect.delete(found);
        b_responses++;
      end
    end

    if (rst_n && o_s_rvalid && s_rready) begin
      found = -1;
      for (int i = r_expect.size() - 1; i >= 0; i--) begin
        beat = r_expect[i];
        if (beat[266:259] == o_s_rid) found = i;
      end
      if (found < 0) begin
        fail($sformatf("R with unexpected ID %h", o_s_rid));
      end else begin
        beat = r_expect[found];
        if (o_s_rresp !== beat[258:257] || o_s_rlast !== beat[256])
          fail($sformatf(
               "R ID %h resp %b last %b, expected resp %b last %b",
               o_s_rid,
               o_s_rresp,
               o_s_rlast,
               beat[258:257],
               beat[256]
               ));
        if (o_s_rdata !== beat[255:0])
          fail($sformatf(
               "R ID %h data\n  seen     %h\n  expected %h", o_s_rid, o_s_rdata, beat[255:0]));
        r_expect.delete(found);
        r_beats++;
      end
    end

    if (rst_n && o_hint_valid === 1'b1) hint_count++;
  end

  // X CHECKS
  // Every valid, ready, hint and interrupt output is known from the first edge
  // in reset on, and low while in reset. Payloads are checked while valid.
  logic [12:0] control;
  assign control = {
    o_s_awready,
    o_s_wready,
    o_s_bvalid,
    o_s_arready,
    o_s_rvalid,
    m_arvalid,
    m_rready,
    m_awvalid,
    m_wvalid,
    m_bready,
    o_pready,
    o_hint_valid,
    o_irq
  };

  function automatic string control_name(input int index);
    case (index)
      0: return "o_irq";
      1: return "o_hint_valid";
      2: return "o_pready";
      3: return "o_m_bready";
      4: return "o_m_wvalid";
      5: return "o_m_awvalid";
      6: return "o_m_rready";
      7: return "o_m_arvalid";
      8: return "o_s_rvalid";
      9: return "o_s_arready";
      10: return "o_s_bvalid";
      11: return "o_s_wready";
      default: return "o_s_awready";
    endcase
  endfunction

  logic [12:0] x_seen = '0;

  function automatic void x_fail(input string name);
    if (x_errors < 20) $display("ERROR cycle %0d: %s is unknown", cycle, name);
    x_errors++;
    errors++;
  endfunction

  // Nothing may set the state before the first edge, or the test proves little.
  initial begin
    #(PERIOD / 4);
    if (!has_x(control)) fail("control outputs known before the first clock edge");
  end

  always @(negedge clk) begin
    if (edges >= 1) begin
      for (int i = 0; i < 13; i++) begin
        if (control[i] !== 1'b0 && control[i] !== 1'b1) begin
          if (!x_seen[i]) x_fail(control_name(i));
          x_seen[i] = 1'b1;
        end else if (!rst_n && control[i] !== 1'b0) begin
          fail($sformatf("%s high in reset", control_name(i)));
        end
      end
      if (o_irq === 1'b1) fail("o_irq high with every interrupt disabled");
      if (o_s_bvalid === 1'b1 && has_x({o_s_bid, o_s_bresp})) x_fail("o_s_bid/o_s_bresp");
      if (o_s_rvalid === 1'b1 && has_x({o_s_rid, o_s_rresp, o_s_rlast}))
        x_fail("o_s_rid/o_s_rresp/o_s_rlast");
      if (m_arvalid === 1'b1 && has_x({m_arid, m_araddr, m_arlen, m_arsize, m_arburst}))
        x_fail("o_m_ar payload");
      if (m_awvalid === 1'b1 && has_x({m_awid, m_awaddr, m_awlen, m_awsize, m_awburst}))
        x_fail("o_m_aw payload");
      if (m_wvalid === 1'b1 && has_x({m_wdata, m_wstrb, m_wlast, m_wuser})) x_fail("o_m_w payload");
      if (o_hint_valid === 1'b1 && has_x(o_hint_bank)) x_fail("o_hint_bank");
      if (psel && penable && o_pready === 1'b1 && has_x({o_prdata, o_pslverr}))
        x_fail("o_prdata/o_pslverr");
    end
  end

  // CYCLE COUNT AND WATCHDOG
  always @(posedge clk) begin
    edges++;
    if (rst_n) cycle++;
    if (cycle > MAX_CYCLES) begin
      $display("ERROR cycle %0d: watchdog, %0d reads and %0d writes outstanding", cycle,
               r_expect.size(), b_expect.size());
      $fatal(1, "cml_netlist_tb FAIL");
    end
  end

  // SEQUENCE
  initial begin
    s_arvalid = 1'b0;
    s_awvalid = 1'b0;
    s_wvalid = 1'b0;
    s_rready = 1'b0;
    s_bready = 1'b0;
    {s_arid, s_araddr, s_arlen, s_arsize, s_arburst} = '0;
    {s_awid, s_awaddr, s_awlen, s_awsize, s_awburst} = '0;
    {s_wdata, s_wstrb, s_wlast} = '0;
    {s_arlock, s_arcache, s_arprot, s_awlock, s_awcache, s_awprot} = '0;
    s_awsize = 3'd5;
    {psel, penable, pwrite, paddr, pwdata} = '0;
    ar_fire = 1'b0;
    aw_fire = 1'b0;
    w_fire = 1'b0;

    // Reset and initialization
    repeat (RESET_CYCLES) @(posedge clk);
    #(SKEW);
    rst_n = 1'b1;
    while (cycle < INIT_CYCLES) next_cycle();
    $display("cycle %0d: initialization bound reached", cycle);

    // Registers with known reset values
    apb_read(ID_ADDR, 32'h4c4c_1008, 1'b0);
    apb_read(SWEEP_ADDR, 32'd16, 1'b0);
    apb_read(HASH_MASK_LO3_ADDR, 32'h0040_4000, 1'b0);
    apb_read(UNMAPPED_ADDR, 32'h0, 1'b1);

    // Full-line write misses fetch nothing
    for (int i = 0; i < 4; i++) write_line(8'(1 + i), line_addr(16'h100 + i, 3 + 17 * i), 10 * i);
    wait_idle();
    if (u_memory.fill_count != 0)
      fail($sformatf("%0d fills for full-line writes", u_memory.fill_count));
    $display("cycle %0d: full-line writes done", cycle);

    // Read hits, in every burst shape
    for (int i = 0; i < 4; i++) read_line(8'(5 + i), line_addr(16'h100 + i, 3 + 17 * i));
    read(8'h09, line_addr(16'h100, 3) | 46'h20, 8'd1, WRAP);
    read(8'h09, line_addr(16'h101, 20) | 46'h24, 8'd0, INCR);
    read(8'h0a, line_addr(16'h102, 37) | 46'h00, 8'd1, WRAP);
    wait_idle();
    if (u_memory.fill_count != 0) fail($sformatf("%0d fills for read hits", u_memory.fill_count));
    $display("cycle %0d: read hits done", cycle);

    // Read misses, two of them on one ID
    for (int i = 0; i < 4; i++)
    read_line(i < 2 ? 8'h0b : 8'(12 + i), line_addr(16'h200 + i, 90 + i));
    wait_idle();
    if (u_memory.fill_count != 4)
      fail($sformatf("%0d fills for four read misses", u_memory.fill_count));
    $display("cycle %0d: read misses done", cycle);

    // Partial writes: a hit on a DIRTY line, a hit on a CLEAN line and a miss
    write(8'h20, line_addr(16'h101, 20) | 46'h20, 8'd0, INCR, make_beat(100), 32'h0000_fff0, '0,
          '0);
    write(8'h21, line_addr(16'h201, 91), 8'd1, INCR, make_beat(101), 32'hf0f0_f0f0, make_beat(102),
          32'h0000_000f);
    write(8'h22, line_addr(16'h300, 120), 8'd0, INCR, make_beat(103), 32'h0000_00ff, '0, '0);
    wait_idle();
    if (u_memory.fill_count != 5)
      fail($sformatf("%0d fills after one partial write miss", u_memory.fill_count));
    read_line(8'h23, line_addr(16'h101, 20));
    read_line(8'h24, line_addr(16'h201, 91));
    read(8'h25, line_addr(16'h300, 120) | 46'h20, 8'd1, WRAP);
    wait_idle();
    $display("cycle %0d: partial writes done", cycle);

    // Eighteen DIRTY lines and a partial write miss in one set force write-backs
    for (int i = 0; i < 18; i++)
    write_line(8'(8'h30 + i % 4), line_addr(16'h400 + i, 42), 200 + 2 * i);
    wait_idle();
    write(8'h34, line_addr(16'h412, 42), 8'd0, INCR, make_beat(300), 32'hff00_0000, '0, '0);
    wait_idle();
    $display("cycle %0d: set conflict writes done, %0d write-backs", cycle,
             u_memory.write_back_count);
    for (int i = 0; i < 19; i++) read_line(8'(8'h40 + i % 3), line_addr(16'h400 + i, 42));
    wait_idle();
    if (u_memory.write_back_count < 3)
      fail($sformatf("%0d write-backs for 19 lines in one set", u_memory.write_back_count));
    $display("cycle %0d: set conflict reads done, %0d write-backs", cycle,
             u_memory.write_back_count);

    // Everything once more
    for (int i = 0; i < 4; i++) read_line(8'h50, line_addr(16'h100 + i, 3 + 17 * i));
    for (int i = 0; i < 4; i++) read_line(8'h51, line_addr(16'h200 + i, 90 + i));
    read_line(8'h52, line_addr(16'h300, 120));
    for (int i = 0; i < 19; i++) read_line(8'h53, line_addr(16'h400 + i, 42));
    wait_idle();

    // Unsupported read
    ar_queue.push_back({8'h60, line_addr(16'h500, 7), 8'd0, 3'd4, INCR});
    r_expect.push_back({8'h60, SLVERR, 1'b1, 256'h0});
    wait_idle();

    // Let the last write-backs finish
    repeat (64) next_cycle();
    if (hint_count != u_memory.write_back_count)
      fail($sformatf("%0d hint pulses for %0d write-backs", hint_count, u_memory.write_back_count));
    apb_read(ERR_COUNT_ADDR, 32'h0, 1'b0);
    apb_read(IRQ_STATUS_ADDR, 32'h0, 1'b0);

    errors += u_memory.error_count;
    $display(
        "cycle %0d: %0d R beats, %0d B responses, %0d fills, %0d write-backs, %0d hint pulses",
        cycle, r_beats, b_responses, u_memory.fill_count, u_memory.write_back_count, hint_count);
    $display("cycle %0d: %0d errors, %0d of them unknown outputs", cycle, errors, x_errors);
    if (errors != 0) $fatal(1, "cml_netlist_tb FAIL");
    $display("cml_netlist_tb PASS");
    $finish;
  end

endmodule
