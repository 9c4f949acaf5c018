// Gate-level test of the synthesized memory controller, started from unknown state.
`timescale 1ns / 1ps

module cml_mc_netlist_tb;

  // PARAMETERS
  localparam real PERIOD = 2.5;
  localparam real SKEW = 0.5;  // inputs change this long after the rising edge
  localparam logic [1:0] CHANNEL = 2'd2;
  localparam int RESET_CYCLES = 8;
  localparam int MAX_CYCLES = 20000;
  localparam int POLL_LIMIT = 200;
  localparam int SETTLE_LIMIT = 4000;  // cycles for queued writes to reach DRAM
  localparam int LINES = 10;  // test lines per port
  localparam int REFRESH_LIMIT = 2000;  // tREFI at reset is 1,560 cycles

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;
  localparam logic [1:0] INCR = 2'd1;
  localparam logic [1:0] WRAP = 2'd2;

  localparam logic [11:0] ID_ADDR = 12'h000;
  localparam logic [11:0] CTRL_ADDR = 12'h004;
  localparam logic [11:0] STATUS_ADDR = 12'h008;
  localparam logic [11:0] DFI_CTRL_ADDR = 12'h00c;
  localparam logic [11:0] IRQ_STATUS_ADDR = 12'h010;
  localparam logic [11:0] DRAIN_ADDR = 12'h018;
  localparam logic [11:0] SW_CMD_ADDR = 12'h020;
  localparam logic [11:0] SW_STATUS_ADDR = 12'h024;
  localparam logic [11:0] UNMAPPED_ADDR = 12'h03c;
  localparam logic [11:0] TIMING0_ADDR = 12'h040;
  localparam logic [11:0] MAP_MASK_LO0_ADDR = 12'h080;
  localparam logic [11:0] ECC_CE_COUNT_ADDR = 12'h130;
  localparam logic [11:0] ECC_UE_COUNT_ADDR = 12'h134;
  localparam logic [11:0] ECC_POISON_COUNT_ADDR = 12'h138;

  localparam int SW_MRW = 1;
  localparam int SW_MPC = 3;
  localparam int SW_PREAB = 4;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  // AXI PORTS, PORT p IN THE p-TH SLICE OF EACH VECTOR
  wire [1:0] s_awvalid, s_awready;
  wire [17:0] s_awid;
  wire [91:0] s_awaddr;
  wire [15:0] s_awlen;
  wire [5:0] s_awsize;
  wire [3:0] s_awburst;
  wire [1:0] s_wvalid, s_wready, s_wlast;
  wire [511:0] s_wdata;
  wire [63:0] s_wstrb;
  wire [7:0] s_wuser;
  wire [1:0] s_bvalid, s_bready;
  wire [17:0] s_bid;
  wire [3:0] s_bresp;
  wire [1:0] s_arvalid, s_arready;
  wire [17:0] s_arid;
  wire [91:0] s_araddr;
  wire [15:0] s_arlen;
  wire [5:0] s_arsize;
  wire [3:0] s_arburst;
  wire [1:0] s_rvalid, s_rready, s_rlast;
  wire [17:0] s_rid;
  wire [511:0] s_rdata;
  wire [3:0] s_rresp;
  wire [7:0] s_ruser;

  // APB
  logic psel, penable, pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  wire  [31:0] prdata;
  wire pready, pslverr;

  // DFI, SUBCHANNEL s IN THE s-TH SLICE OF EACH VECTOR
  wire [1:0] dfi_reset_n, dfi_init_start, dfi_init_complete;
  wire [111:0] dfi_address;
  wire [7:0] dfi_cs_n, dfi_wrdata_en, dfi_rddata_en, dfi_rddata_valid;
  wire [639:0] dfi_wrdata, dfi_rddata;
  wire [1:0] dfi_ctrlupd_req, dfi_phyupd_ack;

  wire clear_valid, irq;
  wire [5:0] clear_bank;

  // DESIGN
  cml_mc u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_channel          (CHANNEL),
      .i_s_awvalid        (s_awvalid),
      .o_s_awready        (s_awready),
      .i_s_awid           (s_awid),
      .i_s_awaddr         (s_awaddr),
      .i_s_awlen          (s_awlen),
      .i_s_awsize         (s_awsize),
      .i_s_awburst        (s_awburst),
      .i_s_wvalid         (s_wvalid),
      .o_s_wready         (s_wready),
      .i_s_wdata          (s_wdata),
      .i_s_wstrb          (s_wstrb),
      .i_s_wlast          (s_wlast),
      .i_s_wuser          (s_wuser),
      .o_s_bvalid         (s_bvalid),
      .i_s_bready         (s_bready),
      .o_s_bid            (s_bid),
      .o_s_bresp          (s_bresp),
      .i_s_arvalid        (s_arvalid),
      .o_s_arready        (s_arready),
      .i_s_arid           (s_arid),
      .i_s_araddr         (s_araddr),
      .i_s_arlen          (s_arlen),
      .i_s_arsize         (s_arsize),
      .i_s_arburst        (s_arburst),
      .o_s_rvalid         (s_rvalid),
      .i_s_rready         (s_rready),
      .o_s_rid            (s_rid),
      .o_s_rdata          (s_rdata),
      .o_s_rresp          (s_rresp),
      .o_s_rlast          (s_rlast),
      .o_s_ruser          (s_ruser),
      .i_psel             (psel),
      .i_penable          (penable),
      .i_pwrite           (pwrite),
      .i_paddr            (paddr),
      .i_pwdata           (pwdata),
      .o_prdata           (prdata),
      .o_pready           (pready),
      .o_pslverr          (pslverr),
      .o_dfi_reset_n      (dfi_reset_n),
      .o_dfi_address      (dfi_address),
      .o_dfi_cs_n         (dfi_cs_n),
      .o_dfi_wrdata_en    (dfi_wrdata_en),
      .o_dfi_wrdata       (dfi_wrdata),
      .o_dfi_rddata_en    (dfi_rddata_en),
      .i_dfi_rddata       (dfi_rddata),
      .i_dfi_rddata_valid (dfi_rddata_valid),
      .o_dfi_init_start   (dfi_init_start),
      .i_dfi_init_complete(dfi_init_complete),
      .o_dfi_ctrlupd_req  (dfi_ctrlupd_req),
      .i_dfi_ctrlupd_ack  (2'b00),
      .i_dfi_phyupd_req   (2'b00),
      .i_dfi_phyupd_type  (4'b0000),
      .o_dfi_phyupd_ack   (dfi_phyupd_ack),
      .i_dfi_alert_n      (8'hff),
      .o_clear_valid      (clear_valid),
      .o_clear_bank       (clear_bank),
      .o_irq              (irq)
  );

  // HOSTS
  cml_mc_netlist_axi #(
      .SKEW      (SKEW),
      .PORT      (0),
      .RREADY_GAP(7),
      .BREADY_GAP(5)
  ) u_axi0 (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awvalid(s_awvalid[0]),
      .i_awready(s_awready[0]),
      .o_awid   (s_awid[8:0]),
      .o_awaddr (s_awaddr[45:0]),
      .o_awlen  (s_awlen[7:0]),
      .o_awsize (s_awsize[2:0]),
      .o_awburst(s_awburst[1:0]),
      .o_wvalid (s_wvalid[0]),
      .i_wready (s_wready[0]),
      .o_wdata  (s_wdata[255:0]),
      .o_wstrb  (s_wstrb[31:0]),
      .o_wlast  (s_wlast[0]),
      .o_wuser  (s_wuser[3:0]),
      .i_bvalid (s_bvalid[0]),
      .o_bready (s_bready[0]),
      .i_bid    (s_bid[8:0]),
      .i_bresp  (s_bresp[1:0]),
      .o_arvalid(s_arvalid[0]),
      .i_arready(s_arready[0]),
      .o_arid   (s_arid[8:0]),
      .o_araddr (s_araddr[45:0]),
      .o_arlen  (s_arlen[7:0]),
      .o_arsize (s_arsize[2:0]),
      .o_arburst(s_arburst[1:0]),
      .i_rvalid (s_rvalid[0]),
      .o_rready (s_rready[0]),
      .i_rid    (s_rid[8:0]),
      .i_rdata  (s_rdata[255:0]),
      .i_rresp  (s_rresp[1:0]),
      .i_rlast  (s_rlast[0]),
      .i_ruser  (s_ruser[3:0])
  );

  cml_mc_netlist_axi #(
      .SKEW      (SKEW),
      .PORT      (1),
      .RREADY_GAP(6),
      .BREADY_GAP(4)
  ) u_axi1 (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awvalid(s_awvalid[1]),
      .i_awready(s_awready[1]),
      .o_awid   (s_awid[17:9]),
      .o_awaddr (s_awaddr[91:46]),
      .o_awlen  (s_awlen[15:8]),
      .o_awsize (s_awsize[5:3]),
      .o_awburst(s_awburst[3:2]),
      .o_wvalid (s_wvalid[1]),
      .i_wready (s_wready[1]),
      .o_wdata  (s_wdata[511:256]),
      .o_wstrb  (s_wstrb[63:32]),
      .o_wlast  (s_wlast[1]),
      .o_wuser  (s_wuser[7:4]),
      .i_bvalid (s_bvalid[1]),
      .o_bready (s_bready[1]),
      .i_bid    (s_bid[17:9]),
      .i_bresp  (s_bresp[3:2]),
      .o_arvalid(s_arvalid[1]),
      .i_arready(s_arready[1]),
      .o_arid   (s_arid[17:9]),
      .o_araddr (s_araddr[91:46]),
      .o_arlen  (s_arlen[15:8]),
      .o_arsize (s_arsize[5:3]),
      .o_arburst(s_arburst[3:2]),
      .i_rvalid (s_rvalid[1]),
      .o_rready (s_rready[1]),
      .i_rid    (s_rid[17:9]),
      .i_rdata  (s_rdata[511:256]),
      .i_rresp  (s_rresp[3:2]),
      .i_rlast  (s_rlast[1]),
      .i_ruser  (s_ruser[7:4])
  );

  // SUBCHANNELS
  cml_mc_netlist_dram #(
      .SKEW      (SKEW),
      .SUBCHANNEL(0)
  ) u_dram0 (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_dfi_reset_n      (dfi_reset_n[0]),
      .i_dfi_address      (dfi_address[55:0]),
      .i_dfi_cs_n         (dfi_cs_n[3:0]),
      .i_dfi_wrdata_en    (dfi_wrdata_en[3:0]),
      .i_dfi_wrdata       (dfi_wrdata[319:0]),
      .i_dfi_rddata_en    (dfi_rddata_en[3:0]),
      .o_dfi_rddata       (dfi_rddata[319:0]),
      .o_dfi_rddata_valid (dfi_rddata_valid[3:0]),
      .i_dfi_init_start   (dfi_init_start[0]),
      .o_dfi_init_complete(dfi_init_complete[0])
  );

  cml_mc_netlist_dram #(
      .SKEW      (SKEW),
      .SUBCHANNEL(1)
  ) u_dram1 (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_dfi_reset_n      (dfi_reset_n[1]),
      .i_dfi_address      (dfi_address[111:56]),
      .i_dfi_cs_n         (dfi_cs_n[7:4]),
      .i_dfi_wrdata_en    (dfi_wrdata_en[7:4]),
      .i_dfi_wrdata       (dfi_wrdata[639:320]),
      .i_dfi_rddata_en    (dfi_rddata_en[7:4]),
      .o_dfi_rddata       (dfi_rddata[639:320]),
      .o_dfi_rddata_valid (dfi_rddata_valid[7:4]),
      .i_dfi_init_start   (dfi_init_start[1]),
      .o_dfi_init_complete(dfi_init_complete[1])
  );

  // TEST STATE
  int edges = 0;  // rising edges since time zero
  int cycle = 0;  // 1 in the first cycle with reset released
  int errors = 0;
  int x_errors = 0;
  int clear_count = 0;
  logic [63:0] clear_seen = '0;  // {subchannel, bank}
  logic [511:0] expected_line[2][LINES];  // newest data written to each test line
  int normal_cycle = 0;

  function automatic logic has_x(input logic [127:0] value);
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

  // ADDRESS MAP
  // With the reset masks bank-ID bit b is PA[17+b] ^ PA[25+b], the column is PA[12:6] and the
  // row is {PA[36:25], PA[16:13]}.
  function automatic logic [45:0] map_address(input int subchannel, input int bank,
                                              input int row, input int column);
    logic [45:0] address;
    logic [ 7:0] bank_id;
    address = '0;
    bank_id = {CHANNEL, 1'(subchannel), 5'(bank)};
    address[12:6] = 7'(column);
    address[16:13] = 4'(row);
    address[36:25] = 12'(row >> 4);
    address[24:17] = bank_id ^ address[32:25];
    return address;
  endfunction

  // Line i of a port: eight banks across the groups, a row conflict and a row hit
  function automatic int line_bank(input int port, input int line);
    if (line == 8) return line_bank(port, 0);
    if (line == 9) return line_bank(port, 1);
    return (13 * line + 5 * port) % 32;
  endfunction

  function automatic int line_row(input int port, input int line);
    if (line == 8) return line_row(port, 0) + 1000;
    if (line == 9) return line_row(port, 1);
    return 40 + 37 * line + port;
  endfunction

  function automatic int line_column(input int port, input int line);
    if (line == 9) return line_column(port, 1) + 64;
    return 5 * line + 1;
  endfunction

  function automatic logic [45:0] line_address(input int port, input int line);
    return map_address(port, line_bank(port, line), line_row(port, line), line_column(port, line));
  endfunction

  function automatic logic [27:0] line_key(input int port, input int line);
    return {5'(line_bank(port, line)), 16'(line_row(port, line)), 7'(line_column(port, line))};
  endfunction

  // REQUESTS
  task automatic write_line(input int port, input int line, input int seed);
    logic [255:0] beat0;
    logic [255:0] beat1;
    beat0 = make_beat(seed);
    beat1 = make_beat(seed + 1);
    expected_line[port][line] = {beat1, beat0};
    if (port == 0) u_axi0.write(9'(line), line_address(port, line), 8'd1, 3'd5, INCR, beat0, beat1,
                                OKAY);
    else u_axi1.write(9'(line), line_address(port, line), 8'd1, 3'd5, INCR, beat0, beat1, OKAY);
  endtask

  task automatic read_line(input int port, input int line, input logic [8:0] id);
    logic [511:0] data;
    data = expected_line[port][line];
    if (port == 0) u_axi0.read(id, line_address(port, line), 8'd1, 3'd5, INCR, data[255:0],
                               data[511:256], OKAY);
    else u_axi1.read(id, line_address(port, line), 8'd1, 3'd5, INCR, data[255:0], data[511:256],
                     OKAY);
  endtask

  task automatic next_cycle;
    @(posedge clk);
    #(SKEW);
  endtask

  task automatic wait_idle(input string step);
    int start;
    start = cycle;
    while (!u_axi0.idle() || !u_axi1.idle()) next_cycle();
    $display("cycle %0d: %s done in %0d cycles", cycle, step, cycle - start);
  endtask

  // Every queued write reaches DRAM when no read waits
  task automatic wait_settled(input int writes0, input int writes1);
    int start;
    start = cycle;
    while ((u_dram0.write_count < writes0 || u_dram1.write_count < writes1) &&
           cycle - start < SETTLE_LIMIT)
      next_cycle();
    repeat (100) next_cycle();
    if (u_dram0.write_count != writes0 || u_dram1.write_count != writes1)
      fail($sformatf("%0d and %0d line writes on DFI, expected %0d and %0d",
                     u_dram0.write_count, u_dram1.write_count, writes0, writes1));
    $display("cycle %0d: writes in DRAM after %0d cycles", cycle, cycle - start);
  endtask

  // The data bytes held by each subchannel model are the newest written
  task automatic check_dram_contents;
    logic [63:0] word;
    for (int port = 0; port < 2; port++) begin
      for (int line = 0; line < LINES; line++) begin
        for (int w = 0; w < 8; w++) begin
          word = port == 0 ? u_dram0.stored_word(line_key(port, line), w) :
              u_dram1.stored_word(line_key(port, line), w);
          if (word !== expected_line[port][line][64*w+:64])
            fail($sformatf("subchannel %0d line %0d word %0d holds %h, expected %h", port, line, w,
                           word, expected_line[port][line][64*w+:64]));
        end
      end
    end
  endtask

  // APB
  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] read_data, output logic error);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    next_cycle();
    penable = 1'b1;
    @(negedge clk);
    if (pready !== 1'b1) fail($sformatf("APB access %h has PREADY %b", addr, pready));
    read_data = prdata;
    error = pslverr;
    next_cycle();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] read_data;
    logic error;
    apb_access(1'b1, addr, data, read_data, error);
    if (error !== 1'b0) fail($sformatf("APB write %h = %h: PSLVERR %b", addr, data, error));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    logic error;
    apb_access(1'b0, addr, '0, data, error);
    if (error !== 1'b0) fail($sformatf("APB read %h: PSLVERR %b", addr, error));
  endtask

  task automatic apb_expect(input logic [11:0] addr, input logic [31:0] expected,
                            input logic expected_error);
    logic [31:0] data;
    logic error;
    apb_access(1'b0, addr, '0, data, error);
    if (data !== expected || error !== expected_error)
      fail($sformatf("APB read %h: data %h error %b, expected %h error %b", addr, data, error,
                     expected, expected_error));
  endtask

  task automatic poll(input logic [11:0] addr, input logic [31:0] mask, input logic [31:0] value,
                      input string what);
    logic [31:0] data;
    for (int i = 0; i < POLL_LIMIT; i++) begin
      apb_read(addr, data);
      if ((data & mask) === value) return;
    end
    fail($sformatf("%s: register %h still %h after %0d reads", what, addr, data, POLL_LIMIT));
  endtask

  task automatic sw_command(input int subchannel, input int command, input logic [7:0] mr_addr,
                            input logic [7:0] op);
    logic [31:0] data;
    apb_write(SW_CMD_ADDR, (32'(subchannel) << 24) | (32'(command) << 16) | (32'(mr_addr) << 8) |
              32'(op));
    poll(SW_STATUS_ADDR, 32'(1) << subchannel, 32'h0, "software command");
    apb_read(IRQ_STATUS_ADDR, data);
    if (data !== 32'(1) << subchannel)
      fail($sformatf("IRQ_STATUS %h after a software command on subchannel %0d", data,
                     subchannel));
    apb_write(IRQ_STATUS_ADDR, 32'(1) << subchannel);
  endtask

  // X CHECKS
  // Every valid, ready, DFI command and enable and interrupt output is known in every
  // cycle from the first edge in reset on. Payloads are checked while their valid is high.
  localparam int GROUPS = 15;
  logic [7:0] group_value[GROUPS];
  string group_name[GROUPS];
  logic [GROUPS-1:0] x_seen = '0;

  always @* begin
    group_value[0] = {6'b0, s_awready};
    group_value[1] = {6'b0, s_wready};
    group_value[2] = {6'b0, s_bvalid};
    group_value[3] = {6'b0, s_arready};
    group_value[4] = {6'b0, s_rvalid};
    group_value[5] = {7'b0, pready};
    group_value[6] = {6'b0, dfi_reset_n};
    group_value[7] = dfi_cs_n;
    group_value[8] = dfi_wrdata_en;
    group_value[9] = dfi_rddata_en;
    group_value[10] = {6'b0, dfi_init_start};
    group_value[11] = {6'b0, dfi_ctrlupd_req};
    group_value[12] = {6'b0, dfi_phyupd_ack};
    group_value[13] = {7'b0, clear_valid};
    group_value[14] = {7'b0, irq};
  end

  initial begin
    group_name[0] = "o_s_awready";
    group_name[1] = "o_s_wready";
    group_name[2] = "o_s_bvalid";
    group_name[3] = "o_s_arready";
    group_name[4] = "o_s_rvalid";
    group_name[5] = "o_pready";
    group_name[6] = "o_dfi_reset_n";
    group_name[7] = "o_dfi_cs_n";
    group_name[8] = "o_dfi_wrdata_en";
    group_name[9] = "o_dfi_rddata_en";
    group_name[10] = "o_dfi_init_start";
    group_name[11] = "o_dfi_ctrlupd_req";
    group_name[12] = "o_dfi_phyupd_ack";
    group_name[13] = "o_clear_valid";
    group_name[14] = "o_irq";
  end

  function automatic void x_fail(input string name);
    if (x_errors < 20) $display("ERROR cycle %0d: %s is unknown (reset %b)", cycle, name, rst_n);
    x_errors++;
    errors++;
  endfunction

  // Nothing may set the state before the first edge, or the test proves little.
  initial begin
    #(PERIOD / 4);
    if (!has_x({s_awready, s_wready, s_bvalid, s_arready, s_rvalid, pready, dfi_reset_n, dfi_cs_n,
                dfi_wrdata_en, dfi_rddata_en, clear_valid, irq}))
      fail("control outputs known before the first clock edge");
  end

  always @(negedge clk) begin
    if (edges >= 1) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (has_x(group_value[g])) begin
          if (!x_seen[g]) x_fail(group_name[g]);
          x_seen[g] = 1'b1;
        end
      end

      // Reset values
      if (!rst_n) begin
        if ({s_awready, s_wready, s_arready, pready} !== 7'b0)
          fail($sformatf("ready outputs %b %b %b %b in reset", s_awready, s_wready, s_arready,
                         pready));
        if ({s_bvalid, s_rvalid} !== 4'b0)
          fail($sformatf("o_s_bvalid %b o_s_rvalid %b in reset", s_bvalid, s_rvalid));
        if (dfi_cs_n !== 8'hff) fail($sformatf("o_dfi_cs_n %b in reset", dfi_cs_n));
        if (dfi_reset_n !== 2'b00) fail($sformatf("o_dfi_reset_n %b in reset", dfi_reset_n));
      end else begin
        // No update is enabled and no interrupt is enabled
        if ((|{dfi_ctrlupd_req, dfi_phyupd_ack}) === 1'b1)
          fail($sformatf("update handshake %b %b with updates off", dfi_ctrlupd_req,
                         dfi_phyupd_ack));
        if (irq === 1'b1) fail("o_irq high with every interrupt disabled");
      end

      if (clear_valid === 1'b1 && has_x(clear_bank)) x_fail("o_clear_bank");
      if (rst_n && clear_valid === 1'b1) begin
        clear_seen[clear_bank] = 1'b1;
        clear_count++;
      end
      if (psel && penable && pready === 1'b1 && has_x({prdata, pslverr}))
        x_fail("o_prdata/o_pslverr");
    end
  end

  // CYCLE COUNT AND WATCHDOG
  always @(posedge clk) begin
    edges++;
    if (rst_n) cycle++;
    if (cycle > MAX_CYCLES) begin
      $display("ERROR cycle %0d: watchdog, %0d and %0d responses outstanding", cycle,
               u_axi0.outstanding(), u_axi1.outstanding());
      $fatal(1, "cml_mc_netlist_tb FAIL");
    end
  end

  // SEQUENCE
  initial begin
    logic [511:0] zero_line;
    int round_writes;
    {psel, penable, pwrite, paddr, pwdata} = '0;
    zero_line = '0;

    // Reset
    repeat (RESET_CYCLES) @(posedge clk);
    #(SKEW);
    rst_n = 1'b1;
    repeat (4) next_cycle();

    // Reset values
    apb_expect(ID_ADDR, 32'h4d43_1000 | 32'(CHANNEL), 1'b0);
    apb_expect(CTRL_ADDR, 32'h0000_0006, 1'b0);
    apb_expect(STATUS_ADDR, 32'h0, 1'b0);
    apb_expect(DRAIN_ADDR, 32'h0000_0828, 1'b0);
    apb_expect(TIMING0_ADDR, 32'h1a1a_181a, 1'b0);
    apb_expect(MAP_MASK_LO0_ADDR, 32'h0008_0800, 1'b0);
    apb_expect(UNMAPPED_ADDR, 32'h0, 1'b1);

    // DRAM bring-up: DFI reset and init, then each subchannel's mode registers and ZQ calibration
    apb_write(DFI_CTRL_ADDR, 32'h1);
    apb_write(DFI_CTRL_ADDR, 32'h3);
    poll(STATUS_ADDR, 32'h30, 32'h30, "DFI init complete");
    for (int s = 0; s < 2; s++) begin
      sw_command(s, SW_PREAB, 8'd0, 8'h00);
      sw_command(s, SW_MRW, 8'd0, 8'h08);
      sw_command(s, SW_MRW, 8'd8, 8'h08);
      sw_command(s, SW_MPC, 8'd0, 8'h05);  // ZQCal start
      sw_command(s, SW_MPC, 8'd0, 8'h04);  // ZQCal latch
    end
    apb_write(CTRL_ADDR, 32'h0000_0007);
    poll(STATUS_ADDR, 32'h1, 32'h1, "normal mode");
    normal_cycle = cycle;
    if (u_dram0.mode_count != 4 || u_dram1.mode_count != 4)
      fail($sformatf("%0d and %0d MRW and MPC commands, expected 4 each", u_dram0.mode_count,
                     u_dram1.mode_count));
    $display("cycle %0d: normal mode", cycle);

    // Whole lines on both ports, then into DRAM
    for (int line = 0; line < LINES; line++) begin
      write_line(0, line, 100 * line);
      write_line(1, line, 100 * line + 50);
    end
    wait_idle("first writes");
    wait_settled(LINES, LINES);
    check_dram_contents();

    // Reads from DRAM in both burst shapes, and a line never written
    for (int line = 0; line < LINES; line++) begin
      read_line(0, line, 9'(line));
      read_line(1, line, 9'(line % 3));
    end
    u_axi0.read(9'h1f0, line_address(0, 2) | 46'h20, 8'd1, 3'd5, WRAP,
                expected_line[0][2][511:256], expected_line[0][2][255:0], OKAY);
    u_axi1.read(9'h1f1, map_address(1, 31, 7, 3), 8'd1, 3'd5, INCR, zero_line[255:0],
                zero_line[511:256], OKAY);
    wait_idle("reads from DRAM");
    if (u_dram0.read_count < LINES || u_dram1.read_count < LINES)
      fail($sformatf("%0d and %0d RD commands for %0d reads a port", u_dram0.read_count,
                     u_dram1.read_count, LINES));

    // New data on half of the lines, read back at once from wherever it is
    for (int line = 0; line < LINES / 2; line++) begin
      write_line(0, line, 1000 + 100 * line);
      write_line(1, line, 1000 + 100 * line + 50);
    end
    wait_idle("second writes");
    for (int line = 0; line < LINES; line++) begin
      read_line(0, line, 9'h100 + 9'(line));
      read_line(1, line, 9'h100);
    end
    u_axi1.read(9'h1f2, line_address(1, 3) | 46'h20, 8'd0, 3'd5, INCR,
                expected_line[1][3][511:256], '0, OKAY);
    wait_idle("reads after the second writes");

    // Rejected requests
    u_axi0.read(9'h1f3, line_address(0, 4), 8'd1, 3'd4, INCR, '0, '0, SLVERR);
    u_axi1.write(9'h1f4, line_address(0, 4), 8'd1, 3'd5, INCR, make_beat(7), make_beat(8),
                 DECERR);
    wait_idle("rejected requests");

    // Every write in DRAM, every written bank cleared
    round_writes = LINES + LINES / 2;
    wait_settled(round_writes, round_writes);
    check_dram_contents();
    if (clear_seen !== {u_dram1.written_banks, u_dram0.written_banks})
      fail($sformatf("bank clears %h, banks written %h", clear_seen,
                     {u_dram1.written_banks, u_dram0.written_banks}));

    // A refresh on each subchannel, then every line once more
    while ((u_dram0.refresh_count == 0 || u_dram1.refresh_count == 0) &&
           cycle - normal_cycle < REFRESH_LIMIT)
      next_cycle();
    if (u_dram0.refresh_count == 0 || u_dram1.refresh_count == 0)
      fail($sformatf("%0d and %0d REFab within %0d cycles of normal mode", u_dram0.refresh_count,
                     u_dram1.refresh_count, REFRESH_LIMIT));
    $display("cycle %0d: refresh seen", cycle);
    for (int line = 0; line < LINES; line++) begin
      read_line(0, line, 9'h080);
      read_line(1, line, 9'(line));
    end
    wait_idle("reads after refresh");

    apb_expect(STATUS_ADDR, 32'h31, 1'b0);
    apb_expect(IRQ_STATUS_ADDR, 32'h0, 1'b0);
    apb_expect(ECC_CE_COUNT_ADDR, 32'h0, 1'b0);
    apb_expect(ECC_UE_COUNT_ADDR, 32'h0, 1'b0);
    apb_expect(ECC_POISON_COUNT_ADDR, 32'h0, 1'b0);

    errors += u_axi0.error_count + u_axi1.error_count + u_dram0.error_count + u_dram1.error_count;
    $display("cycle %0d: %0d and %0d R beats, %0d and %0d B responses checked", cycle,
             u_axi0.r_beats, u_axi1.r_beats, u_axi0.b_responses, u_axi1.b_responses);
    $display("cycle %0d: DFI ACT %0d/%0d RD %0d/%0d WR %0d/%0d PRE %0d/%0d REFab %0d/%0d, %0d clears",
             cycle, u_dram0.act_count, u_dram1.act_count, u_dram0.read_count, u_dram1.read_count,
             u_dram0.write_count, u_dram1.write_count, u_dram0.precharge_count,
             u_dram1.precharge_count, u_dram0.refresh_count, u_dram1.refresh_count, clear_count);
    $display("cycle %0d: %0d errors, %0d of them unknown outputs", cycle, errors, x_errors);
    if (errors != 0) $fatal(1, "cml_mc_netlist_tb FAIL");
    $display("cml_mc_netlist_tb PASS");
    $finish;
  end

endmodule
