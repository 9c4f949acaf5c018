// Unit testbench of the DFI unit with a write queue model and a PHY model.
module cml_mc_dfi_tb;
  import cml_mc_pkg::*;

  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned READS_IN_FLIGHT = 16;
  localparam int unsigned DECODE_CYCLES = 2;  // last valid read phase to the decoded beat
  localparam int unsigned MRR_CYCLES_MAX = 3;
  localparam int unsigned SUBCH_ID = 1;
  localparam logic [7:0] POISON_S1 = 8'h51;
  localparam int unsigned ACK_LATE = 3;  // cycles of grant on a quiet bus before the PHY ack
  localparam int unsigned PHYUPD_WAIT_MAX = 400;

  typedef logic [SYM_W-1:0] sym_t;
  typedef logic [CODEWORD_W-1:0] codeword_t;
  typedef logic [DFI_DATA_W-1:0] phase_data_t;
  typedef logic [DFI_CA_W-1:0] ca_t;

  // CLOCK, RESET, WATCHDOG
  logic clk = 1'b0;
  logic rst_n;
  int   cycle = 0;  // cycle of the inputs being driven

  always #5 clk = !clk;

  always @(posedge clk) begin
    if (cycle > WATCHDOG) fail("watchdog expired");
  end

  function automatic void fail(input string reason);
    $display("FAIL cml_mc_dfi_tb: %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endfunction

  // GF(2^8) MODEL
  int unsigned antilog  [510];
  int unsigned log_table[256];

  function automatic void build_tables();
    int unsigned value;
    value = 1;
    for (int i = 0; i < 255; i++) begin
      antilog[i] = value;
      log_table[value] = i;
      value = value << 1;
      if (value >= 256) value = value ^ 'h11D;
    end
    for (int i = 255; i < 510; i++) antilog[i] = antilog[i-255];
  endfunction

  function automatic sym_t mul(input sym_t a, input sym_t b);
    if (a == 0 || b == 0) return 0;
    return sym_t'(antilog[log_table[a]+log_table[b]]);
  endfunction

  function automatic sym_t divide(input sym_t a, input sym_t b);
    if (a == 0) return 0;
    return sym_t'(antilog[(log_table[a]+255-log_table[b])%255]);
  endfunction

  function automatic codeword_t model_encode(input logic [MC_WORD_W-1:0] data, input bit poison);
    sym_t data_s0;
    sym_t data_s1;
    sym_t check8;
    sym_t check9;
    data_s0 = 0;
    data_s1 = 0;
    for (int i = 0; i < DATA_SYMS; i++) begin
      data_s0 ^= data[i*8+:8];
      data_s1 ^= mul(data[i*8+:8], sym_t'(antilog[i]));
    end
    check8 = divide(data_s1 ^ mul(data_s0, sym_t'(antilog[9])), sym_t'(antilog[8] ^ antilog[9]));
    check9 = data_s0 ^ check8;
    if (poison) begin
      check8 ^= 8'hFF;
      check9 ^= 8'hFF;
    end
    return {check9, check8, data};
  endfunction

  typedef struct {
    logic [MC_WORD_W-1:0] data;
    ecc_status_e          status;
    int unsigned          device;
    logic [15:0]          syndrome;
  } outcome_t;

  // Unmarked, the error position is log(S1) - log(S0). Marked, the residual S1 + S0 alpha^m
  // must be zero (symbol m corrected) or the poison syndrome.
  function automatic outcome_t model_decode(input codeword_t codeword, input bit mark_valid,
                                            input int unsigned mark_device);
    outcome_t    outcome;
    sym_t        s0;
    sym_t        s1;
    sym_t        residual;
    int unsigned position;
    s0 = 0;
    s1 = 0;
    for (int i = 0; i < CODE_SYMS; i++) begin
      s0 ^= codeword[i*8+:8];
      s1 ^= mul(codeword[i*8+:8], sym_t'(antilog[i]));
    end
    outcome.data     = codeword[MC_WORD_W-1:0];
    outcome.status   = ECC_DETECTED;
    outcome.device   = 0;
    outcome.syndrome = {s1, s0};
    position         = CODE_SYMS;
    if (mark_valid && mark_device < CODE_SYMS) begin
      residual = s1 ^ mul(s0, sym_t'(antilog[mark_device]));
      if (residual == 0 && s0 == 0) outcome.status = ECC_CLEAN;
      else if (residual == 0) outcome.status = ECC_CORRECTED;
      else if (residual == POISON_S1) outcome.status = ECC_POISON;
      if (residual == 0 || residual == POISON_S1) position = mark_device;
    end else begin
      if (s0 == 0 && s1 == 0) outcome.status = ECC_CLEAN;
      else if (s0 == 0 && s1 == POISON_S1) outcome.status = ECC_POISON;
      else if (s0 != 0 && s1 != 0) begin
        position = (log_table[s1] + 255 - log_table[s0]) % 255;
        if (position < CODE_SYMS) outcome.status = ECC_CORRECTED;
        else position = CODE_SYMS;
      end
    end
    if (position < DATA_SYMS) outcome.data[position*8+:8] ^= s0;
    if (outcome.status == ECC_CORRECTED) outcome.device = position;
    return outcome;
  endfunction

  // Data and device mapping: device d gives beat bits [4d+3:4d], low nibble in the even beat
  function automatic phase_data_t to_phase(input codeword_t codeword);
    phase_data_t data;
    for (int d = 0; d < DEVICES; d++) begin
      for (int b = 0; b < 4; b++) begin
        data[4*d+b]    = codeword[8*d+b];
        data[40+4*d+b] = codeword[8*d+4+b];
      end
    end
    return data;
  endfunction

  function automatic codeword_t from_phase(input phase_data_t data);
    codeword_t codeword;
    for (int d = 0; d < DEVICES; d++) begin
      for (int b = 0; b < 4; b++) begin
        codeword[8*d+b]   = data[4*d+b];
        codeword[8*d+4+b] = data[40+4*d+b];
      end
    end
    return codeword;
  endfunction

  // COMMAND ENCODING TABLE
  function automatic bit spec_two_clocks(input dram_cmd_e cmd);
    return cmd inside {CMD_ACT, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA, CMD_MRW, CMD_MRR};
  endfunction

  function automatic void spec_ca(input dram_cmd_t command, output ca_t first, output ca_t second);
    logic [1:0] ba;
    logic [2:0] bg;
    ba     = command.addr.bank[1:0];
    bg     = command.addr.bank[4:2];
    first  = '1;
    second = '1;
    case (command.cmd)
      CMD_ACT: begin
        first[0]     = 0;
        first[1]     = 0;
        first[5:2]   = command.addr.row[3:0];
        first[7:6]   = ba;
        first[10:8]  = bg;
        first[13:11] = 0;
        second[11:0] = command.addr.row[15:4];
        second[12]   = 0;
        second[13]   = 0;
      end
      CMD_RD, CMD_RDA, CMD_WR, CMD_WRA: begin
        first[0] = 1;
        first[1] = 0;
        first[2] = 1;
        first[3] = 1;
        first[4] = command.cmd inside {CMD_RD, CMD_RDA};
        first[5] = 1;
        first[7:6] = ba;
        first[10:8] = bg;
        first[13:11] = 0;
        second[1:0] = 0;  // C3, C2
        second[8:2] = command.addr.col;
        second[9] = 1;
        second[10] = command.cmd inside {CMD_RD, CMD_WR};
        second[12:11] = 2'b11;
        second[13] = 0;
      end
      CMD_MRW, CMD_MRR: begin
        first[0] = 1;
        first[1] = 0;
        first[2] = 1;
        first[3] = 0;
        first[4] = (command.cmd == CMD_MRR);
        first[12:5] = command.mr_addr;
        first[13] = 1;
        second[10] = 0;
        second[13] = 0;
        if (command.cmd == CMD_MRW) second[7:0] = command.op;
        if (command.cmd == CMD_MRR) second[10:0] = 0;
      end
      CMD_PRE: begin
        first[4:0]   = 5'b11011;
        first[5]     = 0;
        first[7:6]   = ba;
        first[10:8]  = bg;
        first[13:11] = 0;
      end
      CMD_PREAB: begin
        first[4:0]   = 5'b01011;
        first[5]     = 0;
        first[10]    = 0;
        first[13:11] = 0;
      end
      CMD_REFAB: begin
        first[4:0]   = 5'b10011;
        first[5]     = 0;
        first[9]     = 1;
        first[10]    = 0;
        first[13:11] = 0;
      end
      CMD_RFMAB: begin
        first[4:0]   = 5'b10011;
        first[5]     = 0;
        first[9]     = 0;
        first[10]    = 0;
        first[13:11] = 0;
      end
      CMD_RFMSB: begin
        first[4:0]   = 5'b10011;
        first[5]     = 0;
        first[7:6]   = ba;
        first[9]     = 0;
        first[10]    = 1;
        first[13:11] = 0;
      end
      CMD_MPC: begin
        first[4:0]  = 5'b01111;
        first[12:5] = command.op;
        first[13]   = 1;
      end
      default: ;  // NOP, every bit high
    endcase
  endfunction

  // DUT
  mc_cfg_t                                cfg;
  dram_cmd_t                              cmd;
  logic                                   wr_beat_valid;
  wr_beat_t                               wr_beat;
  logic                                   rd_beat_valid;
  rd_beat_t                               rd_beat;
  logic                                   mrr_valid;
  logic        [       7:0]               mrr_data;
  logic                                   dfi_reset_n_in;
  logic                                   init_start;
  logic                                   init_complete;
  logic                                   dfi_reset_n;
  logic        [PHASES-1:0][DFI_CA_W-1:0] dfi_address;
  logic        [PHASES-1:0]               dfi_cs_n;
  logic        [PHASES-1:0]               dfi_wrdata_en;
  phase_data_t [PHASES-1:0]               dfi_wrdata;
  logic        [PHASES-1:0]               dfi_rddata_en;
  phase_data_t [PHASES-1:0]               dfi_rddata;
  logic        [PHASES-1:0]               dfi_rddata_valid;
  logic                                   dfi_init_start;
  logic                                   dfi_init_complete;
  logic                                   dfi_ctrlupd_req;
  logic                                   dfi_phyupd_ack;
  ecc_event_t                             ecc_event;
  logic                                   alert;
  logic                                   upd_req;
  logic                                   upd_grant;
  logic                                   refresh_gap;
  logic                                   dfi_ctrlupd_ack;
  logic                                   dfi_phyupd_req;
  logic        [       1:0]               dfi_phyupd_type;
  logic        [PHASES-1:0]               dfi_alert_n;

  cml_mc_dfi #(
      .SUBCH_ID(SUBCH_ID)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cfg              (cfg),
      .i_cmd              (cmd),
      .i_wr_beat_valid    (wr_beat_valid),
      .i_wr_beat          (wr_beat),
      .o_rd_beat_valid    (rd_beat_valid),
      .o_rd_beat          (rd_beat),
      .o_ecc_event        (ecc_event),
      .o_mrr_valid        (mrr_valid),
      .o_mrr_data         (mrr_data),
      .i_dfi_reset_n      (dfi_reset_n_in),
      .i_init_start       (init_start),
      .o_init_complete    (init_complete),
      .o_alert            (alert),
      .o_upd_req          (upd_req),
      .i_upd_grant        (upd_grant),
      .i_refresh_gap      (refresh_gap),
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
      .i_dfi_alert_n      (dfi_alert_n)
  );

  // EXPECTATIONS
  // Keyed by DRAM clock: 4 x cycle + phase
  typedef struct {
    bit  cs_n;
    ca_t ca;
  } ca_expect_t;

  typedef struct {
    rd_tag_t     tag;
    bit          mrr;
    logic [7:0]  mr_value;
    dram_addr_t  addr;
    phase_data_t words[8];
    codeword_t   stored[8];
    longint      ready_nck;      // first DRAM clock the PHY may return data
    int          done_cycle[2];  // cycle of the last valid phase of each AXI beat
  } burst_t;

  ca_expect_t ca_expect[longint];
  phase_data_t wr_expect[longint];
  bit rden_expect[longint];
  wr_beat_t wr_beat_plan[int];
  burst_t bursts[$];  // reads in command order, until their data is checked
  int phy_burst;  // index in bursts of the burst being returned
  int phy_word;  // next word of that burst

  // Test knobs
  int unsigned cmd_rate;  // percent of cycles with a command
  int unsigned wr_weight;
  int unsigned rd_weight;
  int unsigned mrr_weight;
  int unsigned other_weight;
  int unsigned phy_latency_max;  // DRAM clocks after the read enables
  int unsigned phy_valid_rate;  // percent of phases used when data is ready
  int unsigned error_rate;  // percent of read words with an injected error
  int unsigned marked_error_rate;  // percent of read words with errors on the marked device
  int unsigned alert_rate;  // percent of cycles that toggle the alert
  int unsigned phyupd_rate;  // percent of idle cycles in which the PHY requests an update
  int unsigned gap_rate;  // percent of cycles that start a refresh gap
  int forced_phase;  // -1 for random

  // Records
  longint last_wr_start;
  longint last_rd_start;
  bit spill_pending;
  int unsigned phase_seen[16][PHASES];
  int unsigned words_corrected;
  int unsigned words_poisoned;
  int unsigned words_status[4];
  int unsigned events_checked;
  int unsigned alert_cycles;
  int unsigned phy_updates;
  int unsigned ctrl_updates;
  int unsigned granted_cycles;
  int unsigned phyupd_wait_max;
  int unsigned beats_checked;
  int unsigned mrr_checked;
  int unsigned writes_checked;
  int unsigned reset_cycles;  // cycles of reset still to drive
  bit read_after_reset;  // a read in the first cycle after reset
  int unsigned stray_words;  // valid phases of a burst cut off by reset, still to send
  int unsigned strays_sent;
  logic reset_n_last;
  logic reset_out_last;  // o_dfi_reset_n at the last check
  bit   reads_open;  // a read is on the DFI or its data is not yet out
  bit   reads_open_at_edge;  // as seen by the unit at the last edge
  logic init_start_last;
  logic init_complete_last;

  function automatic int unsigned reads_waiting();
    return bursts.size();
  endfunction

  function automatic dram_cmd_t random_command(input dram_cmd_e kind, input int unsigned phase);
    dram_cmd_t command;
    command.cmd     = kind;
    command.phase   = PHASE_W'(phase);
    command.addr    = dram_addr_t'({$urandom, $urandom});
    command.mr_addr = 8'($urandom);
    command.op      = 8'($urandom);
    command.tag     = rd_tag_t'($urandom);
    if (kind == CMD_MRR) command.tag.kind = RD_MRR;
    else if (command.tag.kind == RD_MRR) command.tag.kind = RD_HOST;
    return command;
  endfunction

  // ISSUE
  // Book the command's CA words, its data window and, for a read, its burst.
  function automatic void issue(input dram_cmd_t command);
    ca_t    first;
    ca_t    second;
    longint nck;
    nck = 4 * longint'(cycle) + longint'(command.phase);
    spec_ca(command, first, second);
    ca_expect[nck] = '{cs_n: 0, ca: first};
    if (spec_two_clocks(command.cmd)) ca_expect[nck+1] = '{cs_n: 1, ca: second};
    phase_seen[int'(command.cmd)][command.phase]++;

    if (command.cmd inside {CMD_WR, CMD_WRA}) begin
      longint start;
      start = nck + longint'(cfg.timing.t_phy_wrlat);
      last_wr_start = start;
      for (int b = 0; b < MC_BEATS; b++) begin
        wr_beat_t beat;
        beat.beat   = b[0];
        beat.data   = {8{$urandom}};
        beat.poison = ($urandom_range(9) == 0) ? beat_flags_t'($urandom) : '0;
        for (int w = 0; w < MC_WORDS_PER_BEAT; w++) begin
          wr_expect[start+4*b+w] = to_phase(model_encode(beat.data[64*w+:64], beat.poison[w]));
        end
        wr_beat_plan[cycle+1+b] = beat;
      end
      writes_checked++;
    end

    if (command.cmd inside {CMD_RD, CMD_RDA, CMD_MRR}) begin
      burst_t burst;
      longint start;
      start = nck + longint'(cfg.timing.t_rddata_en);
      last_rd_start = start;
      for (int k = 0; k < BURST_NCK; k++) rden_expect[start+k] = 1;
      burst.tag        = command.tag;
      burst.addr       = command.addr;
      burst.mrr        = (command.cmd == CMD_MRR);
      burst.mr_value   = 8'($urandom);
      burst.ready_nck  = start + longint'($urandom_range(phy_latency_max));
      burst.done_cycle = '{-1, -1};
      for (int w = 0; w < BURST_NCK; w++) begin
        logic        [MC_WORD_W-1:0] data;
        codeword_t                   stored;
        int unsigned                 pick;
        data   = {$urandom, $urandom};
        stored = model_encode(data, $urandom_range(19) == 0);
        if (marked_error_rate != 0 && $urandom_range(99) < marked_error_rate) begin
          pick = cfg.mark_device[SUBCH_ID];
          if (pick < CODE_SYMS) stored[8*pick+:8] ^= sym_t'($urandom_range(255));
          if ($urandom_range(1) == 0) begin
            pick = $urandom_range(9);
            stored[8*pick+:8] ^= sym_t'($urandom_range(255, 1));
          end
        end else if ($urandom_range(99) < error_rate) begin
          pick = $urandom_range(9);
          stored[8*pick+:8] ^= sym_t'($urandom_range(255, 1));
          if ($urandom_range(4) == 0) begin
            pick = $urandom_range(9);
            stored[8*pick+:8] ^= sym_t'($urandom_range(255, 1));
          end
        end
        burst.words[w]  = to_phase(stored);
        burst.stored[w] = stored;
      end
      if (burst.mrr) burst.words[0][7:0] = burst.mr_value;
      bursts.push_back(burst);
    end
  endfunction

  // A command may start where it leaves the other's second clock and the data windows alone.
  function automatic bit can_issue(input dram_cmd_t command);
    longint nck;
    nck = 4 * longint'(cycle) + longint'(command.phase);
    if (spill_pending && command.phase == 0) return 0;
    if (command.cmd inside {CMD_WR, CMD_WRA}) begin
      if (nck + longint'(cfg.timing.t_phy_wrlat) < last_wr_start + longint'(BURST_NCK)) return 0;
    end
    if (command.cmd inside {CMD_RD, CMD_RDA, CMD_MRR}) begin
      if (nck + longint'(cfg.timing.t_rddata_en) < last_rd_start + longint'(BURST_NCK)) return 0;
      if (reads_waiting() >= int'(READS_IN_FLIGHT)) return 0;
    end
    return 1;
  endfunction

  function automatic dram_cmd_e pick_kind();
    int unsigned total;
    int unsigned draw;
    dram_cmd_e   others[10];
    others = '{
        CMD_ACT,
        CMD_PRE,
        CMD_PREAB,
        CMD_REFAB,
        CMD_RFMAB,
        CMD_RFMSB,
        CMD_MRW,
        CMD_MPC,
        CMD_NOP,
        CMD_ACT
    };
    total = wr_weight + rd_weight + mrr_weight + other_weight;
    draw = $urandom_range(total - 1);
    if (draw < wr_weight) return ($urandom_range(1) != 0) ? CMD_WR : CMD_WRA;
    draw -= wr_weight;
    if (draw < rd_weight) return ($urandom_range(1) != 0) ? CMD_RD : CMD_RDA;
    draw -= rd_weight;
    if (draw < mrr_weight) return CMD_MRR;
    return others[$urandom_range(9)];
  endfunction

  // PHY RETURN
  // Valid phases carry the words of the bursts in order, from each burst's ready clock on.
  function automatic void drive_phy();
    dfi_rddata_valid = '0;
    for (int p = 0; p < PHASES; p++) begin
      longint nck;
      nck = 4 * longint'(cycle) + longint'(p);
      dfi_rddata[p] = {$urandom, $urandom, $urandom};
      if (stray_words != 0 && bursts.size() == 0) begin
        dfi_rddata_valid[p] = 1'b1;
        stray_words--;
        strays_sent++;
      end else if (phy_burst < bursts.size() && bursts[phy_burst].ready_nck <= nck && $urandom_range(
              99
          ) < phy_valid_rate) begin
        dfi_rddata_valid[p] = 1'b1;
        dfi_rddata[p] = bursts[phy_burst].words[phy_word];
        if (phy_word == 3) bursts[phy_burst].done_cycle[0] = cycle;
        if (phy_word == 7) bursts[phy_burst].done_cycle[1] = cycle;
        phy_word++;
        if (phy_word == BURST_NCK) begin
          phy_word = 0;
          phy_burst++;
        end
      end
    end
  endfunction

  // SCHEDULER, PHY UPDATE AND ALERT MODELS
  // The grant is a register of the update request, raised after a random delay and dropped
  // in the cycle after the request falls. No command issues while it is high.
  bit          updates_on;  // the PHY may request updates
  int unsigned grant_delay_max;
  int unsigned grant_delay;
  logic        upd_req_last;
  logic        phy_req_last;
  int          phy_hold;  // cycles the PHY keeps its request after the ack, -1 before it
  int          phy_req_start;
  int unsigned quiet_grant_cycles;
  logic        alert_expect;
  int unsigned gap_left;
  bit          gap_seen;  // a refresh gap since the controller update became due
  logic        ctrl_last;
  int          ctrl_start;
  int          ctrl_end;  // first cycle after the last controller update, or its enable

  function automatic void reset_update_models();
    upd_grant          = 1'b0;
    grant_delay        = 0;
    upd_req_last       = 1'b0;
    phy_req_last       = 1'b0;
    dfi_phyupd_req     = 1'b0;
    phy_hold           = -1;
    quiet_grant_cycles = 0;
    alert_expect       = 1'b0;
    dfi_alert_n        = '1;
    gap_left           = 0;
    refresh_gap        = 1'b0;
    gap_seen           = 0;
    ctrl_last          = 1'b0;
    ctrl_end           = cycle;
  endfunction

  function automatic void drive_update_models();
    if (!upd_req_last) begin
      upd_grant   = 1'b0;
      grant_delay = $urandom_range(grant_delay_max);
    end else if (!upd_grant) begin
      if (grant_delay == 0) upd_grant = 1'b1;
      else grant_delay--;
    end

    if (gap_left != 0) gap_left--;
    else if ($urandom_range(99) < gap_rate) gap_left = $urandom_range(60, 20);
    refresh_gap = (gap_left != 0);
    if (refresh_gap && cycle - ctrl_end >= int'(cfg.ctrlupd_interval)) gap_seen = 1;

    if (!dfi_phyupd_req) begin
      if (updates_on && $urandom_range(999) < 10 * phyupd_rate) begin
        dfi_phyupd_req = 1'b1;
        phy_req_start  = cycle;
        phy_hold       = -1;
      end
    end else if (phy_hold == 0) begin
      dfi_phyupd_req = 1'b0;
    end else if (phy_hold > 0) begin
      phy_hold--;
    end
    dfi_phyupd_type = 2'($urandom);
    dfi_ctrlupd_ack = dfi_ctrlupd_req && $urandom_range(1) != 0;

    dfi_alert_n = ($urandom_range(99) < alert_rate) ? PHASES'($urandom) : '1;
  endfunction

  // Checked at the falling edge, after the data phases of the cycle are checked
  function automatic void check_updates();
    bit bus_quiet;
    bus_quiet = wr_expect.size() == 0 && rden_expect.size() == 0 && phy_burst == bursts.size();

    if (alert !== alert_expect) fail($sformatf("alert %b, expected %b", alert, alert_expect));
    alert_expect = (dfi_alert_n != '1);
    alert_cycles += alert;

    if (upd_grant && dfi_cs_n !== '1) fail("command phase while the update grant is high");
    granted_cycles += upd_grant;
    if (dfi_phyupd_ack && dfi_ctrlupd_req) fail("PHY ack and controller update together");
    if (dfi_phyupd_ack === 1'b1 && !phy_req_last) fail("PHY ack without a PHY request");
    if ((dfi_phyupd_ack || dfi_ctrlupd_req) && (!upd_grant || !upd_req)) begin
      fail("update window without the grant");
    end
    if (dfi_phyupd_ack || dfi_ctrlupd_req) begin
      if (dfi_wrdata_en !== '0 || dfi_rddata_en !== '0 || !bus_quiet) begin
        fail("data traffic of an earlier command in an update window");
      end
    end

    // PHY update
    if (phy_req_last && !ctrl_last && upd_req !== 1'b1) begin
      fail("PHY request not passed on to the scheduler");
    end
    if (dfi_phyupd_ack && phy_hold < 0) begin
      phy_hold = $urandom_range(12);
      phy_updates++;
      if (cycle - phy_req_start > int'(phyupd_wait_max)) phyupd_wait_max = cycle - phy_req_start;
    end
    if (dfi_phyupd_req && phy_hold < 0 && cycle - phy_req_start > int'(PHYUPD_WAIT_MAX)) begin
      fail("PHY update request not acknowledged");
    end
    if (dfi_phyupd_req && phy_hold < 0 && upd_grant && bus_quiet && !dfi_ctrlupd_req) begin
      quiet_grant_cycles++;
    end else begin
      quiet_grant_cycles = 0;
    end
    if (quiet_grant_cycles > ACK_LATE) fail("PHY ack late on a granted, quiet bus");

    // Controller update
    if (dfi_ctrlupd_req && !ctrl_last) begin
      ctrl_start = cycle;
      if (!gap_seen) fail("controller update outside a refresh gap");
      if (cycle - ctrl_end < int'(cfg.ctrlupd_interval)) fail("controller update too early");
    end
    if (!dfi_ctrlupd_req && ctrl_last) begin
      int unsigned length;
      length = (cfg.ctrlupd_time == 0) ? 1 : cfg.ctrlupd_time;
      if (cycle - ctrl_start != int'(length)) begin
        fail($sformatf("dfi_ctrlupd_req high %0d cycles, expected %0d", cycle - ctrl_start, length
             ));
      end
      ctrl_end = cycle;
      gap_seen = 0;
      ctrl_updates++;
    end

    upd_req_last = upd_req;
    phy_req_last = dfi_phyupd_req;
    ctrl_last    = dfi_ctrlupd_req;
  endfunction

  // DRIVE ONE CYCLE
  function automatic void drive(input bit allow_commands);
    dram_cmd_t command;
    bit        first_after_reset;
    first_after_reset = 0;
    if (reset_cycles != 0) begin
      rst_n            = 1'b0;
      cmd              = '0;
      wr_beat_valid    = 1'b0;
      dfi_rddata_valid = '0;
      reset_cycles--;
      reset_update_models();
      reset_out_last     = 1'b0;
      reads_open         = 0;
      reads_open_at_edge = 0;
      return;
    end
    if (!rst_n) begin
      rst_n = 1'b1;
      reset_models();
      reset_update_models();
      first_after_reset = 1;
    end
    drive_update_models();
    reads_open_at_edge = reads_open;
    command = random_command(CMD_NONE, 0);
    command.cmd = CMD_NONE;
    if (first_after_reset && read_after_reset) begin
      command = random_command(CMD_RD, 1);
    end else if (allow_commands && !upd_grant && $urandom_range(99) < cmd_rate) begin
      dram_cmd_t   candidate;
      int unsigned phase;
      phase = (forced_phase >= 0) ? forced_phase : $urandom_range(PHASES - 1);
      candidate = random_command(pick_kind(), phase);
      if (can_issue(candidate)) command = candidate;
    end
    cmd = command;
    if (command.cmd != CMD_NONE) issue(command);
    spill_pending = (command.cmd != CMD_NONE) && spec_two_clocks(command.cmd) &&
        command.phase == 2'd3;

    if (wr_beat_plan.exists(cycle)) begin
      wr_beat_valid = 1'b1;
      wr_beat       = wr_beat_plan[cycle];
      wr_beat_plan.delete(cycle);
    end else begin
      wr_beat_valid = 1'b0;
      wr_beat = wr_beat_t'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      });
    end
    drive_phy();

    reset_n_last       = first_after_reset ? 1'b0 : dfi_reset_n_in;
    init_start_last    = first_after_reset ? 1'b0 : init_start;
    init_complete_last = first_after_reset ? 1'b0 : dfi_init_complete;
    if ($urandom_range(15) == 0) init_start = !init_start;
    if ($urandom_range(15) == 0) dfi_init_complete = !dfi_init_complete;
    if ($urandom_range(15) == 0) dfi_reset_n_in = !dfi_reset_n_in;
    if (first_after_reset) reset_out_last = 1'b0;
    reads_open = bursts.size() != 0;
  endfunction

  // CHECK ONE CYCLE
  function automatic void check();
    for (int p = 0; p < PHASES; p++) begin
      longint     nck;
      ca_expect_t want;
      nck  = 4 * longint'(cycle) + longint'(p);
      want = '{cs_n: 1, ca: '1};
      if (ca_expect.exists(nck)) begin
        want = ca_expect[nck];
        ca_expect.delete(nck);
      end
      if (dfi_cs_n[p] !== want.cs_n || dfi_address[p] !== want.ca) begin
        fail($sformatf(
             "phase %0d: cs_n %b CA %h, expected %b %h",
             p,
             dfi_cs_n[p],
             dfi_address[p],
             want.cs_n,
             want.ca
             ));
      end

      if (dfi_wrdata_en[p] !== wr_expect.exists(nck)) begin
        fail($sformatf(
             "phase %0d: wrdata_en %b, expected %b", p, dfi_wrdata_en[p], wr_expect.exists(nck)));
      end
      if (wr_expect.exists(nck)) begin
        if (dfi_wrdata[p] !== wr_expect[nck]) begin
          fail($sformatf("phase %0d: wrdata %h, expected %h", p, dfi_wrdata[p], wr_expect[nck]));
        end
        wr_expect.delete(nck);
      end

      if (dfi_rddata_en[p] !== rden_expect.exists(nck)) begin
        fail($sformatf(
             "phase %0d: rddata_en %b, expected %b", p, dfi_rddata_en[p], rden_expect.exists(nck)));
      end
      rden_expect.delete(nck);
    end

    check_read_out();

    // The DRAM reset waits for the reads on the DFI. The testbench's reads stay open until their
    // data is out, a little longer than the unit's tags, so either value is taken then.
    if (reset_n_last === 1'b1) begin
      if (dfi_reset_n !== 1'b1) fail("dfi_reset_n low one cycle after its control was high");
    end else if (!(reset_out_last === 1'b1 && reads_open_at_edge)) begin
      if (dfi_reset_n !== 1'b0) fail("dfi_reset_n high with its control low and no read open");
    end
    reset_out_last = dfi_reset_n;
    if (dfi_init_start !== init_start_last)
      fail("dfi_init_start is not its control one cycle late");
    if (init_complete !== init_complete_last) fail("init complete is not the PHY's one cycle late");
    check_updates();
  endfunction

  // In the last reset cycle every register has seen at least two reset edges.
  function automatic void check_in_reset();
    if (dfi_cs_n !== '1 || dfi_wrdata_en !== '0 || dfi_rddata_en !== '0 || rd_beat_valid !== 0
        || mrr_valid !== 0 || dfi_reset_n !== 0 || dfi_init_start !== 0 || init_complete !== 0
        || ecc_event.valid !== 0 || alert !== 0 || upd_req !== 0 || dfi_phyupd_ack !== 0
        || dfi_ctrlupd_req !== 0) begin
      fail("outputs active in reset");
    end
  endfunction

  // READ DATA OUT
  // The head burst's beats come out DECODE_CYCLES after their last valid phase; an MRR value
  // comes out within MRR_CYCLES_MAX of its first beat and never as a read beat.
  int unsigned head_beat;  // next beat of the head burst

  function automatic void check_read_out();
    bit expect_beat;
    bit expect_mrr_by_now;
    expect_beat = 0;
    expect_mrr_by_now = 0;
    if (bursts.size() != 0 && !bursts[0].mrr && bursts[0].done_cycle[head_beat] >= 0
        && bursts[0].done_cycle[head_beat] + DECODE_CYCLES == cycle) begin
      expect_beat = 1;
    end
    if (bursts.size() != 0 && bursts[0].mrr && bursts[0].done_cycle[0] >= 0
        && bursts[0].done_cycle[0] + MRR_CYCLES_MAX < cycle) begin
      expect_mrr_by_now = 1;
    end

    if (rd_beat_valid !== expect_beat) begin
      fail($sformatf("read beat valid %b, expected %b", rd_beat_valid, expect_beat));
    end
    if (!expect_beat && ecc_event.valid !== 1'b0) fail("ECC event with no read beat");
    if (expect_beat) begin
      burst_t   head;
      outcome_t outcome   [MC_WORDS_PER_BEAT];
      bit       any_error;
      head = bursts[0];
      any_error = 0;
      for (int w = 0; w < MC_WORDS_PER_BEAT; w++) begin
        outcome[w] = model_decode(head.stored[4*head_beat+w], cfg.mark_valid[SUBCH_ID],
                                  cfg.mark_device[SUBCH_ID]);
        if (outcome[w].status != ECC_CLEAN) any_error = 1;
        words_status[int'(outcome[w].status)]++;
      end
      if (ecc_event.valid !== any_error) begin
        fail($sformatf("ECC event valid %b, expected %b", ecc_event.valid, any_error));
      end
      if (any_error) begin
        if (ecc_event.kind !== head.tag.kind || ecc_event.addr !== head.addr
            || ecc_event.beat !== head_beat[0]) begin
          fail($sformatf(
               "ECC event kind %0d addr %h beat %b, expected %0d %h %b",
               ecc_event.kind,
               ecc_event.addr,
               ecc_event.beat,
               head.tag.kind,
               head.addr,
               head_beat[0]
               ));
        end
        for (int w = 0; w < MC_WORDS_PER_BEAT; w++) begin
          if (ecc_event.word[w].status !== outcome[w].status
              || 32'(ecc_event.word[w].device) !== outcome[w].device
              || ecc_event.word[w].syndrome !== outcome[w].syndrome) begin
            fail($sformatf(
                 "ECC event word %0d: status %0d device %0d syndrome %h, expected %0d %0d %h",
                 w,
                 ecc_event.word[w].status,
                 ecc_event.word[w].device,
                 ecc_event.word[w].syndrome,
                 outcome[w].status,
                 outcome[w].device,
                 outcome[w].syndrome
                 ));
          end
        end
        events_checked++;
      end
      if (rd_beat.tag !== head.tag || rd_beat.beat !== head_beat[0]) begin
        fail($sformatf(
             "read beat tag %h beat %b, expected %h %b",
             rd_beat.tag,
             rd_beat.beat,
             head.tag,
             head_beat[0]
             ));
      end
      for (int w = 0; w < MC_WORDS_PER_BEAT; w++) begin
        outcome_t want;
        bit       corrected;
        bit       poison;
        want      = outcome[w];
        corrected = (want.status == ECC_CORRECTED);
        poison    = want.status inside {ECC_DETECTED, ECC_POISON};
        if (rd_beat.data[64*w+:64] !== want.data || rd_beat.corrected[w] !== corrected
            || rd_beat.poison[w] !== poison) begin
          fail($sformatf(
               "read word %0d: %h corrected %b poison %b, expected %h %b %b",
               4 * head_beat + w,
               rd_beat.data[64*w+:64],
               rd_beat.corrected[w],
               rd_beat.poison[w],
               want.data,
               corrected,
               poison
               ));
        end
        words_corrected += corrected;
        words_poisoned += poison;
      end
      beats_checked++;
      if (head_beat == 1) begin
        void'(bursts.pop_front());
        phy_burst--;
        head_beat = 0;
      end else begin
        head_beat = 1;
      end
    end

    if (mrr_valid === 1'b1) begin
      if (bursts.size() == 0 || !bursts[0].mrr || bursts[0].done_cycle[0] < 0) begin
        fail("MRR data with no MRR returned");
      end
      if (mrr_data !== bursts[0].mr_value) begin
        fail($sformatf("MRR data %h, expected %h", mrr_data, bursts[0].mr_value));
      end
      mrr_checked++;
      bursts[0].mrr = 0;
      bursts[0].done_cycle = '{-2, -2};  // data of an MRR burst never comes out
    end else if (expect_mrr_by_now) begin
      fail("MRR data late or missing");
    end

    // An MRR burst leaves once its data is all returned and its value is out.
    if (bursts.size() != 0 && bursts[0].done_cycle[0] == -2 && phy_burst > 0) begin
      void'(bursts.pop_front());
      phy_burst--;
    end
  endfunction

  function automatic void reset_models();
    ca_expect.delete();
    wr_expect.delete();
    rden_expect.delete();
    wr_beat_plan.delete();
    bursts.delete();
    phy_burst     = 0;
    phy_word      = 0;
    head_beat     = 0;
    spill_pending = 0;
    last_wr_start = -100;
    last_rd_start = -100;
  endfunction

  function automatic bit traffic_idle();
    return bursts.size() == 0 && wr_expect.size() == 0 && ca_expect.size() == 0
        && rden_expect.size() == 0 && wr_beat_plan.size() == 0;
  endfunction

  // CYCLE PROCESS
  // Inputs change one time unit after the rising edge and outputs are checked at the falling
  // edge, both from these two processes only.
  bit commands_on;

  always @(posedge clk) begin
    #1;
    cycle++;
    drive(commands_on);
  end

  always @(negedge clk) begin
    if (rst_n) check();
    else if (reset_cycles == 0 && cycle > 0) check_in_reset();
  end

  task automatic drain(input string what);
    int start;
    commands_on = 0;
    start = cycle;
    while (!traffic_idle()) begin
      @(negedge clk);
      if (cycle - start > 2000) fail($sformatf("%s: traffic did not drain", what));
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic run(input string what, input int unsigned cycles);
    commands_on = 1;
    repeat (cycles) @(negedge clk);
    drain(what);
    $display("%s: done at cycle %0d", what, cycle);
  endtask

  task automatic set_latencies(input int unsigned write_latency, input int unsigned read_latency);
    cfg.timing.t_phy_wrlat = 8'(write_latency);
    cfg.timing.t_rddata_en = 8'(read_latency);
  endtask

  int seed;

  initial begin
    static int unsigned write_latencies[11] = '{16, 17, 18, 19, 20, 23, 24, 29, 32, 35, 36};
    static int unsigned read_latencies [ 6] = '{4, 5, 26, 27, 64, 255};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    build_tables();
    cfg                = '0;
    cfg.timing         = TIMING_RESET;
    rst_n              = 1'b0;
    reset_cycles       = 4;
    cmd                = '0;
    wr_beat_valid      = 1'b0;
    dfi_rddata_valid   = '0;
    dfi_rddata         = '0;
    dfi_reset_n_in     = 1'b0;
    init_start         = 1'b0;
    dfi_init_complete  = 1'b0;
    reset_n_last       = 1'b0;
    init_start_last    = 1'b0;
    init_complete_last = 1'b0;
    commands_on        = 0;
    cmd_rate           = 100;
    wr_weight          = 1;
    rd_weight          = 1;
    mrr_weight         = 0;
    other_weight       = 2;
    phy_latency_max    = 40;
    phy_valid_rate     = 100;
    error_rate         = 0;
    marked_error_rate  = 0;
    alert_rate         = 5;
    phyupd_rate        = 0;
    gap_rate           = 0;
    updates_on         = 0;
    grant_delay_max    = 20;
    phyupd_wait_max    = 0;
    forced_phase       = -1;
    read_after_reset   = 1;
    stray_words        = 0;
    strays_sent        = 0;
    reset_models();
    reset_update_models();
    wait (rst_n);

    // COMMANDS AT EVERY PHASE
    // Each phase in turn, then random phases, where a two-clock command in phase 3 is often
    // followed at once by a command in phase 1 to 3
    for (int p = 0; p < PHASES; p++) begin
      forced_phase = p;
      run($sformatf("commands in phase %0d", p), 400);
    end
    forced_phase = -1;
    cmd_rate     = 50;
    run("commands at random phases", 3000);

    // WRITE DATA PLACEMENT
    cmd_rate     = 90;
    wr_weight    = 6;
    rd_weight    = 0;
    other_weight = 1;
    foreach (write_latencies[i]) begin
      set_latencies(write_latencies[i], 26);
      run($sformatf("writes at t_phy_wrlat %0d", write_latencies[i]), 1500);
    end

    // READ RETURN
    // Dense and sparse valid phases, random PHY latency, errors, tags in command order
    wr_weight    = 0;
    rd_weight    = 6;
    other_weight = 1;
    error_rate   = 30;
    foreach (read_latencies[i]) begin
      set_latencies(24, read_latencies[i]);
      phy_valid_rate = (i % 2 == 0) ? 100 : 60;
      run($sformatf("reads at t_rddata_en %0d", read_latencies[i]), 2000);
    end
    set_latencies(24, 26);
    phy_latency_max = 3;
    phy_valid_rate  = 100;
    run("reads back to back", 2000);
    phy_latency_max = 80;
    phy_valid_rate  = 35;
    run("reads with long gaps", 3000);

    // MRR
    phy_latency_max = 40;
    phy_valid_rate  = 80;
    mrr_weight      = 3;
    run("mode register reads among reads", 3000);

    // EVERYTHING
    wr_weight    = 3;
    rd_weight    = 3;
    mrr_weight   = 1;
    other_weight = 3;
    cmd_rate     = 80;
    set_latencies(20, 22);
    run("mixed traffic", 6000);

    // DEVICE MARK
    // Only the mark of this unit's subchannel counts. Errors go on the marked device and one
    // other, and every decoded beat with a word that is not clean gives an event.
    wr_weight         = 1;
    rd_weight         = 6;
    mrr_weight        = 1;
    other_weight      = 1;
    error_rate        = 10;
    marked_error_rate = 40;
    for (int m = 0; m < 12; m += 3) begin
      cfg.mark_valid[SUBCH_ID]    = 1'b1;
      cfg.mark_device[SUBCH_ID]   = DEVICE_W'(m);
      cfg.mark_valid[1-SUBCH_ID]  = 1'b1;
      cfg.mark_device[1-SUBCH_ID] = DEVICE_W'((m + 5) % CODE_SYMS);
      run($sformatf("reads with device %0d marked", m), 2000);
    end
    cfg.mark_valid       = '0;
    marked_error_rate    = 0;

    // UPDATES AND ALERT IN TRAFFIC
    // PHY requests at random, controller updates every 400 cycles in refresh gaps, grants
    // after up to 20 cycles, and the alert toggling
    wr_weight            = 3;
    rd_weight            = 3;
    mrr_weight           = 1;
    other_weight         = 2;
    cmd_rate             = 70;
    updates_on           = 1;
    phyupd_rate          = 1;
    gap_rate             = 1;
    alert_rate           = 30;
    cfg.ctrlupd_enable   = 1'b1;
    cfg.ctrlupd_interval = 20'd400;
    cfg.ctrlupd_time     = 8'd16;
    ctrl_end             = cycle;
    run("PHY and controller updates in traffic", 8000);
    if (phy_updates == 0 || ctrl_updates == 0) fail("an update kind never ran");
    cfg.ctrlupd_time     = 8'd0;
    cfg.ctrlupd_interval = 20'd50;
    grant_delay_max      = 0;
    set_latencies(36, 64);
    run("short controller updates, long latencies", 3000);
    set_latencies(20, 22);
    cfg.ctrlupd_enable = 1'b0;
    updates_on         = 0;
    repeat (PHYUPD_WAIT_MAX) @(negedge clk);
    if (upd_req !== 1'b0 || dfi_phyupd_req !== 1'b0) fail("update request left high");
    grant_delay_max = 20;
    alert_rate      = 5;

    // RESET IN TRAFFIC
    // Everything in flight is dropped, and a read issued in the first cycle after reset
    // goes through.
    commands_on     = 1;
    repeat (300) @(negedge clk);
    reset_cycles = 3;
    wait (!rst_n);
    wait (rst_n);
    run("traffic after reset", 2000);

    // STRAY READ PHASES AFTER RESET
    // The PHY returns the tail of a burst after the controller's reset, with no read queued.
    // Those phases must not be taken as words of the next burst.
    read_after_reset = 0;
    reset_cycles     = 3;
    wait (!rst_n);
    wait (rst_n);
    stray_words = 5;
    repeat (6) @(negedge clk);
    read_after_reset = 1;
    if (stray_words != 0) fail("stray read phases not sent");
    run("reads after stray phases", 1500);
    $display("stray read phases after reset: %0d", strays_sent);

    // COVERAGE OF PHASES
    for (int kind = CMD_ACT; kind <= CMD_NOP; kind++) begin
      $display("%-10s phases %5d %5d %5d %5d", dram_cmd_e'(kind), phase_seen[kind][0],
               phase_seen[kind][1], phase_seen[kind][2], phase_seen[kind][3]);
    end
    for (int kind = CMD_ACT; kind <= CMD_NOP; kind++) begin
      for (int p = 0; p < PHASES; p++) begin
        if (phase_seen[kind][p] == 0) begin
          fail($sformatf("command %s never issued in phase %0d", dram_cmd_e'(kind), p));
        end
      end
    end
    $display("writes %0d, read beats %0d (%0d words corrected, %0d poisoned), MRR %0d",
             writes_checked, beats_checked, words_corrected, words_poisoned, mrr_checked);
    $display("words clean %0d, corrected %0d, detected %0d, poison %0d; ECC events %0d",
             words_status[0], words_status[1], words_status[2], words_status[3], events_checked);
    $display("PHY updates %0d (longest wait %0d cycles), controller updates %0d", phy_updates,
             phyupd_wait_max, ctrl_updates);
    $display("granted cycles %0d, alert cycles %0d", granted_cycles, alert_cycles);
    if (words_status[ECC_POISON] == 0 || words_status[ECC_DETECTED] == 0) begin
      fail("no poisoned or no detected word decoded");
    end
    $display("PASS cml_mc_dfi_tb");
    $finish;
  end

endmodule
