// DDR5 memory controller for one channel of two subchannels.
module cml_mc
  import cml_mc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [CHANNEL_W-1:0] i_channel,  // strap, bank-ID bits [7:6] of this channel

    // AXI4 SLAVES, ONE PER SUBCHANNEL
    input  logic   [SUBCH-1:0]                  i_s_awvalid,
    output logic   [SUBCH-1:0]                  o_s_awready,
    input  mc_id_t [SUBCH-1:0]                  i_s_awid,
    input  logic   [SUBCH-1:0][  MC_ADDR_W-1:0] i_s_awaddr,
    input  logic   [SUBCH-1:0][   MC_LEN_W-1:0] i_s_awlen,
    input  logic   [SUBCH-1:0][            2:0] i_s_awsize,
    input  logic   [SUBCH-1:0][            1:0] i_s_awburst,

    input  logic        [SUBCH-1:0]                i_s_wvalid,
    output logic        [SUBCH-1:0]                o_s_wready,
    input  logic        [SUBCH-1:0][MC_DATA_W-1:0] i_s_wdata,
    input  logic        [SUBCH-1:0][MC_STRB_W-1:0] i_s_wstrb,
    input  logic        [SUBCH-1:0]                i_s_wlast,
    input  beat_flags_t [SUBCH-1:0]                i_s_wuser,

    output logic   [SUBCH-1:0]      o_s_bvalid,
    input  logic   [SUBCH-1:0]      i_s_bready,
    output mc_id_t [SUBCH-1:0]      o_s_bid,
    output logic   [SUBCH-1:0][1:0] o_s_bresp,

    input  logic   [SUBCH-1:0]                i_s_arvalid,
    output logic   [SUBCH-1:0]                o_s_arready,
    input  mc_id_t [SUBCH-1:0]                i_s_arid,
    input  logic   [SUBCH-1:0][MC_ADDR_W-1:0] i_s_araddr,
    input  logic   [SUBCH-1:0][ MC_LEN_W-1:0] i_s_arlen,
    input  logic   [SUBCH-1:0][          2:0] i_s_arsize,
    input  logic   [SUBCH-1:0][          1:0] i_s_arburst,

    output logic        [SUBCH-1:0]                o_s_rvalid,
    input  logic        [SUBCH-1:0]                i_s_rready,
    output mc_id_t      [SUBCH-1:0]                o_s_rid,
    output logic        [SUBCH-1:0][MC_DATA_W-1:0] o_s_rdata,
    output logic        [SUBCH-1:0][          1:0] o_s_rresp,
    output logic        [SUBCH-1:0]                o_s_rlast,
    output beat_flags_t [SUBCH-1:0]                o_s_ruser,

    // APB
    input  logic                     i_psel,
    input  logic                     i_penable,
    input  logic                     i_pwrite,
    input  logic [MC_APB_ADDR_W-1:0] i_paddr,
    input  logic [MC_APB_DATA_W-1:0] i_pwdata,
    output logic [MC_APB_DATA_W-1:0] o_prdata,
    output logic                     o_pready,
    output logic                     o_pslverr,

    // DFI 5.0, ONE PER SUBCHANNEL, FOUR PHASES A CYCLE
    output logic [SUBCH-1:0]                            o_dfi_reset_n,
    output logic [SUBCH-1:0][PHASES-1:0][ DFI_CA_W-1:0] o_dfi_address,
    output logic [SUBCH-1:0][PHASES-1:0]                o_dfi_cs_n,
    output logic [SUBCH-1:0][PHASES-1:0]                o_dfi_wrdata_en,
    output logic [SUBCH-1:0][PHASES-1:0][DFI_DATA_W-1:0] o_dfi_wrdata,
    output logic [SUBCH-1:0][PHASES-1:0]                o_dfi_rddata_en,
    input  logic [SUBCH-1:0][PHASES-1:0][DFI_DATA_W-1:0] i_dfi_rddata,
    input  logic [SUBCH-1:0][PHASES-1:0]                i_dfi_rddata_valid,
    output logic [SUBCH-1:0]                            o_dfi_init_start,
    input  logic [SUBCH-1:0]                            i_dfi_init_complete,
    output logic [SUBCH-1:0]                            o_dfi_ctrlupd_req,
    input  logic [SUBCH-1:0]                            i_dfi_ctrlupd_ack,
    input  logic [SUBCH-1:0]                            i_dfi_phyupd_req,
    input  logic [SUBCH-1:0][                      1:0] i_dfi_phyupd_type,
    output logic [SUBCH-1:0]                            o_dfi_phyupd_ack,
    input  logic [SUBCH-1:0][PHASES-1:0]                i_dfi_alert_n,

    // BANK CLEARS TO THE SLICES, IN THE SLICE'S CLEAR FORMAT
    output logic        o_clear_valid,
    output clear_bank_t o_clear_bank,

    output logic o_irq
);

  // CONFIGURATION
  mc_cfg_t cfg;

  logic        [SUBCH-1:0] sw_cmd_valid;
  sw_cmd_t     [SUBCH-1:0] sw_cmd;
  logic        [SUBCH-1:0] sw_cmd_done;
  logic        [SUBCH-1:0] mrr_valid;
  logic        [SUBCH-1:0][7:0] mrr_data;
  logic                    dfi_reset_n;
  logic                    init_start;
  logic        [SUBCH-1:0] init_complete;

  // BANK CLEARS OF EACH SUBCHANNEL
  logic   [SUBCH-1:0] sub_clear_valid;
  dbank_t [SUBCH-1:0] sub_clear_bank;

  // EVENTS TO THE REGISTERS
  ecc_event_t [SUBCH-1:0] ecc_event;
  logic       [SUBCH-1:0] rfm_event;
  logic       [SUBCH-1:0] rfm_forced_event;
  logic       [SUBCH-1:0] backoff_event;
  logic       [SUBCH-1:0] scrub_line;
  logic                   scrub_pass;
  logic       [SUBCH-1:0] scrub_writeback;
  logic       [SUBCH-1:0] scrub_cancel;
  logic       [SUBCH-1:0] scrub_drop;

  // SCRUB
  logic       [SUBCH-1:0] scrub_valid;
  dram_addr_t [SUBCH-1:0] scrub_addr;
  logic       [SUBCH-1:0] scrub_ready;
  logic       [SUBCH-1:0] scrub_lookup_hit;
  logic       [SUBCH-1:0] host_write_valid;
  dram_addr_t [SUBCH-1:0] host_write_addr;
  logic       [SUBCH-1:0] sub_rd_beat_valid;
  rd_beat_t   [SUBCH-1:0] sub_rd_beat;
  logic       [SUBCH-1:0] wb_valid;
  wr_req_t    [SUBCH-1:0] wb_req;
  logic       [SUBCH-1:0] wb_ready;

  cml_mc_csr u_csr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_channel      (i_channel),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .o_prdata       (o_prdata),
      .o_pready       (o_pready),
      .o_pslverr      (o_pslverr),
      .o_cfg          (cfg),
      .o_sw_cmd_valid (sw_cmd_valid),
      .o_sw_cmd       (sw_cmd),
      .i_sw_cmd_done  (sw_cmd_done),
      .i_mrr_valid    (mrr_valid),
      .i_mrr_data     (mrr_data),
      .o_dfi_reset_n  (dfi_reset_n),
      .o_init_start   (init_start),
      .i_init_complete(init_complete),
      .i_ecc_event       (ecc_event),
      .i_rfm_event       (rfm_event),
      .i_rfm_forced_event(rfm_forced_event),
      .i_backoff_event   (backoff_event),
      .i_scrub_line      (scrub_line),
      .i_scrub_pass      (scrub_pass),
      .i_scrub_writeback (scrub_writeback),
      .i_scrub_cancel    (scrub_cancel),
      .i_scrub_drop      (scrub_drop),
      .o_irq          (o_irq)
  );

  for (genvar s = 0; s < SUBCH; s++) begin : g_sub
    // HOST TO QUEUES
    logic       rd_push;
    rd_req_t    rd_req;
    logic       rd_fwd;
    wrq_idx_t   rd_fwd_entry;
    logic       host_space;
    logic       host_space2;
    logic       lookup_hit;
    wrq_idx_t   lookup_entry;
    logic       wr_valid;
    wr_req_t    wr_req;
    logic       wr_ready;

    // READ RETURN
    logic       ret_alloc_valid;
    ret_alloc_t ret_alloc;
    logic       copy_valid;
    ret_write_t copy;
    logic       copy_ready;
    logic       ret_free;
    logic       copy_req_valid;
    wrq_idx_t   copy_req_entry;
    ret_idx_t   copy_req_slot;

    // WRITE QUEUE LOOK-UP
    // A scrub push never meets a host push, so the scrub address uses the look-up port in
    // the other cycles. Only a host read counts a copy.
    logic       host_lookup;
    logic       lookup_valid;
    dram_addr_t lookup_addr;
    assign host_lookup = rd_push && rd_req.resp == MC_RESP_OKAY;
    assign lookup_valid = host_lookup || (scrub_valid[s] && scrub_ready[s]);
    assign lookup_addr = rd_push ? rd_req.addr : scrub_addr[s];
    assign scrub_lookup_hit[s] = lookup_hit;
    assign host_write_valid[s] = wr_valid && wr_ready;
    assign host_write_addr[s] = wr_req.addr;

    // DFI UPDATES AND ALERTS
    logic       alert;
    logic       upd_req;
    logic       upd_grant;
    logic       refresh_gap;

    // READ-MODIFY-WRITE READS
    logic       rmw_valid;
    dram_addr_t rmw_addr;
    wrq_idx_t   rmw_entry;
    logic       rmw_ready;
    logic       rmw_next_valid;
    dbank_t     rmw_next_bank;
    logic [WRQ_ENTRIES-1:0] wrq_data_ready;

    // SCHEDULER AND QUEUES
    bank_event_t              bank_event;
    logic        [DBANKS-1:0] open_valid;
    row_t        [DBANKS-1:0] open_row;
    logic        [DBANKS-1:0] can_act;
    logic        [DBANKS-1:0] can_pre;
    logic        [DBANKS-1:0] can_rd;
    logic        [DBANKS-1:0] can_wr;
    logic                     write_mode;
    logic                     slot_free;
    ret_idx_t                 issue_slot;
    q_pick_t                  rdq_pick;
    q_issue_t                 rdq_issue;
    logic        [DBANKS-1:0] rdq_hit_pending;
    logic                     rdq_host_waiting;
    logic                     rdq_over_age;
    q_pick_t                  wrq_pick;
    q_issue_t                 wrq_issue;
    logic        [DBANKS-1:0] wrq_hit_pending;
    logic        [WRQ_W:0]    wrq_count;

    // DFI UNIT
    dram_cmd_t  cmd;
    logic       wr_beat_valid;
    wr_beat_t   wr_beat;
    logic       rd_beat_valid;
    rd_beat_t   rd_beat;

    assign sub_rd_beat_valid[s] = rd_beat_valid;
    assign sub_rd_beat[s] = rd_beat;

    cml_mc_host #(
        .SUBCH_ID(s)
    ) u_host (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_cfg            (cfg),
        .i_s_awvalid      (i_s_awvalid[s]),
        .o_s_awready      (o_s_awready[s]),
        .i_s_awid         (i_s_awid[s]),
        .i_s_awaddr       (i_s_awaddr[s]),
        .i_s_awlen        (i_s_awlen[s]),
        .i_s_awsize       (i_s_awsize[s]),
        .i_s_awburst      (i_s_awburst[s]),
        .i_s_wvalid       (i_s_wvalid[s]),
        .o_s_wready       (o_s_wready[s]),
        .i_s_wdata        (i_s_wdata[s]),
        .i_s_wstrb        (i_s_wstrb[s]),
        .i_s_wlast        (i_s_wlast[s]),
        .i_s_wuser        (i_s_wuser[s]),
        .o_s_bvalid       (o_s_bvalid[s]),
        .i_s_bready       (i_s_bready[s]),
        .o_s_bid          (o_s_bid[s]),
        .o_s_bresp        (o_s_bresp[s]),
        .i_s_arvalid      (i_s_arvalid[s]),
        .o_s_arready      (o_s_arready[s]),
        .i_s_arid         (i_s_arid[s]),
        .i_s_araddr       (i_s_araddr[s]),
        .i_s_arlen        (i_s_arlen[s]),
        .i_s_arsize       (i_s_arsize[s]),
        .i_s_arburst      (i_s_arburst[s]),
        .o_s_rvalid       (o_s_rvalid[s]),
        .i_s_rready       (i_s_rready[s]),
        .o_s_rid          (o_s_rid[s]),
        .o_s_rdata        (o_s_rdata[s]),
        .o_s_rresp        (o_s_rresp[s]),
        .o_s_rlast        (o_s_rlast[s]),
        .o_s_ruser        (o_s_ruser[s]),
        .o_rd_push        (rd_push),
        .o_rd_req         (rd_req),
        .o_rd_fwd         (rd_fwd),
        .o_rd_fwd_entry   (rd_fwd_entry),
        .i_host_space     (host_space),
        .i_host_space2    (host_space2),
        .i_lookup_hit     (lookup_hit),
        .i_lookup_entry   (lookup_entry),
        .o_wr_valid       (wr_valid),
        .o_wr_req         (wr_req),
        .i_wr_ready       (wr_ready),
        .i_ret_alloc_valid(ret_alloc_valid),
        .i_ret_alloc      (ret_alloc),
        .i_rd_beat_valid  (rd_beat_valid),
        .i_rd_beat        (rd_beat),
        .i_copy_valid     (copy_valid),
        .i_copy           (copy),
        .o_copy_ready     (copy_ready),
        .o_ret_free       (ret_free)
    );

    cml_mc_rdq u_rdq (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_cfg             (cfg),
        .i_push            (rd_push),
        .i_push_req        (rd_req),
        .i_push_fwd        (rd_fwd),
        .i_push_fwd_entry  (rd_fwd_entry),
        .o_host_space      (host_space),
        .o_host_space2     (host_space2),
        .i_rmw_valid       (rmw_valid),
        .i_rmw_addr        (rmw_addr),
        .i_rmw_entry       (rmw_entry),
        .o_rmw_ready       (rmw_ready),
        .i_rmw_next_valid  (rmw_next_valid),
        .i_rmw_next_bank   (rmw_next_bank),
        .i_scrub_valid     (scrub_valid[s]),
        .i_scrub_addr      (scrub_addr[s]),
        .o_scrub_ready     (scrub_ready[s]),
        .i_wrq_data_ready  (wrq_data_ready),
        .i_bank_event      (bank_event),
        .i_open_valid      (open_valid),
        .i_open_row        (open_row),
        .i_can_act         (can_act),
        .i_can_pre         (can_pre),
        .i_can_cas         (can_rd),
        .i_write_mode      (write_mode),
        .i_slot_free       (slot_free),
        .o_pick            (rdq_pick),
        .o_hit_pending     (rdq_hit_pending),
        .o_host_waiting    (rdq_host_waiting),
        .o_over_age        (rdq_over_age),
        .i_issue           (rdq_issue),
        .i_issue_slot      (issue_slot),
        .o_ret_alloc_valid (ret_alloc_valid),
        .o_ret_alloc       (ret_alloc),
        .o_copy_valid      (copy_req_valid),
        .o_copy_entry      (copy_req_entry),
        .o_copy_slot       (copy_req_slot)
    );

    cml_mc_wrq u_wrq (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_cfg           (cfg),
        .i_wr_valid      (wr_valid),
        .i_wr_req        (wr_req),
        .o_wr_ready      (wr_ready),
        .i_wb_valid      (wb_valid[s]),
        .i_wb_req        (wb_req[s]),
        .o_wb_ready      (wb_ready[s]),
        .i_lookup_valid  (lookup_valid),
        .i_lookup_addr   (lookup_addr),
        .i_lookup_count  (host_lookup),
        .o_lookup_hit    (lookup_hit),
        .o_lookup_entry  (lookup_entry),
        .o_data_ready    (wrq_data_ready),
        .i_copy_valid    (copy_req_valid),
        .i_copy_entry    (copy_req_entry),
        .i_copy_slot     (copy_req_slot),
        .o_copy_valid    (copy_valid),
        .o_copy          (copy),
        .i_copy_ready    (copy_ready),
        .o_rmw_valid     (rmw_valid),
        .o_rmw_addr      (rmw_addr),
        .o_rmw_entry     (rmw_entry),
        .i_rmw_ready     (rmw_ready),
        .o_rmw_next_valid(rmw_next_valid),
        .o_rmw_next_bank (rmw_next_bank),
        .i_rd_beat_valid (rd_beat_valid),
        .i_rd_beat       (rd_beat),
        .i_bank_event    (bank_event),
        .i_open_valid    (open_valid),
        .i_open_row      (open_row),
        .i_can_act       (can_act),
        .i_can_pre       (can_pre),
        .i_can_cas       (can_wr),
        .i_write_mode    (write_mode),
        .o_pick          (wrq_pick),
        .o_hit_pending   (wrq_hit_pending),
        .o_count         (wrq_count),
        .i_issue         (wrq_issue),
        .o_wr_beat_valid (wr_beat_valid),
        .o_wr_beat       (wr_beat),
        .o_clear_valid   (sub_clear_valid[s]),
        .o_clear_bank    (sub_clear_bank[s])
    );

    cml_mc_sched u_sched (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_cfg             (cfg),
        .i_dfi_ready       (init_complete[s]),
        .i_dfi_reset_n     (dfi_reset_n),
        .i_sw_cmd_valid    (sw_cmd_valid[s]),
        .i_sw_cmd          (sw_cmd[s]),
        .o_sw_cmd_done     (sw_cmd_done[s]),
        .i_rdq_pick        (rdq_pick),
        .i_rdq_hit_pending (rdq_hit_pending),
        .i_rdq_host_waiting(rdq_host_waiting),
        .i_rdq_over_age    (rdq_over_age),
        .o_rdq_issue       (rdq_issue),
        .o_issue_slot      (issue_slot),
        .i_wrq_pick        (wrq_pick),
        .i_wrq_hit_pending (wrq_hit_pending),
        .i_wrq_count       (wrq_count),
        .o_wrq_issue       (wrq_issue),
        .o_bank_event      (bank_event),
        .o_open_valid      (open_valid),
        .o_open_row        (open_row),
        .o_can_act         (can_act),
        .o_can_pre         (can_pre),
        .o_can_rd          (can_rd),
        .o_can_wr          (can_wr),
        .o_write_mode      (write_mode),
        .o_slot_free       (slot_free),
        .i_ret_free        (ret_free),
        .i_alert           (alert),
        .i_upd_req         (upd_req),
        .o_upd_grant       (upd_grant),
        .o_refresh_gap     (refresh_gap),
        .o_rfm_event       (rfm_event[s]),
        .o_rfm_forced_event(rfm_forced_event[s]),
        .o_backoff_event   (backoff_event[s]),
        .o_cmd             (cmd)
    );

    cml_mc_dfi #(
        .SUBCH_ID(s)
    ) u_dfi (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_cfg              (cfg),
        .i_cmd              (cmd),
        .i_wr_beat_valid    (wr_beat_valid),
        .i_wr_beat          (wr_beat),
        .o_rd_beat_valid    (rd_beat_valid),
        .o_rd_beat          (rd_beat),
        .o_ecc_event        (ecc_event[s]),
        .o_alert            (alert),
        .o_upd_req          (upd_req),
        .i_upd_grant        (upd_grant),
        .i_refresh_gap      (refresh_gap),
        .o_mrr_valid        (mrr_valid[s]),
        .o_mrr_data         (mrr_data[s]),
        .i_dfi_reset_n      (dfi_reset_n),
        .i_init_start       (init_start),
        .o_init_complete    (init_complete[s]),
        .o_dfi_reset_n      (o_dfi_reset_n[s]),
        .o_dfi_address      (o_dfi_address[s]),
        .o_dfi_cs_n         (o_dfi_cs_n[s]),
        .o_dfi_wrdata_en    (o_dfi_wrdata_en[s]),
        .o_dfi_wrdata       (o_dfi_wrdata[s]),
        .o_dfi_rddata_en    (o_dfi_rddata_en[s]),
        .i_dfi_rddata       (i_dfi_rddata[s]),
        .i_dfi_rddata_valid (i_dfi_rddata_valid[s]),
        .o_dfi_init_start   (o_dfi_init_start[s]),
        .i_dfi_init_complete(i_dfi_init_complete[s]),
        .o_dfi_ctrlupd_req  (o_dfi_ctrlupd_req[s]),
        .i_dfi_ctrlupd_ack  (i_dfi_ctrlupd_ack[s]),
        .i_dfi_phyupd_req   (i_dfi_phyupd_req[s]),
        .i_dfi_phyupd_type  (i_dfi_phyupd_type[s]),
        .o_dfi_phyupd_ack   (o_dfi_phyupd_ack[s]),
        .i_dfi_alert_n      (i_dfi_alert_n[s])
    );
  end

  // PATROL AND DEMAND SCRUB
  cml_mc_scrub u_scrub (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .o_scrub_valid     (scrub_valid),
      .o_scrub_addr      (scrub_addr),
      .i_scrub_ready     (scrub_ready),
      .i_lookup_hit      (scrub_lookup_hit),
      .i_host_write_valid(host_write_valid),
      .i_host_write_addr (host_write_addr),
      .i_rd_beat_valid   (sub_rd_beat_valid),
      .i_rd_beat         (sub_rd_beat),
      .i_ecc_event       (ecc_event),
      .o_wb_valid        (wb_valid),
      .o_wb_req          (wb_req),
      .i_wb_ready        (wb_ready),
      .o_scrub_line      (scrub_line),
      .o_scrub_pass      (scrub_pass),
      .o_scrub_writeback (scrub_writeback),
      .o_scrub_cancel    (scrub_cancel),
      .o_scrub_drop      (scrub_drop)
  );

  // BANK CLEAR MERGE
  cml_mc_clear_merge u_clear_merge (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear_valid(sub_clear_valid),
      .i_clear_bank (sub_clear_bank),
      .o_clear_valid(o_clear_valid),
      .o_clear_bank (o_clear_bank)
  );

endmodule
