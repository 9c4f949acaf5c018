// Command scheduler of one subchannel.
module cml_mc_sched
  import cml_mc_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input mc_cfg_t i_cfg,
    input logic    i_dfi_ready,    // DFI init complete
    input logic    i_dfi_reset_n,  // DFI_CTRL.dfi_reset_n, on the DFI one cycle later

    // SOFTWARE COMMANDS
    input  logic    i_sw_cmd_valid,
    input  sw_cmd_t i_sw_cmd,
    output logic    o_sw_cmd_done,

    // QUEUES
    input  q_pick_t               i_rdq_pick,
    input  logic     [DBANKS-1:0] i_rdq_hit_pending,
    input  logic                  i_rdq_host_waiting,
    input  logic                  i_rdq_over_age,
    output q_issue_t              o_rdq_issue,
    output ret_idx_t              o_issue_slot,
    input  q_pick_t               i_wrq_pick,
    input  logic     [DBANKS-1:0] i_wrq_hit_pending,
    input  logic     [   WRQ_W:0] i_wrq_count,
    output q_issue_t              o_wrq_issue,

    // BANK STATE
    output bank_event_t              o_bank_event,
    output logic        [DBANKS-1:0] o_open_valid,
    output row_t        [DBANKS-1:0] o_open_row,
    output logic        [DBANKS-1:0] o_can_act,
    output logic        [DBANKS-1:0] o_can_pre,
    output logic        [DBANKS-1:0] o_can_rd,
    output logic        [DBANKS-1:0] o_can_wr,
    output logic                     o_write_mode,

    // READ RETURN CREDITS
    output logic o_slot_free,
    input  logic i_ret_free,

    // REFRESH MANAGEMENT AND DFI UPDATES
    input  logic i_alert,
    input  logic i_upd_req,
    output logic o_upd_grant,
    output logic o_refresh_gap,
    output logic o_rfm_event,
    output logic o_rfm_forced_event,
    output logic o_backoff_event,

    output dram_cmd_t o_cmd
);

  localparam int unsigned OWED_W = 4;
  localparam logic signed [OWED_W-1:0] OWED_LIMIT = OWED_W'(REF_POSTPONE_MAX);
  localparam logic signed [OWED_W-1:0] OWED_GRANT = OWED_W'(REF_POSTPONE_MAX - 1);
  localparam int unsigned GAP_W = 9;
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PHASES - 1);

  // MODE AND RESERVATION STATE
  logic dfi_ready;  // DRAM out of reset and DFI init complete
  logic dfi_ready_r;
  logic dfi_live;  // commands may be chosen in this cycle
  logic reserve_r;  // phase 0 holds the second clock of the last command
  logic drain_r;

  assign dfi_ready = i_dfi_ready && i_dfi_reset_n;
  assign dfi_live  = dfi_ready_r && i_dfi_reset_n;

  // TIMING
  logic [DBANKS-1:0] open_nxt;
  logic queue_allow_nxt;
  logic [DBANKS-1:0][PHASE_W-1:0] act_phase;
  logic [DBANKS-1:0][PHASE_W-1:0] pre_phase;
  logic [DBANKS-1:0][PHASE_W-1:0] rd_phase;
  logic [DBANKS-1:0][PHASE_W-1:0] wr_phase;
  logic preab_ok;
  logic [PHASE_W-1:0] preab_phase;
  logic precharged;
  logic idle_ok;
  logic [PHASE_W-1:0] idle_phase;
  logic any_ok;
  logic [PHASE_W-1:0] any_phase;
  logic [DBANKS-1:0] pre_ok;
  logic [(1<<BA_W)-1:0] sb_ok;
  logic [(1<<BA_W)-1:0][PHASE_W-1:0] sb_phase;
  logic [DBANKS-1:0] act_block_nxt;
  logic [DBANKS-1:0] bank_hold_nxt;

  logic issue_valid;
  dram_cmd_e issue_cmd;
  logic [PHASE_W-1:0] issue_phase;
  dram_addr_t issue_addr;

  cml_mc_sched_timing u_timing (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_timing         (i_cfg.timing),
      .i_issue          (issue_valid),
      .i_cmd            (issue_cmd),
      .i_phase          (issue_phase),
      .i_bank           (issue_addr.bank),
      .i_queue_allow_nxt(queue_allow_nxt),
      .o_can_act        (o_can_act),
      .o_can_pre        (o_can_pre),
      .o_can_rd         (o_can_rd),
      .o_can_wr         (o_can_wr),
      .o_act_phase      (act_phase),
      .o_pre_phase      (pre_phase),
      .o_rd_phase       (rd_phase),
      .o_wr_phase       (wr_phase),
      .i_open           (o_open_valid),
      .o_preab_ok       (preab_ok),
      .o_preab_phase    (preab_phase),
      .o_precharged     (precharged),
      .o_idle_ok        (idle_ok),
      .o_idle_phase     (idle_phase),
      .o_any_ok         (any_ok),
      .o_any_phase      (any_phase),
      .i_act_block_nxt  (act_block_nxt),
      .i_bank_hold_nxt  (bank_hold_nxt),
      .o_pre_ok         (pre_ok),
      .o_sb_ok          (sb_ok),
      .o_sb_phase       (sb_phase)
  );

  // REFRESH MANAGEMENT AND BACK-OFF
  logic            rfm_want;
  logic            rfm_force;
  logic [BA_W-1:0] rfm_ba;
  logic            abo_want;
  logic            abo_late;
  logic            abo_start;

  cml_mc_sched_rfm u_rfm (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_active       (dfi_ready_r),
      .i_rfm_enable   (i_cfg.rfm_enable),
      .i_rfm_all      (i_cfg.rfm_all),
      .i_raaimt       (i_cfg.raaimt),
      .i_raammt       (i_cfg.raammt),
      .i_raa_ref_dec  (i_cfg.raa_ref_dec),
      .i_prac_enable  (i_cfg.prac_enable),
      .i_abo_rfms     (i_cfg.abo_rfms),
      .i_abo_window   (i_cfg.abo_window),
      .i_cmd          (o_cmd.cmd),
      .i_bank         (o_cmd.addr.bank),
      .i_alert        (i_alert),
      .o_act_block_nxt(act_block_nxt),
      .o_bank_hold_nxt(bank_hold_nxt),
      .o_want         (rfm_want),
      .o_force        (rfm_force),
      .o_ba           (rfm_ba),
      .o_abo_want     (abo_want),
      .o_abo_late     (abo_late),
      .o_abo_start    (abo_start),
      .o_backoff_event(o_backoff_event)
  );

  logic   [DBANKS-1:0] rfm_banks;  // banks of the RFMsb
  logic   [DBANKS-1:0] rfm_open;
  dbank_t              rfm_pre_bank;

  always_comb begin
    for (int unsigned b = 0; b < DBANKS; b++) rfm_banks[b] = (b[BA_W-1:0] == rfm_ba);
    rfm_open     = rfm_banks & o_open_valid;
    rfm_pre_bank = '0;
    for (int b = DBANKS - 1; b >= 0; b--) begin
      if (rfm_open[b]) rfm_pre_bank = dbank_t'(b);
    end
  end

  // REFRESH
  // The tREFI clock starts with normal mode and keeps running after normal
  // mode is left, so the queues can drain with the DRAM refreshed. It stops
  // with the DFI, because the DRAM is initialized again after that.
  logic                     refresh_run_r;
  logic                     refresh_active;
  logic                     refreshed;
  logic                     ref_want;
  logic                     ref_urgent;
  logic signed [OWED_W-1:0] ref_owed;

  assign refresh_active = i_cfg.refresh_enable && dfi_ready && (i_cfg.normal_mode || refresh_run_r);

  cml_mc_sched_refresh #(
      .OWED_W(OWED_W)
  ) u_refresh (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_active       (refresh_active),
      .i_t_refi       (i_cfg.timing.t_refi),
      .i_reads_waiting(i_rdq_host_waiting),
      .i_refreshed    (refreshed),
      .o_want         (ref_want),
      .o_urgent       (ref_urgent),
      .o_owed         (ref_owed)
  );

  // REFRESHES BEFORE A GRANT
  // Taken from the owed count when the request rises: enough to bring it to
  // two below the limit. A later tick adds no refresh here, only through the
  // limit itself, which keeps the grant wait to two refreshes.
  logic       upd_req_r;
  logic [1:0] upd_refs_r;
  logic [1:0] upd_refs;
  logic [1:0] upd_refs_nxt;

  always_comb begin
    upd_refs = upd_refs_r;
    if (i_upd_req && !upd_req_r && refresh_active && ref_owed >= OWED_GRANT) begin
      upd_refs = (ref_owed >= OWED_LIMIT) ? 2'd2 : 2'd1;
    end
    upd_refs_nxt = upd_refs;
    if (refreshed && upd_refs_nxt != '0) upd_refs_nxt = upd_refs_nxt - 1'b1;
    if (!i_upd_req || !refresh_active) upd_refs_nxt = '0;
  end


  // OWN COMMANDS
  // In order: the update window, back-off RFMs, a refresh at the postponement
  // limit (or at one below it with an update waiting), the update grant, an
  // RFM forced by RAAMMT, a software command, any other refresh. A read at its
  // age limit in normal mode also holds the software command back. Commands
  // that need banks closed get a PREAB of our own first, and a forced RFMsb a
  // PRE of each open bank of its bank address.
  logic                    read_urgent;
  logic                    upd_pending;
  logic                    upd_refresh;
  logic                    sw_pending;
  logic                    sw_live;
  logic                    own_valid;
  logic                    own_ok;
  logic                    own_is_sw;
  logic                    own_forced;
  logic                    grant_now;
  dram_cmd_e               own_cmd;
  logic      [PHASE_W-1:0] own_phase;
  dbank_t                  own_bank;
  logic                    any_open;

  always_comb begin
    read_urgent = i_cfg.normal_mode && i_rdq_over_age;
    upd_pending = i_upd_req && !o_upd_grant;
    upd_refresh = upd_pending && upd_refs != '0;
    sw_pending  = i_sw_cmd_valid && !o_sw_cmd_done && !ref_urgent && !read_urgent &&
        !abo_want && !upd_pending;
    sw_live = sw_pending && (i_sw_cmd.cmd == CMD_NOP || dfi_live);
    any_open = |o_open_valid;
    own_valid = 1'b0;
    own_ok = 1'b0;
    own_is_sw = 1'b0;
    own_forced = 1'b0;
    grant_now = 1'b0;
    own_cmd = CMD_NOP;
    own_phase = '0;
    own_bank = '0;

    if (o_upd_grant) begin
      own_valid = 1'b1;
      own_ok    = 1'b1;
      own_cmd   = CMD_NONE;
    end else if (abo_want && dfi_live) begin
      own_valid = 1'b1;
      if (any_open) begin
        own_cmd   = CMD_PREAB;
        own_ok    = preab_ok;
        own_phase = preab_phase;
      end else begin
        own_cmd   = CMD_RFMAB;
        own_ok    = idle_ok;
        own_phase = idle_phase;
      end
    end else if ((ref_urgent || upd_refresh) && dfi_live) begin
      own_valid = 1'b1;
      if (any_open) begin
        own_cmd   = CMD_PREAB;
        own_ok    = preab_ok;
        own_phase = preab_phase;
      end else begin
        own_cmd   = CMD_REFAB;
        own_ok    = idle_ok;
        own_phase = idle_phase;
      end
    end else if (upd_pending) begin
      own_valid = 1'b1;
      if (any_open) begin
        own_cmd   = CMD_PREAB;
        own_ok    = preab_ok && dfi_live;
        own_phase = preab_phase;
      end else begin
        // An alert seen now goes ahead of the window. A bank closed by RDA or
        // WRA counts as open until its precharge point.
        own_cmd   = CMD_NONE;
        own_ok    = !abo_start && precharged;
        grant_now = !abo_start && precharged;
      end
    end else if (rfm_force && dfi_live) begin
      own_valid = 1'b1;
      if (i_cfg.rfm_all) begin
        if (any_open) begin
          own_cmd   = CMD_PREAB;
          own_ok    = preab_ok;
          own_phase = preab_phase;
        end else begin
          own_forced = 1'b1;
          own_cmd    = CMD_RFMAB;
          own_ok     = idle_ok;
          own_phase  = idle_phase;
        end
      end else if (rfm_open != '0) begin
        own_cmd   = CMD_PRE;
        own_bank  = rfm_pre_bank;
        own_ok    = pre_ok[rfm_pre_bank];
        own_phase = pre_phase[rfm_pre_bank];
      end else begin
        own_forced = 1'b1;
        own_cmd    = CMD_RFMSB;
        own_bank   = dbank_t'(rfm_ba);
        own_ok     = sb_ok[rfm_ba];
        own_phase  = sb_phase[rfm_ba];
      end
    end else if (sw_live) begin
      own_valid = 1'b1;
      unique case (i_sw_cmd.cmd)
        CMD_PREAB: begin
          own_is_sw = 1'b1;
          own_cmd   = CMD_PREAB;
          own_ok    = preab_ok;
          own_phase = preab_phase;
        end
        CMD_MRW, CMD_MRR, CMD_MPC, CMD_REFAB: begin
          if (any_open) begin
            own_cmd   = CMD_PREAB;
            own_ok    = preab_ok;
            own_phase = preab_phase;
          end else begin
            own_is_sw = 1'b1;
            own_cmd   = i_sw_cmd.cmd;
            own_ok    = idle_ok;
            own_phase = idle_phase;
          end
        end
        // Before DFI init a NOP completes without reaching the DFI, so
        // software can always clear the slot.
        default: begin
          own_is_sw = 1'b1;
          own_cmd   = dfi_live ? CMD_NOP : CMD_NONE;
          own_ok    = any_ok || !dfi_live;
          own_phase = any_phase;
        end
      endcase
    end else if (ref_want && dfi_live) begin
      own_valid = 1'b1;
      if (any_open) begin
        own_cmd   = CMD_PREAB;
        own_ok    = preab_ok;
        own_phase = preab_phase;
      end else begin
        own_cmd   = CMD_REFAB;
        own_ok    = idle_ok;
        own_phase = idle_phase;
      end
    end
  end

  // QUEUE PICKS
  // Each pick is turned into its command and ready flag in parallel, so the
  // path from a pick to o_cmd is a bank mux and a two-way choice.
  logic                    rd_valid;
  logic                    rd_ready;
  dram_cmd_e               rd_cmd;
  logic      [PHASE_W-1:0] rd_cmd_phase;
  logic                    wr_valid;
  logic                    wr_ready;
  dram_cmd_e               wr_cmd;
  logic      [PHASE_W-1:0] wr_cmd_phase;
  dbank_t                  rd_bank;
  dbank_t                  wr_bank;

  always_comb begin
    rd_bank  = i_rdq_pick.addr.bank;
    wr_bank  = i_wrq_pick.addr.bank;
    rd_valid = dfi_live && i_rdq_pick.valid && (i_rdq_pick.kept || o_slot_free);
    wr_valid = dfi_live && o_write_mode && i_wrq_pick.valid;

    unique case (i_rdq_pick.need)
      NEED_ACT: begin
        rd_cmd       = CMD_ACT;
        rd_ready     = o_can_act[rd_bank];
        rd_cmd_phase = act_phase[rd_bank];
      end
      NEED_PRE: begin
        rd_cmd       = CMD_PRE;
        rd_ready     = o_can_pre[rd_bank];
        rd_cmd_phase = pre_phase[rd_bank];
      end
      default: begin
        rd_cmd = (i_cfg.adaptive_page && i_rdq_pick.last_hit && !i_wrq_hit_pending[rd_bank]) ?
            CMD_RDA : CMD_RD;
        rd_ready = o_can_rd[rd_bank];
        rd_cmd_phase = rd_phase[rd_bank];
      end
    endcase
    if (i_rdq_pick.no_dram) begin
      rd_cmd   = CMD_NONE;
      rd_ready = 1'b1;
    end

    unique case (i_wrq_pick.need)
      NEED_ACT: begin
        wr_cmd       = CMD_ACT;
        wr_ready     = o_can_act[wr_bank];
        wr_cmd_phase = act_phase[wr_bank];
      end
      NEED_PRE: begin
        wr_cmd       = CMD_PRE;
        wr_ready     = o_can_pre[wr_bank];
        wr_cmd_phase = pre_phase[wr_bank];
      end
      default: begin
        wr_cmd = (i_cfg.adaptive_page && i_wrq_pick.last_hit && !i_rdq_hit_pending[wr_bank]) ?
            CMD_WRA : CMD_WR;
        wr_ready = o_can_wr[wr_bank];
        wr_cmd_phase = wr_phase[wr_bank];
      end
    endcase
  end

  // IDLE PRECHARGE
  // With the adaptive page policy an open bank that no queued request hits is
  // closed in a cycle that would otherwise stay empty.
  logic   close_valid;
  dbank_t close_bank;

  always_comb begin
    logic [DBANKS-1:0] idle_open;
    idle_open   = o_can_pre & ~i_rdq_hit_pending & ~i_wrq_hit_pending;
    close_valid = i_cfg.adaptive_page && dfi_live && |idle_open;
    close_bank  = '0;
    for (int b = DBANKS - 1; b >= 0; b--) begin
      if (idle_open[b]) close_bank = dbank_t'(b);
    end
  end

  // RFM AT RAAIMT
  // Placed only in a cycle that nothing else uses, and only with its banks
  // already closed, so it never closes a bank of its own accord.
  logic                    rfm_free;
  dram_cmd_e               rfm_free_cmd;
  logic      [PHASE_W-1:0] rfm_free_phase;

  always_comb begin
    if (i_cfg.rfm_all) begin
      rfm_free       = !any_open && idle_ok;
      rfm_free_cmd   = CMD_RFMAB;
      rfm_free_phase = idle_phase;
    end else begin
      rfm_free       = rfm_open == '0 && sb_ok[rfm_ba];
      rfm_free_cmd   = CMD_RFMSB;
      rfm_free_phase = sb_phase[rfm_ba];
    end
    rfm_free = rfm_free && rfm_want && dfi_live;
  end

  // CHOICE
  // In write mode the write pick goes first, and a read pick that lost to it
  // goes first in the next cycle, so read-modify-write reads keep moving
  // during a drain. The write side looks only at that registered flag,
  // because the read pick is too late in the cycle for the write queue's
  // issue logic.
  logic      rd_lost_r;
  logic      own_fire;
  logic      take_rd;
  logic      take_wr;
  logic      take_rfm;
  logic      take_close;
  logic      host_read;
  dram_cmd_t cmd_nxt;

  always_comb begin
    logic rd_go;
    logic wr_go;
    logic rd_cas;

    own_fire    = own_valid && own_ok;
    // The read queue picks only commands whose flag is high, so its pick is
    // taken without a second look at the flags (asserted below).
    rd_go       = rd_valid;
    wr_go       = wr_valid && wr_ready;
    rd_cas      = (i_rdq_pick.need == NEED_CAS);
    take_wr     = !own_fire && wr_go && !rd_lost_r;
    take_rd     = !own_fire && rd_go && !take_wr;
    take_rfm    = !own_valid && !take_rd && !take_wr && rfm_free;
    take_close  = !own_valid && !take_rd && !take_wr && !take_rfm && close_valid;
    host_read   = take_rd && !i_rdq_pick.kept && (i_rdq_pick.no_dram || rd_cas);

    cmd_nxt     = '0;
    cmd_nxt.cmd = CMD_NONE;
    issue_valid = 1'b0;
    issue_cmd   = CMD_NONE;
    issue_phase = '0;
    issue_addr  = '0;
    unique case (1'b1)
      own_fire: begin
        issue_cmd       = own_cmd;
        issue_phase     = own_phase;
        issue_addr.bank = own_bank;
        cmd_nxt.mr_addr = i_sw_cmd.mr_addr;
        cmd_nxt.op      = i_sw_cmd.op;
        cmd_nxt.tag     = '{kind: RD_MRR, index: '0};
      end
      take_rd: begin
        issue_cmd = rd_cmd;
        issue_phase = rd_cmd_phase;
        issue_addr = i_rdq_pick.addr;
        cmd_nxt.tag = i_rdq_pick.kept ? i_rdq_pick.tag : '{
            kind: RD_HOST,
            index: WRQ_W'(o_issue_slot)
        };
      end
      take_wr: begin
        issue_cmd   = wr_cmd;
        issue_phase = wr_cmd_phase;
        issue_addr  = i_wrq_pick.addr;
      end
      take_rfm: begin
        issue_cmd       = rfm_free_cmd;
        issue_phase     = rfm_free_phase;
        issue_addr.bank = dbank_t'(rfm_ba);
      end
      take_close: begin
        issue_cmd       = CMD_PRE;
        issue_phase     = pre_phase[close_bank];
        issue_addr.bank = close_bank;
      end
      default: ;
    endcase
    if (reserve_r && issue_phase == '0) issue_phase = PHASE_W'(1);
    issue_valid   = (issue_cmd != CMD_NONE);
    cmd_nxt.cmd   = issue_cmd;
    cmd_nxt.phase = issue_phase;
    cmd_nxt.addr  = issue_addr;

    o_rdq_issue   = '{valid: take_rd, entry: i_rdq_pick.entry, need: i_rdq_pick.need};
    o_wrq_issue   = '{valid: take_wr, entry: i_wrq_pick.entry, need: i_wrq_pick.need};
  end

  assign refreshed = own_fire && own_cmd == CMD_REFAB;

  // BANK STATE
  // The DRAM reset closes every bank, so the queues see it as a PREAB in every
  // cycle with dfi_reset_n low. No command is chosen in those cycles.
  row_t [DBANKS-1:0] open_row_nxt;

  always_comb begin
    o_bank_event      = '0;
    o_bank_event.bank = issue_addr.bank;
    o_bank_event.row  = issue_addr.row;
    o_bank_event.act  = (issue_cmd == CMD_ACT);
    o_bank_event.pre  = issue_cmd inside {CMD_PRE, CMD_RDA, CMD_WRA, CMD_PREAB} || !i_dfi_reset_n;
    o_bank_event.all  = (issue_cmd == CMD_PREAB) || !i_dfi_reset_n;

    open_nxt          = o_open_valid;
    open_row_nxt      = o_open_row;
    if (o_bank_event.act) begin
      open_nxt[issue_addr.bank]     = 1'b1;
      open_row_nxt[issue_addr.bank] = issue_addr.row;
    end
    if (o_bank_event.pre) begin
      if (o_bank_event.all) open_nxt = '0;
      else open_nxt[issue_addr.bank] = 1'b0;
    end
  end

  // MODE
  logic drain_nxt;
  logic write_mode_nxt;
  logic sw_block_nxt;

  always_comb begin
    if (!dfi_ready) drain_nxt = 1'b0;
    else if (drain_r) drain_nxt = (i_wrq_count > (WRQ_W + 1)'(i_cfg.drain_low)) && !i_rdq_over_age;
    else drain_nxt = (i_wrq_count >= (WRQ_W + 1)'(i_cfg.drain_high)) && !i_rdq_over_age;
    write_mode_nxt = drain_nxt || (dfi_ready && !i_rdq_host_waiting && i_wrq_count != '0);

    // Queue commands stop while our own command waits, so a stream of row
    // hits cannot push a PREAB out. A read at its age limit lets them go on.
    sw_block_nxt = i_sw_cmd_valid && i_sw_cmd.cmd != CMD_NOP && !read_urgent;
    queue_allow_nxt = dfi_ready && !ref_want && !sw_block_nxt && !abo_want && !i_upd_req &&
        !upd_refresh && !(rfm_force && i_cfg.rfm_all);
  end

  // REFRESH GAP
  // Cycles after a REFAB or RFMAB on the DFI that still start inside its
  // tRFC or tRFMab.
  logic [GAP_W-1:0] gap_r;
  logic [GAP_W-1:0] gap_nxt;

  always_comb begin
    logic [GAP_W+1:0] span;
    span = '0;
    if (o_cmd.cmd == CMD_REFAB) span = (GAP_W + 2)'(o_cmd.phase) + (GAP_W + 2)'(i_cfg.timing.t_rfc);
    if (o_cmd.cmd == CMD_RFMAB) begin
      span = (GAP_W + 2)'(o_cmd.phase) + (GAP_W + 2)'(i_cfg.timing.t_rfmab);
    end
    if (span != '0) gap_nxt = GAP_W'((span + (GAP_W + 2)'(PHASES - 1)) >> PHASE_W) - 1'b1;
    else gap_nxt = (gap_r != '0) ? gap_r - 1'b1 : '0;
  end

  // UPDATE GRANT
  logic upd_grant_nxt;

  assign upd_grant_nxt = i_upd_req && (o_upd_grant || grant_now);

  // READ RETURN CREDITS
  logic [RET_W:0] lines_used_r;
  logic [RET_W:0] lines_used_nxt;

  always_comb begin
    lines_used_nxt = lines_used_r;
    if (host_read) lines_used_nxt = lines_used_nxt + 1'b1;
    if (i_ret_free) lines_used_nxt = lines_used_nxt - 1'b1;
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dfi_ready_r        <= 1'b0;
      refresh_run_r      <= 1'b0;
      reserve_r          <= 1'b0;
      drain_r            <= 1'b0;
      o_write_mode       <= 1'b0;
      o_open_valid       <= '0;
      o_open_row         <= '0;
      lines_used_r       <= '0;
      o_issue_slot       <= '0;
      o_slot_free        <= 1'b1;
      o_sw_cmd_done      <= 1'b0;
      o_cmd              <= '0;
      gap_r              <= '0;
      o_refresh_gap      <= 1'b0;
      upd_req_r          <= 1'b0;
      upd_refs_r         <= '0;
      rd_lost_r          <= 1'b0;
      o_upd_grant        <= 1'b0;
      o_rfm_event        <= 1'b0;
      o_rfm_forced_event <= 1'b0;
    end else begin
      dfi_ready_r        <= dfi_ready;
      refresh_run_r      <= refresh_active;
      reserve_r          <= issue_valid && cmd_two_clocks(issue_cmd) && issue_phase == LAST_PHASE;
      drain_r            <= drain_nxt;
      o_write_mode       <= write_mode_nxt;
      o_open_valid       <= open_nxt;
      o_open_row         <= open_row_nxt;
      lines_used_r       <= lines_used_nxt;
      o_slot_free        <= (lines_used_nxt < (RET_W + 1)'(RET_LINES));
      o_sw_cmd_done      <= own_fire && own_is_sw;
      o_cmd              <= cmd_nxt;
      gap_r              <= gap_nxt;
      o_refresh_gap      <= gap_nxt != '0;
      upd_req_r          <= i_upd_req;
      upd_refs_r         <= upd_refs_nxt;
      rd_lost_r          <= rd_valid && take_wr;
      o_upd_grant        <= upd_grant_nxt;
      o_rfm_event        <= issue_cmd inside {CMD_RFMAB, CMD_RFMSB};
      o_rfm_forced_event <= own_fire && own_forced;
      if (host_read) o_issue_slot <= o_issue_slot + 1'b1;
    end
  end

  logic unused_bits;
  assign unused_bits = ^{i_cfg.age_limit, i_cfg.channel, i_cfg.map_mask, i_cfg.map_pick,
                         i_cfg.ctrlupd_enable, i_cfg.ctrlupd_interval, i_cfg.ctrlupd_time,
                         i_cfg.phyupd_resp, i_cfg.mark_valid, i_cfg.mark_device,
                         i_cfg.scrub_enable, i_cfg.demand_writeback, i_cfg.scrub_first,
                         i_cfg.scrub_last, i_cfg.scrub_interval, i_rdq_pick.over_age,
                         i_wrq_pick.over_age, i_wrq_pick.kept, i_wrq_pick.no_dram,
                         i_wrq_pick.tag};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_phase_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reserve_r |-> !issue_valid || issue_phase != '0);

  a_cas_open_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_cmd inside {CMD_RD, CMD_RDA, CMD_WR, CMD_WRA} |->
      o_open_valid[issue_addr.bank] && o_open_row[issue_addr.bank] == issue_addr.row);

  a_act_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_cmd == CMD_ACT |-> !o_open_valid[issue_addr.bank]);

  a_pre_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_cmd == CMD_PRE |-> o_open_valid[issue_addr.bank]);

  a_idle_commands_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_cmd inside {CMD_REFAB, CMD_RFMAB, CMD_MRW, CMD_MRR, CMD_MPC} |-> !any_open);

  a_rfmsb_banks_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_cmd == CMD_RFMSB |-> (rfm_banks & o_open_valid) == '0);

  a_grant_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_upd_grant |-> o_cmd.cmd == CMD_NONE && !any_open && precharged && !issue_valid);

  a_no_command_in_dram_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_valid |-> i_dfi_reset_n);

  a_closed_in_dram_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_dfi_reset_n |=> !any_open);

  a_grant_follows_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_upd_req |=> !o_upd_grant);

  a_grant_obligations :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant_now |-> !abo_want && !(refresh_active && ref_owed >= OWED_LIMIT));

  a_no_act_after_backoff_deadline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abo_late |-> issue_cmd != CMD_ACT);

  a_no_act_at_raammt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_cmd == CMD_ACT && i_cfg.rfm_enable |-> !act_block_nxt[issue_addr.bank]);

  a_read_has_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      host_read |-> lines_used_r < (RET_W + 1)'(RET_LINES));

  a_line_freed_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ret_free |-> lines_used_r != '0);

  a_owed_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_owed <= OWED_LIMIT);

  a_urgent_before_software :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      own_fire && own_is_sw |-> !ref_urgent && !read_urgent);

  a_refresh_holds_queues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ref_want |=> !o_wrq_issue.valid && (!o_rdq_issue.valid || i_rdq_pick.no_dram));

  a_read_pick_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_valid |-> rd_ready);

  a_one_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_rdq_issue.valid && o_wrq_issue.valid));

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sw_cmd_done |=> !o_sw_cmd_done);
`endif

endmodule
