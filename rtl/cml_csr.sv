// APB registers, maintenance sequencer, error log and interrupt.
module cml_csr
  import cml_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // APB
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // CONFIGURATION
    output logic                     o_search_disable,
    output hash_mask_t [ BANK_W-1:0] o_hash_mask,
    output logic       [SWEEP_W-1:0] o_sweep_interval,

    // MAINTENANCE
    output logic                            o_maint_valid,
    output maint_req_t                      o_maint,
    input  logic                            i_maint_accept,
    input  logic                            i_maint_done_valid,
    input  maint_result_t                   i_maint_result,
    input  logic          [WBQ_ENTRIES-1:0] i_wbq_occupied,
    input  logic                            i_wbq_b_done_valid,
    input  wbq_idx_t                        i_wbq_b_done_idx,
    input  logic                            i_wbq_b_done_err,

    // ERRORS AND INTERRUPT
    input  err_event_t [ERR_SOURCES-1:0] i_err,
    output logic                         o_irq
);

  // REGISTER OFFSETS
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_SETWAY_CTRL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_SETWAY_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_CLEANALL_CTRL = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_CLEANALL_STATUS = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_INFO = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_LINE_LO = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_LINE_HI = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_COUNT = 12'h03C;

  localparam logic [15:0] ID_PART = 16'h4C4C;
  localparam logic [3:0] ID_MAJOR = 4'd1;
  localparam logic [3:0] ID_MINOR = 4'd0;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned EVENTS_W = $clog2(ERR_SOURCES + 1);
  localparam int unsigned IRQ_W = 4;
  localparam int unsigned IRQ_CE = 0;
  localparam int unsigned IRQ_UE = 1;
  localparam int unsigned IRQ_CLEANALL = 2;
  localparam int unsigned IRQ_SETWAY = 3;

  // STATE
  logic       [     IRQ_W-1:0] irq_status_r;
  logic       [     IRQ_W-1:0] irq_enable_r;
  logic                        log_valid_r;
  logic                        log_overflow_r;
  err_kind_e                   log_kind_r;
  way_t                        log_way_r;
  line_addr_t                  log_line_r;
  logic       [   COUNT_W-1:0] ce_count_r;
  logic       [   COUNT_W-1:0] ue_count_r;
  logic                        irq_r;

  // MAINTENANCE
  maint_req_t                  setway_r;
  logic                        setway_go;
  logic                        cleanall_go;
  logic                        setway_busy;
  logic                        setway_fail;
  logic                        setway_done;
  logic                        cleanall_busy;
  logic                        cleanall_fail;
  logic                        cleanall_done;
  logic                        cleanall_ended_r;

  // APB DECODE
  logic                        access;
  logic                        write;
  logic                        mapped;
  logic       [APB_ADDR_W-1:0] word_addr;
  logic       [APB_DATA_W-1:0] csr_rdata;
  logic                        csr_mapped;

  assign access    = i_psel && i_penable && i_init_done;
  assign write     = access && i_pwrite;
  // PADDR[1:0] carry no meaning on a 32-bit register file
  assign word_addr = {i_paddr[APB_ADDR_W-1:2], 2'b00};

  always_comb begin
    csr_mapped = 1'b1;
    csr_rdata  = '0;
    unique case (word_addr)
      ADDR_ID: csr_rdata = {ID_PART, ID_MAJOR, ID_MINOR, 3'b000, 5'(SET_W)};
      ADDR_SETWAY_CTRL:
      csr_rdata = {7'b0, setway_r.invalidate, 4'b0, setway_r.way, (16 - SET_W)'(0), setway_r.set};
      ADDR_SETWAY_STATUS: csr_rdata = {30'b0, setway_fail, setway_busy};
      ADDR_CLEANALL_CTRL: csr_rdata = '0;
      ADDR_CLEANALL_STATUS: csr_rdata = {29'b0, cleanall_fail, cleanall_ended_r, cleanall_busy};
      ADDR_IRQ_STATUS: csr_rdata = {{(APB_DATA_W - IRQ_W) {1'b0}}, irq_status_r};
      ADDR_IRQ_ENABLE: csr_rdata = {{(APB_DATA_W - IRQ_W) {1'b0}}, irq_enable_r};
      ADDR_ERR_INFO: csr_rdata = {20'b0, log_way_r, log_kind_r, 2'b00, log_overflow_r, log_valid_r};
      ADDR_ERR_LINE_LO: csr_rdata = log_line_r[31:0];
      ADDR_ERR_LINE_HI: csr_rdata = {24'b0, log_line_r[LINE_W-1:32]};
      ADDR_ERR_COUNT: csr_rdata = {ue_count_r, ce_count_r};
      default: csr_mapped = 1'b0;
    endcase
  end

  // BANK TRACKER, HASH AND SEARCH REGISTERS
  // CTRL, SWEEP and the hash masks sit in their own module, so that synthesis
  // counts them with the logic they configure. Their read data joins there.
  cml_csr_bank u_bank (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_write         (write),
      .i_word_addr     (word_addr),
      .i_pwdata        (i_pwdata),
      .i_csr_rdata     (csr_rdata),
      .i_csr_mapped    (csr_mapped),
      .o_prdata        (o_prdata),
      .o_mapped        (mapped),
      .o_search_disable(o_search_disable),
      .o_hash_mask     (o_hash_mask),
      .o_sweep_interval(o_sweep_interval)
  );

  assign o_pready  = i_init_done;
  assign o_pslverr = access && !mapped;

  // ERROR EVENTS
  logic                      event_any;
  logic       [EVENTS_W-1:0] event_count;
  logic       [EVENTS_W-1:0] ce_events;
  logic       [EVENTS_W-1:0] ue_events;
  logic                      event_ce;
  logic                      event_ue;
  err_event_t                event_first;
  logic                      count_clear;
  logic       [   COUNT_W:0] ce_sum;
  logic       [   COUNT_W:0] ue_sum;
  logic       [ COUNT_W-1:0] ce_count_nxt;
  logic       [ COUNT_W-1:0] ue_count_nxt;

  function automatic logic is_correctable(input err_kind_e kind);
    return (kind == ERR_TAG_CE) || (kind == ERR_DATA_CE) || (kind == ERR_WB_CE);
  endfunction

  // The lowest source wins the log, so the loop runs from the highest down.
  always_comb begin
    event_first = '0;
    ce_events   = '0;
    ue_events   = '0;
    for (int source = ERR_SOURCES - 1; source >= 0; source--) begin
      if (i_err[source].valid && i_err[source].kind != ERR_NONE) begin
        event_first = i_err[source];
        if (is_correctable(i_err[source].kind)) ce_events = ce_events + 1'b1;
        else ue_events = ue_events + 1'b1;
      end
    end
  end

  assign event_count  = ce_events + ue_events;
  assign event_any    = event_count != '0;
  assign event_ce     = ce_events != '0;
  assign event_ue     = ue_events != '0;

  // Saturating counts. A write clears them before the events of its own cycle are added.
  assign count_clear  = write && word_addr == ADDR_ERR_COUNT;
  assign ce_sum       = (count_clear ? '0 : {1'b0, ce_count_r}) + (COUNT_W + 1)'(ce_events);
  assign ue_sum       = (count_clear ? '0 : {1'b0, ue_count_r}) + (COUNT_W + 1)'(ue_events);
  assign ce_count_nxt = ce_sum[COUNT_W] ? '1 : ce_sum[COUNT_W-1:0];
  assign ue_count_nxt = ue_sum[COUNT_W] ? '1 : ue_sum[COUNT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r   <= '0;
      irq_enable_r   <= '0;
      log_valid_r    <= 1'b0;
      log_overflow_r <= 1'b0;
      log_kind_r     <= ERR_NONE;
      log_way_r      <= '0;
      log_line_r     <= '0;
      ce_count_r     <= '0;
      ue_count_r     <= '0;
      irq_r          <= 1'b0;
    end else begin
      if (write && word_addr == ADDR_IRQ_ENABLE) irq_enable_r <= i_pwdata[IRQ_W-1:0];

      // interrupt status
      if (write && word_addr == ADDR_IRQ_STATUS)
        irq_status_r <= irq_status_r & ~i_pwdata[IRQ_W-1:0];
      if (event_ce) irq_status_r[IRQ_CE] <= 1'b1;
      if (event_ue) irq_status_r[IRQ_UE] <= 1'b1;
      if (cleanall_done) irq_status_r[IRQ_CLEANALL] <= 1'b1;
      if (setway_done) irq_status_r[IRQ_SETWAY] <= 1'b1;

      // first error log
      if (write && word_addr == ADDR_ERR_INFO && i_pwdata[0]) begin
        log_valid_r    <= 1'b0;
        log_overflow_r <= 1'b0;
        log_kind_r     <= ERR_NONE;
        log_way_r      <= '0;
        log_line_r     <= '0;
      end
      if (event_any) begin
        if (!log_valid_r || (write && word_addr == ADDR_ERR_INFO && i_pwdata[0])) begin
          log_valid_r    <= 1'b1;
          log_overflow_r <= event_count > EVENTS_W'(1);
          log_kind_r     <= event_first.kind;
          log_way_r      <= event_first.way;
          log_line_r     <= event_first.line;
        end else begin
          log_overflow_r <= 1'b1;
        end
      end

      ce_count_r <= ce_count_nxt;
      ue_count_r <= ue_count_nxt;

      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_irq = irq_r;

  // MAINTENANCE SEQUENCER
  // A GO while an operation runs is ignored, and so is the whole SETWAY_CTRL write.
  assign setway_go   = write && word_addr == ADDR_SETWAY_CTRL && i_pwdata[31] && !setway_busy &&
      !cleanall_busy;
  assign cleanall_go = write && word_addr == ADDR_CLEANALL_CTRL && i_pwdata[0] && !setway_busy &&
      !cleanall_busy;

  cml_csr_maint u_maint (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_setway_go(setway_go),
      .i_setway('{invalidate: i_pwdata[24], set: i_pwdata[SET_W-1:0], way: i_pwdata[19:16]}),
      .i_cleanall_go(cleanall_go),
      .o_setway_busy(setway_busy),
      .o_setway_fail(setway_fail),
      .o_setway_done(setway_done),
      .o_cleanall_busy(cleanall_busy),
      .o_cleanall_fail(cleanall_fail),
      .o_cleanall_done(cleanall_done),
      .o_maint_valid(o_maint_valid),
      .o_maint(o_maint),
      .i_maint_accept(i_maint_accept),
      .i_maint_done_valid(i_maint_done_valid),
      .i_maint_result(i_maint_result),
      .i_wbq_occupied(i_wbq_occupied),
      .i_wbq_b_done_valid(i_wbq_b_done_valid),
      .i_wbq_b_done_idx(i_wbq_b_done_idx),
      .i_wbq_b_done_err(i_wbq_b_done_err)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setway_r         <= '0;
      cleanall_ended_r <= 1'b0;
    end else begin
      if (write && word_addr == ADDR_SETWAY_CTRL && !setway_busy && !cleanall_busy) begin
        setway_r <= '{invalidate: i_pwdata[24], set: i_pwdata[SET_W-1:0], way: i_pwdata[19:16]};
      end
      if (cleanall_go) cleanall_ended_r <= 1'b0;
      else if (cleanall_done) cleanall_ended_r <= 1'b1;
    end
  end

  logic unused_bits;
  assign unused_bits = ^{event_first.valid, i_paddr[1:0]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pready_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !o_pready);
`endif

endmodule
