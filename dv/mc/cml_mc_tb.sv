// Top-level testbench of the DDR5 memory controller.
module cml_mc_tb
  import cml_mc_pkg::*;
  import cml_mc_tb_pkg::*;
();

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  logic [CHANNEL_W-1:0] channel;

  initial clk = 1'b0;
  always #1250 clk = ~clk;  // 400 MHz in ps

  always @(posedge clk) cycle_count <= cycle_count + 1;

  // AXI PORTS
  logic        [        SUBCH-1:0]                                s_awvalid;
  logic        [        SUBCH-1:0]                                s_awready;
  mc_id_t      [        SUBCH-1:0]                                s_awid;
  logic        [        SUBCH-1:0][MC_ADDR_W-1:0]                 s_awaddr;
  logic        [        SUBCH-1:0][ MC_LEN_W-1:0]                 s_awlen;
  logic        [        SUBCH-1:0][          2:0]                 s_awsize;
  logic        [        SUBCH-1:0][          1:0]                 s_awburst;
  logic        [        SUBCH-1:0]                                s_wvalid;
  logic        [        SUBCH-1:0]                                s_wready;
  logic        [        SUBCH-1:0][MC_DATA_W-1:0]                 s_wdata;
  logic        [        SUBCH-1:0][MC_STRB_W-1:0]                 s_wstrb;
  logic        [        SUBCH-1:0]                                s_wlast;
  beat_flags_t [        SUBCH-1:0]                                s_wuser;
  logic        [        SUBCH-1:0]                                s_bvalid;
  logic        [        SUBCH-1:0]                                s_bready;
  mc_id_t      [        SUBCH-1:0]                                s_bid;
  logic        [        SUBCH-1:0][          1:0]                 s_bresp;
  logic        [        SUBCH-1:0]                                s_arvalid;
  logic        [        SUBCH-1:0]                                s_arready;
  mc_id_t      [        SUBCH-1:0]                                s_arid;
  logic        [        SUBCH-1:0][MC_ADDR_W-1:0]                 s_araddr;
  logic        [        SUBCH-1:0][ MC_LEN_W-1:0]                 s_arlen;
  logic        [        SUBCH-1:0][          2:0]                 s_arsize;
  logic        [        SUBCH-1:0][          1:0]                 s_arburst;
  logic        [        SUBCH-1:0]                                s_rvalid;
  logic        [        SUBCH-1:0]                                s_rready;
  mc_id_t      [        SUBCH-1:0]                                s_rid;
  logic        [        SUBCH-1:0][MC_DATA_W-1:0]                 s_rdata;
  logic        [        SUBCH-1:0][          1:0]                 s_rresp;
  logic        [        SUBCH-1:0]                                s_rlast;
  beat_flags_t [        SUBCH-1:0]                                s_ruser;

  // APB
  logic                                                           psel;
  logic                                                           penable;
  logic                                                           pwrite;
  logic        [MC_APB_ADDR_W-1:0]                                paddr;
  logic        [MC_APB_DATA_W-1:0]                                pwdata;
  logic        [MC_APB_DATA_W-1:0]                                prdata;
  logic                                                           pready;
  logic                                                           pslverr;

  // DFI
  logic        [        SUBCH-1:0]                                dfi_reset_n;
  logic        [        SUBCH-1:0][   PHASES-1:0][  DFI_CA_W-1:0] dfi_address;
  logic        [        SUBCH-1:0][   PHASES-1:0]                 dfi_cs_n;
  logic        [        SUBCH-1:0][   PHASES-1:0]                 dfi_wrdata_en;
  logic        [        SUBCH-1:0][   PHASES-1:0][DFI_DATA_W-1:0] dfi_wrdata;
  logic        [        SUBCH-1:0][   PHASES-1:0]                 dfi_rddata_en;
  logic        [        SUBCH-1:0][   PHASES-1:0][DFI_DATA_W-1:0] dfi_rddata;
  logic        [        SUBCH-1:0][   PHASES-1:0]                 dfi_rddata_valid;
  logic        [        SUBCH-1:0]                                dfi_init_start;
  logic        [        SUBCH-1:0]                                dfi_init_complete;
  logic        [        SUBCH-1:0]                                dfi_ctrlupd_req;
  logic        [        SUBCH-1:0]                                dfi_ctrlupd_ack;
  logic        [        SUBCH-1:0]                                dfi_phyupd_req;
  logic        [        SUBCH-1:0][          1:0]                 dfi_phyupd_type;
  logic        [        SUBCH-1:0]                                dfi_phyupd_ack;
  logic        [        SUBCH-1:0][   PHASES-1:0]                 dfi_alert_n;

  logic                                                           clear_valid;
  clear_bank_t                                                    clear_bank;
  logic                                                           irq;

  // DESIGN
  cml_mc u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_channel          (channel),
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
      .i_dfi_ctrlupd_ack  (dfi_ctrlupd_ack),
      .i_dfi_phyupd_req   (dfi_phyupd_req),
      .i_dfi_phyupd_type  (dfi_phyupd_type),
      .o_dfi_phyupd_ack   (dfi_phyupd_ack),
      .i_dfi_alert_n      (dfi_alert_n),
      .o_clear_valid      (clear_valid),
      .o_clear_bank       (clear_bank),
      .o_irq              (irq)
  );

  // AXI MASTERS
  cml_mc_axi_master #(
      .PORT(0)
  ) u_axi0 (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awvalid(s_awvalid[0]),
      .i_awready(s_awready[0]),
      .o_awid   (s_awid[0]),
      .o_awaddr (s_awaddr[0]),
      .o_awlen  (s_awlen[0]),
      .o_awsize (s_awsize[0]),
      .o_awburst(s_awburst[0]),
      .o_wvalid (s_wvalid[0]),
      .i_wready (s_wready[0]),
      .o_wdata  (s_wdata[0]),
      .o_wstrb  (s_wstrb[0]),
      .o_wlast  (s_wlast[0]),
      .o_wuser  (s_wuser[0]),
      .i_bvalid (s_bvalid[0]),
      .o_bready (s_bready[0]),
      .i_bid    (s_bid[0]),
      .i_bresp  (s_bresp[0]),
      .o_arvalid(s_arvalid[0]),
      .i_arready(s_arready[0]),
      .o_arid   (s_arid[0]),
      .o_araddr (s_araddr[0]),
      .o_arlen  (s_arlen[0]),
      .o_arsize (s_arsize[0]),
      .o_arburst(s_arburst[0]),
      .i_rvalid (s_rvalid[0]),
      .o_rready (s_rready[0]),
      .i_rid    (s_rid[0]),
      .i_rdata  (s_rdata[0]),
      .i_rresp  (s_rresp[0]),
      .i_rlast  (s_rlast[0]),
      .i_ruser  (s_ruser[0])
  );

  cml_mc_axi_master #(
      .PORT(1)
  ) u_axi1 (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awvalid(s_awvalid[1]),
      .i_awready(s_awready[1]),
      .o_awid   (s_awid[1]),
      .o_awaddr (s_awaddr[1]),
      .o_awlen  (s_awlen[1]),
      .o_awsize (s_awsize[1]),
      .o_awburst(s_awburst[1]),
      .o_wvalid (s_wvalid[1]),
      .i_wready (s_wready[1]),
      .o_wdata  (s_wdata[1]),
      .o_wstrb  (s_wstrb[1]),
      .o_wlast  (s_wlast[1]),
      .o_wuser  (s_wuser[1]),
      .i_bvalid (s_bvalid[1]),
      .o_bready (s_bready[1]),
      .i_bid    (s_bid[1]),
      .i_bresp  (s_bresp[1]),
      .o_arvalid(s_arvalid[1]),
      .i_arready(s_arready[1]),
      .o_arid   (s_arid[1]),
      .o_araddr (s_araddr[1]),
      .o_arlen  (s_arlen[1]),
      .o_arsize (s_arsize[1]),
      .o_arburst(s_arburst[1]),
      .i_rvalid (s_rvalid[1]),
      .o_rready (s_rready[1]),
      .i_rid    (s_rid[1]),
      .i_rdata  (s_rdata[1]),
      .i_rresp  (s_rresp[1]),
      .i_rlast  (s_rlast[1]),
      .i_ruser  (s_ruser[1])
  );

  cml_mc_apb_master u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  // SUBCHANNEL MODELS
  cml_mc_ddr5_model #(
      .SUBCH_ID(0)
  ) u_dram0 (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_dfi_reset_n      (dfi_reset_n[0]),
      .i_dfi_address      (dfi_address[0]),
      .i_dfi_cs_n         (dfi_cs_n[0]),
      .i_dfi_wrdata_en    (dfi_wrdata_en[0]),
      .i_dfi_wrdata       (dfi_wrdata[0]),
      .i_dfi_rddata_en    (dfi_rddata_en[0]),
      .o_dfi_rddata       (dfi_rddata[0]),
      .o_dfi_rddata_valid (dfi_rddata_valid[0]),
      .i_dfi_init_start   (dfi_init_start[0]),
      .o_dfi_init_complete(dfi_init_complete[0]),
      .i_dfi_ctrlupd_req  (dfi_ctrlupd_req[0]),
      .o_dfi_ctrlupd_ack  (dfi_ctrlupd_ack[0]),
      .o_dfi_phyupd_req   (dfi_phyupd_req[0]),
      .o_dfi_phyupd_type  (dfi_phyupd_type[0]),
      .i_dfi_phyupd_ack   (dfi_phyupd_ack[0]),
      .o_dfi_alert_n      (dfi_alert_n[0])
  );

  cml_mc_ddr5_model #(
      .SUBCH_ID(1)
  ) u_dram1 (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_dfi_reset_n      (dfi_reset_n[1]),
      .i_dfi_address      (dfi_address[1]),
      .i_dfi_cs_n         (dfi_cs_n[1]),
      .i_dfi_wrdata_en    (dfi_wrdata_en[1]),
      .i_dfi_wrdata       (dfi_wrdata[1]),
      .i_dfi_rddata_en    (dfi_rddata_en[1]),
      .o_dfi_rddata       (dfi_rddata[1]),
      .o_dfi_rddata_valid (dfi_rddata_valid[1]),
      .i_dfi_init_start   (dfi_init_start[1]),
      .o_dfi_init_complete(dfi_init_complete[1]),
      .i_dfi_ctrlupd_req  (dfi_ctrlupd_req[1]),
      .o_dfi_ctrlupd_ack  (dfi_ctrlupd_ack[1]),
      .o_dfi_phyupd_req   (dfi_phyupd_req[1]),
      .o_dfi_phyupd_type  (dfi_phyupd_type[1]),
      .i_dfi_phyupd_ack   (dfi_phyupd_ack[1]),
      .o_dfi_alert_n      (dfi_alert_n[1])
  );

  // TESTBENCH STATE
  cml_mc_ref_model model;
  int unsigned seed;
  bit host_allowed = 0;  // set once software has requested normal mode
  bit watchdog_on = 1;
  bit bound_on = 0;  // the read wait bound of the specification applies
  longint bound_cycles = 0;
  longint stall_limit = 20000;
  longint cycle_limit = 2_000_000;
  longint worst_read_wait = 0;
  longint worst_write_wait = 0;
  bit rst_prev_low = 0;
  bit clear_check = 1;
  mc_timing_t timing_now;
  int unsigned age_limit_now;

  // DFI MONITOR
  // Decodes the phases the way the specification encodes them and keeps counts for the figures.
  typedef struct {
    longint cycle;
    int phase;
    dram_cmd_e cmd;
    dbank_t bank;
    row_t row;  // ACT, and the open row of a column command
    col_t col;
  } dfi_event_t;

  bit second_clock[SUBCH];
  dfi_event_t pending_two[SUBCH];
  logic [DFI_CA_W-1:0] first_ca[SUBCH];
  int unsigned cmd_count[SUBCH][16];
  int unsigned phase_count[SUBCH][16][PHASES];
  dfi_event_t dfi_log[SUBCH][$];
  bit dfi_log_on = 0;
  longint last_rddata_valid[SUBCH];
  longint last_wr_cycle[SUBCH][DBANKS];
  row_t open_row[SUBCH][DBANKS];

  // Measurement window
  bit measure_on = 0;
  longint measure_cycles = 0;
  longint r_busy[SUBCH];
  longint bus_phases[SUBCH];
  longint rd_phases[SUBCH];
  longint wr_phases[SUBCH];

  // Bank clears
  typedef struct {
    longint cycle;
    clear_bank_t bank;
  } clear_event_t;
  clear_event_t clear_log[$];
  int unsigned clear_count = 0;

  function automatic dram_cmd_e decode_first(input logic [DFI_CA_W-1:0] ca);
    if (ca[1:0] == 2'b00) return CMD_ACT;
    case (ca[4:0])
      5'b11101: return CMD_RD;
      5'b01101: return CMD_WR;
      5'b00101: return CMD_MRW;
      5'b10101: return CMD_MRR;
      5'b11011: return CMD_PRE;
      5'b01011: return CMD_PREAB;
      5'b10011: return ca[9] ? CMD_REFAB : (ca[10] ? CMD_RFMSB : CMD_RFMAB);
      5'b01111: return CMD_MPC;
      5'b11111: return CMD_NOP;
      default:  return CMD_NONE;
    endcase
  endfunction

  function automatic void monitor_reset();
    for (int s = 0; s < SUBCH; s++) begin
      second_clock[s] = 0;
      for (int k = 0; k < 16; k++) begin
        cmd_count[s][k] = 0;
        for (int p = 0; p < PHASES; p++) phase_count[s][k][p] = 0;
      end
      dfi_log[s].delete();
      last_rddata_valid[s] = -1;
      for (int b = 0; b < DBANKS; b++) last_wr_cycle[s][b] = -1;
    end
    clear_log.delete();
  endfunction

  function automatic void measure_start();
    measure_on = 1;
    measure_cycles = 0;
    for (int s = 0; s < SUBCH; s++) begin
      r_busy[s] = 0;
      bus_phases[s] = 0;
      rd_phases[s] = 0;
      wr_phases[s] = 0;
    end
  endfunction

  function automatic void record_command(input int s, input longint cycle, input int p,
                                         input dram_cmd_e cmd, input logic [DFI_CA_W-1:0] ca_first,
                                         input logic [DFI_CA_W-1:0] ca_second);
    dfi_event_t entry;
    dram_cmd_e  kind;
    kind = cmd;
    if (cmd == CMD_RD && !ca_second[10]) kind = CMD_RDA;
    if (cmd == CMD_WR && !ca_second[10]) kind = CMD_WRA;
    cmd_count[s][kind]++;
    phase_count[s][kind][p]++;
    entry.cycle = cycle;
    entry.phase = p;
    entry.cmd   = kind;
    entry.bank  = {ca_first[10:8], ca_first[7:6]};
    entry.row   = open_row[s][entry.bank];
    entry.col   = ca_second[8:2];
    if (kind == CMD_ACT) begin
      entry.row = {ca_second[11:0], ca_first[5:2]};
      open_row[s][entry.bank] = entry.row;
    end
    if (kind inside {CMD_WR, CMD_WRA}) last_wr_cycle[s][entry.bank] = cycle;
    if (dfi_log_on) dfi_log[s].push_back(entry);
  endfunction

  always @(posedge clk) begin
    dram_cmd_e cmd;
    if (!rst_n) begin
      for (int s = 0; s < SUBCH; s++) second_clock[s] = 0;
    end else begin
      for (int s = 0; s < SUBCH; s++) begin
        for (int p = 0; p < PHASES; p++) begin
          if (second_clock[s]) begin
            // Second clock of a two-clock command; the subchannel model checks its CS_n
            record_command(s, pending_two[s].cycle, pending_two[s].phase, pending_two[s].cmd,
                           first_ca[s], dfi_address[s][p]);
            second_clock[s] = 0;
          end else if (!dfi_cs_n[s][p]) begin
            cmd = decode_first(dfi_address[s][p]);
            if (cmd_two_clocks(cmd)) begin
              second_clock[s] = 1;
              pending_two[s].cycle = cycle_count;
              pending_two[s].phase = p;
              pending_two[s].cmd = cmd;
              first_ca[s] = dfi_address[s][p];
            end else begin
              record_command(s, cycle_count, p, cmd, dfi_address[s][p], '1);
            end
          end
        end
        if (|dfi_rddata_valid[s]) last_rddata_valid[s] = cycle_count;
        if (measure_on) begin
          bus_phases[s] += $countones(dfi_wrdata_en[s] | dfi_rddata_en[s]);
          rd_phases[s] += $countones(dfi_rddata_en[s]);
          wr_phases[s] += $countones(dfi_wrdata_en[s]);
          if (s_rvalid[s] && s_rready[s]) r_busy[s]++;
        end
      end
      if (measure_on) measure_cycles++;
      if (clear_valid) begin
        clear_event_t entry;
        entry.cycle = cycle_count;
        entry.bank  = clear_bank;
        clear_log.push_back(entry);
        clear_count++;
        tb_trace($sformatf(
                 "clear subchannel %0d bank %02h", clear_bank[DBANK_W], clear_bank[DBANK_W-1:0]));
      end
    end
  end

  // Every clear names a bank that had a WR or WRA on DFI close to it, and every bank that took
  // writes was cleared after its last one. The window covers the pipeline on both sides.
  function automatic void check_clears();
    longint last_clear[SUBCH][DBANKS];
    int s;
    int b;
    for (s = 0; s < SUBCH; s++) for (b = 0; b < DBANKS; b++) last_clear[s][b] = -1;
    foreach (clear_log[i]) begin
      s = int'(clear_log[i].bank[DBANK_W]);
      b = int'(clear_log[i].bank[DBANK_W-1:0]);
      last_clear[s][b] = clear_log[i].cycle;
      if (last_wr_cycle[s][b] < 0) begin
        tb_fail($sformatf("clear of subchannel %0d bank %02h with no write to it", s, b));
      end
    end
    for (s = 0; s < SUBCH; s++) begin
      for (b = 0; b < DBANKS; b++) begin
        if (last_wr_cycle[s][b] >= 0 && last_clear[s][b] < last_wr_cycle[s][b] - 16) begin
          tb_fail($sformatf(
                  "subchannel %0d bank %02h: last WR at cycle %0d, last clear at %0d (%0d clears in all)",
                  s,
                  b,
                  last_wr_cycle[s][b],
                  last_clear[s][b],
                  clear_log.size()
                  ));
        end
      end
    end
  endfunction

  // EVENT PROCESSING
  function automatic void process_port(input int port);
    cml_mc_txn t;
    longint wait_cycles;
    if (port == 0) begin
      while (u_axi0.aw_done_q.size() > 0) model.write_addressed(u_axi0.aw_done_q.pop_front());
    end else begin
      while (u_axi1.aw_done_q.size() > 0) model.write_addressed(u_axi1.aw_done_q.pop_front());
    end
    forever begin
      if (port == 0) begin
        if (u_axi0.done_q.size() == 0) break;
        t = u_axi0.done_q.pop_front();
      end else begin
        if (u_axi1.done_q.size() == 0) break;
        t = u_axi1.done_q.pop_front();
      end
      if (t.aborted) continue;
      if (t.is_write) begin
        model.write_done(t);
        wait_cycles = t.t_last - ((t.t_addr > t.t_wlast) ? t.t_addr : t.t_wlast);
        if (wait_cycles > worst_write_wait) worst_write_wait = wait_cycles;
      end else begin
        model.read_done(t);
        wait_cycles = t.t_last - t.t_addr;
        if (wait_cycles > worst_read_wait) worst_read_wait = wait_cycles;
      end
      t.checked = 1;
    end
  endfunction

  function automatic void process_events();
    process_port(0);
    process_port(1);
  endfunction

  always @(negedge clk) process_events();

  // RESET RULES
  always @(posedge clk) begin
    if (rst_prev_low && !rst_n) begin
      if ({s_awready, s_wready, s_arready, s_bvalid, s_rvalid} != '0) begin
        tb_fail($sformatf(
                "AXI output high in reset: awready %b wready %b arready %b bvalid %b rvalid %b",
                s_awready,
                s_wready,
                s_arready,
                s_bvalid,
                s_rvalid
                ));
      end
      if (dfi_cs_n !== '1 || dfi_reset_n !== '0) begin
        tb_fail($sformatf("DFI active in reset: cs_n %b reset_n %b", dfi_cs_n, dfi_reset_n));
      end
    end
    if (rst_n && !host_allowed) begin
      if ((s_arvalid & s_arready) != '0 || (s_awvalid & s_awready) != '0 ||
          (s_wvalid & s_wready) != '0) begin
        tb_fail($sformatf(
                "host transfer accepted before normal mode was requested: ar %b aw %b w %b",
                s_arvalid & s_arready,
                s_awvalid & s_awready,
                s_wvalid & s_wready
                ));
      end
    end
    rst_prev_low = !rst_n;
  end

  // READ WAIT BOUND
  // Tests with the bound on send no error bursts, so its error burst term is zero here.
  localparam longint LAST_TERM = 226;  // from the command to the last R beat
  localparam int MAX_REFRESHES = 1024;

  function automatic longint quarter_up(input longint clocks);
    return (clocks + 3) / 4;
  endfunction

  // Timing fields the bound and its condition use, every other field zero
  function automatic mc_timing_t bound_fields(input mc_timing_t t);
    mc_timing_t fields;
    fields = '0;
    fields.cwl = t.cwl;
    fields.t_rcd = t.t_rcd;
    fields.t_rrd_s = t.t_rrd_s;
    fields.t_rrd_l = t.t_rrd_l;
    fields.t_faw = t.t_faw;
    fields.t_ccd_s = t.t_ccd_s;
    fields.t_ccd_l = t.t_ccd_l;
    fields.t_rp = t.t_rp;
    fields.t_ras = t.t_ras;
    fields.t_rc = t.t_rc;
    fields.t_rtp = t.t_rtp;
    fields.t_wr = t.t_wr;
    fields.t_rfc = t.t_rfc;
    fields.t_refi = t.t_refi;
    return fields;
  endfunction

  function automatic string bound_fields_text(input mc_timing_t t);
    return $sformatf(
        {
          "CWL %0d tRCD %0d tRP %0d tRAS %0d tRC %0d tRRD_S %0d tRRD_L %0d tFAW %0d tCCD_S %0d ",
          "tCCD_L %0d tRTP %0d tWR %0d tRFC %0d tREFI %0d"
        },
        t.cwl,
        t.t_rcd,
        t.t_rp,
        t.t_ras,
        t.t_rc,
        t.t_rrd_s,
        t.t_rrd_l,
        t.t_faw,
        t.t_ccd_s,
        t.t_ccd_l,
        t.t_rtp,
        t.t_wr,
        t.t_rfc,
        t.t_refi
    );
  endfunction

  function automatic longint most(input longint a, input longint b);
    return (a > b) ? a : b;
  endfunction

  // One row cycle of a bank in DRAM clocks, with its RD and next ACT each held back once by
  // commands to other banks
  function automatic longint row_cycle(input mc_timing_t t);
    longint ccd;
    longint act_gap;
    longint clocks;
    ccd = most(longint'(t.t_ccd_s), longint'(t.t_ccd_l));
    act_gap = most(most(longint'(t.t_rrd_s), longint'(t.t_rrd_l)), longint'(t.t_faw));
    clocks = most(longint'(t.t_rc), longint'(t.t_ras) + longint'(t.t_rp));
    clocks = most(clocks, longint'(t.t_rcd) + ccd + longint'(t.t_rtp) + longint'(t.t_rp));
    clocks = most(clocks, 12);
    return clocks + act_gap + 4;
  endfunction

  // Start of service: what holds the read's bank when it reaches the age limit, in cycles
  function automatic longint start_cycles(input mc_timing_t t);
    longint write_hold;
    write_hold = longint'(t.cwl) + 8 + longint'(t.t_wr) + longint'(t.t_rp);
    return quarter_up(most(row_cycle(t), write_hold)) + 3;
  endfunction

  // One refresh with the row cycle it can overtake, in controller cycles
  function automatic longint refresh_cycles(input mc_timing_t t);
    return quarter_up(longint'(t.t_rfc) + row_cycle(t)) + 1;
  endfunction

  // Condition on tREFI under which the bound holds
  function automatic bit bound_settings_ok(input mc_timing_t t);
    longint busy;
    busy = longint'(t.t_rfc);
    if (longint'(t.t_rc) > busy) busy = longint'(t.t_rc);
    if (longint'(t.t_rtp) + longint'(t.t_rp) > busy) busy = longint'(t.t_rtp) + longint'(t.t_rp);
    if (longint'(t.cwl) + 8 + longint'(t.t_wr) + longint'(t.t_rp) > busy) begin
      busy = longint'(t.cwl) + 8 + longint'(t.t_wr) + longint'(t.t_rp);
    end
    if (longint'(t.t_ras) + longint'(t.t_rp) > busy) busy = longint'(t.t_ras) + longint'(t.t_rp);
    return longint'(t.t_refi) >= 4 * (refresh_cycles(t) + quarter_up(busy) + 2);
  endfunction

  // Refreshes counted in the bound. n >= 2 + floor(4 B / tREFI) is tested as
  // 4 B < (n - 1) tREFI, which never holds at tREFI zero.
  function automatic int bound_refreshes(input mc_timing_t t, input longint age_limit);
    longint fixed;
    longint bound;
    string  fields;
    fixed = age_limit + 34 * quarter_up(row_cycle(t)) + start_cycles(t) + LAST_TERM;
    for (int n = 2; n <= MAX_REFRESHES; n++) begin
      bound = fixed + longint'(n) * refresh_cycles(t);
      if (4 * bound < (longint'(n) - 1) * longint'(t.t_refi)) return n;
    end
    fields = bound_fields_text(t);
    tb_fail($sformatf(
            "no refresh count up to %0d covers a read's wait, a refresh is too long for tREFI (%s)",
            MAX_REFRESHES,
            fields
            ));
    return MAX_REFRESHES;
  endfunction

  function automatic longint wait_bound(input mc_timing_t t, input longint age_limit);
    return age_limit + 34 * quarter_up(row_cycle(t)) + start_cycles(t) +
        longint'(bound_refreshes(t, age_limit)) * refresh_cycles(t) + LAST_TERM;
  endfunction

  function automatic longint read_wait_bound();
    return wait_bound(timing_now, longint'(age_limit_now));
  endfunction

  // WATCHDOG
  function automatic string port_report(input int port, input cml_mc_txn rd_out[$],
                                        input cml_mc_txn wr_out[$], input int unsigned queued_reads,
                                        input int unsigned queued_writes);
    string text;
    text = $sformatf(
        "port %0d: %0d reads taken, %0d reads and %0d writes waiting for AR or AW, %0d writes open",
        port,
        rd_out.size(),
        queued_reads,
        queued_writes,
        wr_out.size()
    );
    if (rd_out.size() > 0) text = {text, "\n  oldest read ", rd_out[0].describe()};
    if (wr_out.size() > 0) begin
      text = {
        text,
        $sformatf(
            "\n  oldest write %s AW %0d W %0d of %0d",
            wr_out[0].describe(),
            wr_out[0].addr_done,
            wr_out[0].w_sent,
            int'(wr_out[0].len) + 1
        )
      };
    end
    return text;
  endfunction

  function automatic string stall_report(input int port);
    string text;
    if (port == 0) begin
      text = port_report(0, u_axi0.rd_out, u_axi0.wr_out, u_axi0.ar_queue.size(),
                         u_axi0.aw_queue.size());
      text = {
        text,
        $sformatf(
            "\n  arvalid %b arready %b awvalid %b awready %b wvalid %b wready %b rvalid %b rready %b bvalid %b bready %b",
            s_arvalid[0],
            s_arready[0],
            s_awvalid[0],
            s_awready[0],
            s_wvalid[0],
            s_wready[0],
            s_rvalid[0],
            s_rready[0],
            s_bvalid[0],
            s_bready[0]
        )
      };
    end else begin
      text = port_report(1, u_axi1.rd_out, u_axi1.wr_out, u_axi1.ar_queue.size(),
                         u_axi1.aw_queue.size());
      text = {
        text,
        $sformatf(
            "\n  arvalid %b arready %b awvalid %b awready %b wvalid %b wready %b rvalid %b rready %b bvalid %b bready %b",
            s_arvalid[1],
            s_arready[1],
            s_awvalid[1],
            s_awready[1],
            s_wvalid[1],
            s_wready[1],
            s_rvalid[1],
            s_rready[1],
            s_bvalid[1],
            s_bready[1]
        )
      };
    end
    return text;
  endfunction

  always @(posedge clk) begin
    longint progress;
    longint age;
    int unsigned pending;
    if (watchdog_on && rst_n) begin
      pending  = u_axi0.pending() + u_axi1.pending();
      progress = u_axi0.last_progress;
      if (u_axi1.last_progress > progress) progress = u_axi1.last_progress;
      if (u_apb.last_transfer > progress) progress = u_apb.last_transfer;
      if (pending > 0 && cycle_count - progress > stall_limit) begin
        $display("%s", stall_report(0));
        $display("%s", stall_report(1));
        tb_fail($sformatf(
                "watchdog: no AXI or APB handshake for %0d cycles with %0d requests pending",
                stall_limit,
                pending
                ));
      end
      if (bound_on) begin
        if (!bound_settings_ok(timing_now)) begin
          tb_fail({
                  "read wait bound on at settings outside its condition on tREFI (",
                  bound_fields_text(timing_now),
                  ")"
                  });
        end
        foreach (u_axi0.rd_out[i]) begin
          age = cycle_count - u_axi0.rd_out[i].t_addr;
          if (age > bound_cycles) begin
            tb_fail(
                $sformatf(
                "%s waited %0d cycles, bound %0d", u_axi0.rd_out[i].describe(), age, bound_cycles));
          end
        end
        foreach (u_axi1.rd_out[i]) begin
          age = cycle_count - u_axi1.rd_out[i].t_addr;
          if (age > bound_cycles) begin
            tb_fail(
                $sformatf(
                "%s waited %0d cycles, bound %0d", u_axi1.rd_out[i].describe(), age, bound_cycles));
          end
        end
      end
    end
    if (cycle_count > cycle_limit) tb_fail($sformatf("test ran past %0d cycles", cycle_limit));
  end

  // TESTS
  `include "cml_mc_tb_tests.svh"

cml_mc_tb_runner runner;

  // DISPATCHER
  initial begin
    string name;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", name)) begin
      $display("FAIL none: no +test=<name> given");
      $fatal(1, "no test");
    end
    test_name = name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace_on = $test$plusargs("trace");
    void'($urandom(seed));
    channel = CHANNEL_W'($urandom());
    model = new(channel);
    timing_now = TIMING_RESET;
    age_limit_now = AGE_LIMIT_RESET;
    monitor_reset();
    runner = new();
    runner.run_test(name);
    runner.finish();
    $display("summary %s clears %0d worst-read-wait %0d worst-write-wait %0d", model.summary(),
             clear_count, worst_read_wait, worst_write_wait);
    $display("PASS %s", name);
    $finish;
  end

endmodule
