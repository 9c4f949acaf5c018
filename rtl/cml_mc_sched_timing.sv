// DRAM timing counters and ready flags of one subchannel scheduler.
module cml_mc_sched_timing
  import cml_mc_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input mc_timing_t i_timing,

    // COMMAND REGISTERED THIS CYCLE
    input logic                    i_issue,
    input dram_cmd_e               i_cmd,
    input logic      [PHASE_W-1:0] i_phase,
    input dbank_t                  i_bank,

    input logic              i_queue_allow_nxt,  // queue commands may be picked next cycle
    input logic [DBANKS-1:0] i_act_block_nxt,    // no ACT next cycle
    input logic [DBANKS-1:0] i_bank_hold_nxt,    // no queue command next cycle

    // READY FLAGS OF QUEUE COMMANDS
    output logic [DBANKS-1:0]              o_can_act,
    output logic [DBANKS-1:0]              o_can_pre,
    output logic [DBANKS-1:0]              o_can_rd,
    output logic [DBANKS-1:0]              o_can_wr,
    output logic [DBANKS-1:0][PHASE_W-1:0] o_act_phase,
    output logic [DBANKS-1:0][PHASE_W-1:0] o_pre_phase,
    output logic [DBANKS-1:0][PHASE_W-1:0] o_rd_phase,
    output logic [DBANKS-1:0][PHASE_W-1:0] o_wr_phase,

    // WHOLE-SUBCHANNEL COMMANDS
    input  logic [ DBANKS-1:0] i_open,
    output logic               o_preab_ok,     // every bank may be precharged
    output logic [PHASE_W-1:0] o_preab_phase,
    output logic               o_precharged,   // no bank waits for its precharge point
    output logic               o_idle_ok,      // every bank precharged, for REFAB, MRW, MRR, MPC
    output logic [PHASE_W-1:0] o_idle_phase,
    output logic               o_any_ok,       // tRFC, tMRD and tMRR met, for NOP
    output logic [PHASE_W-1:0] o_any_phase,

    // OWN PRE AND RFMSB
    output logic [   DBANKS-1:0]              o_pre_ok,
    output logic [(1<<BA_W)-1:0]              o_sb_ok,    // every bank of this BA precharged
    output logic [(1<<BA_W)-1:0][PHASE_W-1:0] o_sb_phase
);

  // A counter holds the DRAM clocks from the start of the current cycle until
  // its rule allows the command. WRA to ACT from phase 3 is the longest, 776 nCK.
  // A command raises the counters one cycle after it is registered, and the
  // ready flags of that cycle are masked by the command's own decode instead.
  localparam int unsigned CNT_W = 11;
  localparam int unsigned FAW_ACTS = 4;

  typedef logic [CNT_W-1:0] cnt_t;

  typedef struct packed {
    logic               ok;
    logic [PHASE_W-1:0] phase;
  } ready_t;

  function automatic cnt_t aged(input cnt_t count);
    return (count > cnt_t'(PHASES)) ? count - cnt_t'(PHASES) : '0;
  endfunction

  // A rule end counted from the start of the cycle before this one, moved to
  // the start of the next cycle
  function automatic cnt_t shifted(input cnt_t target);
    return (target > cnt_t'(2 * PHASES)) ? target - cnt_t'(2 * PHASES) : '0;
  endfunction

  function automatic cnt_t bump(input cnt_t count, input logic hit, input cnt_t next_end);
    return (hit && next_end > count) ? next_end : count;
  endfunction

  function automatic ready_t ready_of(input cnt_t count);
    ready_t ready;
    ready.ok    = (count < cnt_t'(PHASES));
    ready.phase = count[PHASE_W-1:0];
    return ready;
  endfunction

  function automatic ready_t ready_max(input ready_t a, input ready_t b);
    ready_t ready;
    ready.ok    = a.ok && b.ok;
    ready.phase = (a.phase > b.phase) ? a.phase : b.phase;
    return ready;
  endfunction

  // RULE LENGTHS
  // Derived once from the registers. Same-direction CAS spacing is held to at
  // least one burst so that the data bus never overlaps, whatever tCCD says.
  cnt_t dur_act_act;
  cnt_t dur_rcd;
  cnt_t dur_ras;
  cnt_t dur_rp;
  cnt_t dur_rrd_s;
  cnt_t dur_rrd_l;
  cnt_t dur_faw;
  cnt_t dur_rd_s;
  cnt_t dur_rd_l;
  cnt_t dur_wr_s;
  cnt_t dur_wr_l;
  cnt_t dur_wtr_s;
  cnt_t dur_wtr_l;
  cnt_t dur_rtw;
  cnt_t dur_rtp;
  cnt_t dur_wr_pre;
  cnt_t dur_rda_act;
  cnt_t dur_wra_act;
  cnt_t dur_rfc;
  cnt_t dur_rfmab;
  cnt_t dur_rfmsb;
  cnt_t dur_mrd;
  cnt_t dur_mrr;

  function automatic cnt_t burst_floor(input logic [7:0] value);
    return (value < 8'(BURST_NCK)) ? cnt_t'(BURST_NCK) : cnt_t'(value);
  endfunction

  // An auto-precharge starts no earlier than ACT + tRAS, and any PRE must
  // too, so the next ACT of the bank is also held to ACT + tRAS + tRP.
  function automatic cnt_t act_to_act(input logic [7:0] t_rc, input logic [7:0] t_ras,
                                      input logic [7:0] t_rp);
    cnt_t closed;
    closed = cnt_t'(t_ras) + cnt_t'(t_rp);
    return (closed > cnt_t'(t_rc)) ? closed : cnt_t'(t_rc);
  endfunction

  // Read data must leave the bus before write data arrives.
  function automatic cnt_t read_to_write(input logic [7:0] cl, input logic [7:0] cwl,
                                         input logic [7:0] t_rtw);
    cnt_t bus;
    bus = cnt_t'(cl) + cnt_t'(BURST_NCK);
    bus = (bus > cnt_t'(cwl)) ? bus - cnt_t'(cwl) : '0;
    return (bus > cnt_t'(t_rtw)) ? bus : cnt_t'(t_rtw);
  endfunction

  always_ff @(posedge i_clk) begin
    dur_act_act <= act_to_act(i_timing.t_rc, i_timing.t_ras, i_timing.t_rp);
    dur_rcd <= cnt_t'(i_timing.t_rcd);
    dur_ras <= cnt_t'(i_timing.t_ras);
    dur_rp <= cnt_t'(i_timing.t_rp);
    dur_rrd_s <= cnt_t'(i_timing.t_rrd_s);
    dur_rrd_l <= cnt_t'(i_timing.t_rrd_l);
    dur_faw <= cnt_t'(i_timing.t_faw);
    dur_rd_s <= burst_floor(i_timing.t_ccd_s);
    dur_rd_l <= burst_floor(i_timing.t_ccd_l);
    dur_wr_s <= burst_floor(i_timing.t_ccd_s_wr);
    dur_wr_l <= burst_floor(i_timing.t_ccd_l_wr);
    dur_wtr_s <= cnt_t'(i_timing.cwl) + cnt_t'(BURST_NCK) + cnt_t'(i_timing.t_wtr_s);
    dur_wtr_l <= cnt_t'(i_timing.cwl) + cnt_t'(BURST_NCK) + cnt_t'(i_timing.t_wtr_l);
    dur_rtw <= read_to_write(i_timing.cl, i_timing.cwl, i_timing.t_rtw);
    dur_rtp <= cnt_t'(i_timing.t_rtp);
    dur_wr_pre <= cnt_t'(i_timing.cwl) + cnt_t'(BURST_NCK) + cnt_t'(i_timing.t_wr);
    dur_rda_act <= cnt_t'(i_timing.t_rtp) + cnt_t'(i_timing.t_rp);
    dur_wra_act <= cnt_t'(i_timing.cwl) + cnt_t'(BURST_NCK) + cnt_t'(i_timing.t_wr) +
        cnt_t'(i_timing.t_rp);
    dur_rfc <= cnt_t'(i_timing.t_rfc);
    dur_rfmab <= cnt_t'(i_timing.t_rfmab);
    dur_rfmsb <= cnt_t'(i_timing.t_rfmsb);
    dur_mrd <= cnt_t'(i_timing.t_mrd);
    dur_mrr <= cnt_t'(i_timing.t_mrr);
  end

  // COUNTERS
  cnt_t      [     DBANKS-1:0] bank_act_r;  // ACT: tRC, tRP, auto-precharge
  cnt_t      [     DBANKS-1:0] bank_cas_r;  // RD, WR: tRCD
  cnt_t      [     DBANKS-1:0] bank_pre_r;  // PRE: tRAS, tRTP, write recovery
  cnt_t      [BANK_GROUPS-1:0] group_act_r;  // tRRD_L
  cnt_t      [BANK_GROUPS-1:0] group_rd_r;  // tCCD_L, tWTR_L
  cnt_t      [BANK_GROUPS-1:0] group_wr_r;  // tCCD_L_WR
  cnt_t                        act_r;  // tRRD_S
  cnt_t                        rd_r;  // tCCD_S, tWTR_S
  cnt_t                        wr_r;  // tCCD_S_WR, tRTW
  cnt_t                        cmd_r;  // tRFC, tRFMab, tMRD, tMRR hold every command
  cnt_t      [   FAW_ACTS-1:0] faw_r;  // window ends of the last four ACTs, newest first

  cnt_t      [     DBANKS-1:0] bank_act_nxt;
  cnt_t      [     DBANKS-1:0] bank_cas_nxt;
  cnt_t      [     DBANKS-1:0] bank_pre_nxt;
  cnt_t      [BANK_GROUPS-1:0] group_act_nxt;
  cnt_t      [BANK_GROUPS-1:0] group_rd_nxt;
  cnt_t      [BANK_GROUPS-1:0] group_wr_nxt;
  cnt_t                        act_nxt;
  cnt_t                        rd_nxt;
  cnt_t                        wr_nxt;
  cnt_t                        cmd_nxt;
  cnt_t      [   FAW_ACTS-1:0] faw_nxt;

  // COMMAND OF THE LAST CYCLE
  logic                        last_issue_r;
  dram_cmd_e                   last_cmd_r;
  logic      [    PHASE_W-1:0] last_phase_r;
  dbank_t                      last_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_issue_r <= 1'b0;
      last_cmd_r   <= CMD_NONE;
      last_phase_r <= '0;
      last_bank_r  <= '0;
    end else begin
      last_issue_r <= i_issue;
      last_cmd_r   <= i_cmd;
      last_phase_r <= i_phase;
      last_bank_r  <= i_bank;
    end
  end

  // COMMAND CLASSES
  logic is_act;
  logic is_rd;
  logic is_wr;
  logic is_rda;
  logic is_wra;
  logic is_pre;
  logic is_preab;
  logic is_ref;
  logic is_rfmab;
  logic is_rfmsb;
  logic is_mrd;
  logic is_mrr;

  always_comb begin
    is_act   = last_issue_r && (last_cmd_r == CMD_ACT);
    is_rd    = last_issue_r && (last_cmd_r inside {CMD_RD, CMD_RDA});
    is_wr    = last_issue_r && (last_cmd_r inside {CMD_WR, CMD_WRA});
    is_rda   = last_issue_r && (last_cmd_r == CMD_RDA);
    is_wra   = last_issue_r && (last_cmd_r == CMD_WRA);
    is_pre   = last_issue_r && (last_cmd_r == CMD_PRE);
    is_preab = last_issue_r && (last_cmd_r == CMD_PREAB);
    is_ref   = last_issue_r && (last_cmd_r == CMD_REFAB);
    is_rfmab = last_issue_r && (last_cmd_r == CMD_RFMAB);
    is_rfmsb = last_issue_r && (last_cmd_r == CMD_RFMSB);
    is_mrd   = last_issue_r && (last_cmd_r inside {CMD_MRW, CMD_MPC});
    is_mrr   = last_issue_r && (last_cmd_r == CMD_MRR);
  end

  // RULE ENDS FROM THIS CYCLE
  cnt_t phase_count;
  cnt_t end_act_act;
  cnt_t end_rcd;
  cnt_t end_ras;
  cnt_t end_rp;
  cnt_t end_rrd_s;
  cnt_t end_rrd_l;
  cnt_t end_faw;
  cnt_t end_rd_s;
  cnt_t end_rd_l;
  cnt_t end_wr_s;
  cnt_t end_wr_l;
  cnt_t end_wtr_s;
  cnt_t end_wtr_l;
  cnt_t end_rtw;
  cnt_t end_rtp;
  cnt_t end_wr_pre;
  cnt_t end_rda_act;
  cnt_t end_wra_act;
  cnt_t end_rfmsb;
  cnt_t end_cmd;

  always_comb begin
    phase_count = cnt_t'(last_phase_r);
    end_act_act = phase_count + dur_act_act;
    end_rcd     = phase_count + dur_rcd;
    end_ras     = phase_count + dur_ras;
    end_rp      = phase_count + dur_rp;
    end_rrd_s   = phase_count + dur_rrd_s;
    end_rrd_l   = phase_count + dur_rrd_l;
    end_faw     = phase_count + dur_faw;
    end_rd_s    = phase_count + dur_rd_s;
    end_rd_l    = phase_count + dur_rd_l;
    end_wr_s    = phase_count + dur_wr_s;
    end_wr_l    = phase_count + dur_wr_l;
    end_wtr_s   = phase_count + dur_wtr_s;
    end_wtr_l   = phase_count + dur_wtr_l;
    end_rtw     = phase_count + dur_rtw;
    end_rtp     = phase_count + dur_rtp;
    end_wr_pre  = phase_count + dur_wr_pre;
    end_rda_act = phase_count + dur_rda_act;
    end_wra_act = phase_count + dur_wra_act;
    end_rfmsb   = phase_count + dur_rfmsb;
    unique case (1'b1)
      is_ref:   end_cmd = phase_count + dur_rfc;
      is_rfmab: end_cmd = phase_count + dur_rfmab;
      is_mrd:   end_cmd = phase_count + dur_mrd;
      is_mrr:   end_cmd = phase_count + dur_mrr;
      default:  end_cmd = '0;
    endcase
  end

  // RULE ENDS BY COUNTER
  // At most one command a cycle, so each counter takes at most one rule end,
  // chosen by the command class ahead of the per-bank compare.
  cnt_t bank_act_end;
  cnt_t bank_cas_end;
  cnt_t bank_pre_end;
  cnt_t group_act_end;
  cnt_t group_rd_end;
  cnt_t group_wr_end;
  cnt_t act_end;
  cnt_t rd_end;
  cnt_t wr_end;
  cnt_t cmd_end;
  cnt_t faw_end;

  always_comb begin
    unique case (1'b1)
      is_act:             bank_act_end = shifted(end_act_act);
      is_pre || is_preab: bank_act_end = shifted(end_rp);
      is_rda:             bank_act_end = shifted(end_rda_act);
      is_wra:             bank_act_end = shifted(end_wra_act);
      default:            bank_act_end = shifted(end_rfmsb);
    endcase
    unique case (1'b1)
      is_act:  bank_pre_end = shifted(end_ras);
      is_rd:   bank_pre_end = shifted(end_rtp);
      default: bank_pre_end = shifted(end_wr_pre);
    endcase
    bank_cas_end  = shifted(end_rcd);
    group_act_end = shifted(end_rrd_l);
    group_rd_end  = is_rd ? shifted(end_rd_l) : shifted(end_wtr_l);
    group_wr_end  = shifted(end_wr_l);
    act_end       = shifted(end_rrd_s);
    rd_end        = is_rd ? shifted(end_rd_s) : shifted(end_wtr_s);
    wr_end        = is_wr ? shifted(end_wr_s) : shifted(end_rtw);
    cmd_end       = shifted(end_cmd);
    faw_end       = shifted(end_faw);
  end

  // NEXT COUNTERS
  always_comb begin
    for (int unsigned b = 0; b < DBANKS; b++) begin
      logic hit;
      logic same_ba;
      logic act_hit;
      hit = (last_bank_r == dbank_t'(b));
      same_ba = (last_bank_r[BA_W-1:0] == BA_W'(b));
      act_hit = (hit && (is_act || is_pre || is_rda || is_wra)) || is_preab ||
          (same_ba && is_rfmsb);
      bank_act_nxt[b] = bump(aged(bank_act_r[b]), act_hit, bank_act_end);
      bank_cas_nxt[b] = bump(aged(bank_cas_r[b]), hit && is_act, bank_cas_end);
      bank_pre_nxt[b] = bump(aged(bank_pre_r[b]), hit && (is_act || is_rd || is_wr), bank_pre_end);
    end

    for (int unsigned g = 0; g < BANK_GROUPS; g++) begin
      logic hit;
      hit              = (bank_group(last_bank_r) == BG_W'(g));
      group_act_nxt[g] = bump(aged(group_act_r[g]), hit && is_act, group_act_end);
      group_rd_nxt[g]  = bump(aged(group_rd_r[g]), hit && (is_rd || is_wr), group_rd_end);
      group_wr_nxt[g]  = bump(aged(group_wr_r[g]), hit && is_wr, group_wr_end);
    end

    act_nxt = bump(aged(act_r), is_act, act_end);
    rd_nxt  = bump(aged(rd_r), is_rd || is_wr, rd_end);
    wr_nxt  = bump(aged(wr_r), is_rd || is_wr, wr_end);
    cmd_nxt = bump(aged(cmd_r), is_ref || is_rfmab || is_mrd || is_mrr, cmd_end);

    for (int unsigned i = 0; i < FAW_ACTS; i++) faw_nxt[i] = aged(faw_r[i]);
    if (is_act) begin
      for (int unsigned i = FAW_ACTS - 1; i > 0; i--) faw_nxt[i] = faw_nxt[i-1];
      faw_nxt[0] = faw_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_act_r  <= '0;
      bank_cas_r  <= '0;
      bank_pre_r  <= '0;
      group_act_r <= '0;
      group_rd_r  <= '0;
      group_wr_r  <= '0;
      act_r       <= '0;
      rd_r        <= '0;
      wr_r        <= '0;
      cmd_r       <= '0;
      faw_r       <= '0;
    end else begin
      bank_act_r  <= bank_act_nxt;
      bank_cas_r  <= bank_cas_nxt;
      bank_pre_r  <= bank_pre_nxt;
      group_act_r <= group_act_nxt;
      group_rd_r  <= group_rd_nxt;
      group_wr_r  <= group_wr_nxt;
      act_r       <= act_nxt;
      rd_r        <= rd_nxt;
      wr_r        <= wr_nxt;
      cmd_r       <= cmd_nxt;
      faw_r       <= faw_nxt;
    end
  end

  // READY FLAGS ONE CYCLE AHEAD
  ready_t [DBANKS-1:0] act_ready_nxt;
  ready_t [DBANKS-1:0] pre_ready_nxt;
  ready_t [DBANKS-1:0] rd_ready_nxt;
  ready_t [DBANKS-1:0] wr_ready_nxt;
  ready_t [DBANKS-1:0] idle_ready_nxt;
  ready_t              cmd_ready_nxt;
  ready_t              act_any_nxt;
  ready_t              rd_any_nxt;
  ready_t              wr_any_nxt;

  always_comb begin
    cmd_ready_nxt = ready_of(cmd_nxt);
    act_any_nxt =
        ready_max(ready_max(ready_of(act_nxt), ready_of(faw_nxt[FAW_ACTS-1])), cmd_ready_nxt);
    rd_any_nxt = ready_max(ready_of(rd_nxt), cmd_ready_nxt);
    wr_any_nxt = ready_max(ready_of(wr_nxt), cmd_ready_nxt);
    for (int unsigned b = 0; b < DBANKS; b++) begin
      logic [BG_W-1:0] group;
      group = bank_group(dbank_t'(b));
      idle_ready_nxt[b] = ready_of(bank_act_nxt[b]);
      act_ready_nxt[b] =
          ready_max(ready_max(idle_ready_nxt[b], ready_of(group_act_nxt[group])), act_any_nxt);
      rd_ready_nxt[b] = ready_max(
          ready_max(ready_of(bank_cas_nxt[b]), ready_of(group_rd_nxt[group])), rd_any_nxt);
      wr_ready_nxt[b] = ready_max(
          ready_max(ready_of(bank_cas_nxt[b]), ready_of(group_wr_nxt[group])), wr_any_nxt);
      pre_ready_nxt[b] = ready_max(ready_of(bank_pre_nxt[b]), cmd_ready_nxt);
    end
  end

  // PREAB READINESS
  // A bank closed by RDA or WRA keeps its PRE counter running until its
  // precharge point, so every bank is taken, open or not. A PREAB before that
  // point would cut the auto-precharge short of tRAS, tRTP or write recovery.
  // The largest of the 32 phases is taken bit by bit, so that the fold is a
  // tree of ORs rather than a chain of compares.
  ready_t preab_ready_nxt;
  logic   precharged_nxt;

  always_comb begin
    logic   [DBANKS-1:0] bank_ok;
    logic   [DBANKS-1:0] bank_high;
    logic   [DBANKS-1:0] bank_low;
    logic   [DBANKS-1:0] bank_done;
    ready_t              every_bank;
    for (int unsigned b = 0; b < DBANKS; b++) begin
      bank_ok[b]   = ready_of(bank_pre_nxt[b]).ok;
      bank_high[b] = bank_pre_nxt[b][1];
      bank_low[b]  = bank_pre_nxt[b][0];
      bank_done[b] = (bank_pre_nxt[b] == '0);
    end
    every_bank.ok = &bank_ok;
    every_bank.phase[1] = |bank_high;
    every_bank.phase[0] = every_bank.phase[1] ? |(bank_high & bank_low) : |bank_low;
    preab_ready_nxt = ready_max(every_bank, cmd_ready_nxt);
    precharged_nxt = &bank_done;
  end

  // MASK OF THE COMMAND REGISTERED NOW
  // A command that shares a rule with this one is held for the next cycle,
  // until the counters have taken this one in. At the default timing this
  // costs nothing, because every such rule is at least 8 nCK. The flags use
  // the present open state, so a bank that this command opens or closes is
  // held as well.
  logic [DBANKS-1:0] hold_bank;
  logic              hold_act;
  logic              hold_cas;
  logic              hold_all;
  logic              busy_nxt;

  always_comb begin
    hold_bank = '0;
    if (i_issue && i_cmd != CMD_NOP) hold_bank[i_bank] = 1'b1;
    hold_act = i_issue && (i_cmd == CMD_ACT);
    hold_cas = i_issue && (i_cmd inside {CMD_RD, CMD_RDA, CMD_WR, CMD_WRA});
    hold_all = i_issue && !(i_cmd inside {CMD_ACT, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA, CMD_PRE,
                                            CMD_NOP});
    busy_nxt = i_issue && (i_cmd != CMD_NOP);
  end

  logic   [DBANKS-1:0] pre_ok_r;
  ready_t [DBANKS-1:0] idle_ready_r;
  ready_t              cmd_ready_r;
  ready_t              preab_ready_r;
  logic                precharged_r;
  logic                busy_r;  // a command was registered in the last cycle

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_can_act     <= '0;
      o_can_pre     <= '0;
      o_can_rd      <= '0;
      o_can_wr      <= '0;
      pre_ok_r      <= '0;
      idle_ready_r  <= '0;
      cmd_ready_r   <= '0;
      preab_ready_r <= '0;
      precharged_r  <= 1'b1;
      busy_r        <= 1'b0;
    end else begin
      for (int unsigned b = 0; b < DBANKS; b++) begin
        logic allow;
        allow = i_queue_allow_nxt && !hold_all && !hold_bank[b] && !i_bank_hold_nxt[b];
        o_can_act[b] <= allow && !hold_act && !i_act_block_nxt[b] && !i_open[b] &&
            act_ready_nxt[b].ok;
        o_can_pre[b] <= allow && i_open[b] && pre_ready_nxt[b].ok;
        o_can_rd[b] <= allow && !hold_cas && i_open[b] && rd_ready_nxt[b].ok;
        o_can_wr[b] <= allow && !hold_cas && i_open[b] && wr_ready_nxt[b].ok;
        pre_ok_r[b] <= pre_ready_nxt[b].ok;
      end
      idle_ready_r  <= idle_ready_nxt;
      cmd_ready_r   <= cmd_ready_nxt;
      preab_ready_r <= preab_ready_nxt;
      precharged_r  <= precharged_nxt;
      busy_r        <= busy_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned b = 0; b < DBANKS; b++) begin
      o_act_phase[b] <= act_ready_nxt[b].phase;
      o_pre_phase[b] <= pre_ready_nxt[b].phase;
      o_rd_phase[b]  <= rd_ready_nxt[b].phase;
      o_wr_phase[b]  <= wr_ready_nxt[b].phase;
    end
  end

  logic unused_timing;
  assign unused_timing = ^{i_timing.t_refi, i_timing.t_phy_wrlat, i_timing.t_rddata_en};

  // WHOLE-SUBCHANNEL READINESS
  // The counters take an RDA or WRA one cycle late, so o_precharged also
  // waits out the cycle after one.
  always_comb begin
    ready_t idle;
    idle = cmd_ready_r;
    for (int unsigned b = 0; b < DBANKS; b++) idle = ready_max(idle, idle_ready_r[b]);
    o_preab_ok    = preab_ready_r.ok && !busy_r;
    o_preab_phase = preab_ready_r.phase;
    o_precharged  = precharged_r && !is_rda && !is_wra;
    o_idle_ok     = idle.ok && !busy_r;
    o_idle_phase  = idle.phase;
    o_any_ok      = cmd_ready_r.ok && !busy_r;
    o_any_phase   = cmd_ready_r.phase;
  end

  // RFMSB READINESS PER BANK ADDRESS
  always_comb begin
    for (int unsigned a = 0; a < (1 << BA_W); a++) begin
      ready_t sb;
      sb = cmd_ready_r;
      for (int unsigned b = a; b < DBANKS; b += (1 << BA_W)) sb = ready_max(sb, idle_ready_r[b]);
      o_sb_ok[a]    = sb.ok && !busy_r;
      o_sb_phase[a] = sb.phase;
    end
    for (int unsigned b = 0; b < DBANKS; b++) o_pre_ok[b] = pre_ok_r[b] && !busy_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic preab_points_met;

  always_comb begin
    preab_points_met = !busy_r;
    for (int unsigned b = 0; b < DBANKS; b++) begin
      if (bank_pre_r[b] > cnt_t'(i_phase)) preab_points_met = 1'b0;
    end
  end

  a_preab_after_precharge_points :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue && i_cmd == CMD_PREAB |-> preab_points_met);
`endif

endmodule
