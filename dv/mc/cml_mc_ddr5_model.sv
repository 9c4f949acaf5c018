// One DDR5 subchannel behind a DFI 5.0 interface at 1:4, with its protocol checks.
module cml_mc_ddr5_model
  import cml_mc_pkg::*;
#(
    parameter int unsigned SUBCH_ID = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // DFI
    input  logic                              i_dfi_reset_n,
    input  logic [PHASES-1:0][  DFI_CA_W-1:0] i_dfi_address,
    input  logic [PHASES-1:0]                 i_dfi_cs_n,
    input  logic [PHASES-1:0]                 i_dfi_wrdata_en,
    input  logic [PHASES-1:0][DFI_DATA_W-1:0] i_dfi_wrdata,
    input  logic [PHASES-1:0]                 i_dfi_rddata_en,
    output logic [PHASES-1:0][DFI_DATA_W-1:0] o_dfi_rddata,
    output logic [PHASES-1:0]                 o_dfi_rddata_valid,
    input  logic                              i_dfi_init_start,
    output logic                              o_dfi_init_complete,
    input  logic                              i_dfi_ctrlupd_req,
    output logic                              o_dfi_ctrlupd_ack,
    output logic                              o_dfi_phyupd_req,
    output logic [       1:0]                 o_dfi_phyupd_type,
    input  logic                              i_dfi_phyupd_ack,
    output logic [PHASES-1:0]                 o_dfi_alert_n
);

  localparam longint NEVER = -(64'sd1 <<< 40);
  localparam int unsigned KEY_W = DBANK_W + ROW_W + COL_W;
  localparam int unsigned ROW_KEY_W = DBANK_W + ROW_W;
  localparam int unsigned BURST_W = BURST_BEATS * DQ_W;
  localparam int unsigned WORDS = BURST_BEATS / 2;  // codewords of a burst
  localparam int unsigned INIT_DELAY = 4;  // cycles from init start to init complete
  localparam int unsigned PRINT_LIMIT = 3;  // printed lines per rule, every error is counted
  localparam int unsigned REF_PULL_IN_MAX = 4;
  localparam int unsigned MIN_RD_LATENCY = 4;
  localparam int unsigned COMMAND_KINDS = 16;
  localparam longint BURST_CLOCKS = longint'(BURST_NCK);
  localparam int unsigned DEVICE_SEL_W = $clog2(DEVICES);
  localparam int unsigned RAA_MAX = 1023;
  localparam int unsigned PHYUPD_DROP_CYCLES = 4;  // dfi_phyupd_req low to dfi_phyupd_ack low
  localparam longint ALL_LINES = -1;

  localparam int CTRLUPD_DELAY_RESET = 3;

  typedef logic [BURST_BEATS-1:0][DQ_W-1:0] burst_t;
  typedef logic [KEY_W-1:0] key_t;
  typedef logic [ROW_KEY_W-1:0] row_key_t;
  typedef logic [DFI_CA_W-1:0] ca_t;
  typedef logic [BURST_BEATS*DEVICE_W-1:0] pattern_t;

  // Timing fields widened to DRAM clock arithmetic
  typedef struct {
    longint cl;
    longint cwl;
    longint t_rcd;
    longint t_rp;
    longint t_ras;
    longint t_rc;
    longint t_rrd_s;
    longint t_rrd_l;
    longint t_faw;
    longint t_ccd_s;
    longint t_ccd_l;
    longint t_ccd_s_wr;
    longint t_ccd_l_wr;
    longint t_wtr_s;
    longint t_wtr_l;
    longint t_rtw;
    longint t_rtp;
    longint t_wr;
    longint t_rfc;
    longint t_refi;
    longint t_mrd;
    longint t_mrr;
    longint t_phy_wrlat;
    longint t_rddata_en;
    longint t_rfmab;
    longint t_rfmsb;
  } nck_t;

  typedef struct {
    key_t   key;
    burst_t data;
    bit     fetched;
    int     wait_write;  // write whose data the read must see first, or -1
  } read_t;

  typedef struct {
    key_t   key;
    burst_t data;
  } write_t;

  typedef enum {
    FAULT_FLIP,
    FAULT_SYMBOL,
    FAULT_DEVICE,
    FAULT_STUCK
  } fault_kind_e;

  typedef struct {
    fault_kind_e kind;
    longint line;  // key of one line, or ALL_LINES
    int device;
    int word;  // symbol error: word of the burst, or -1 for a new random word on every read
    logic [SYM_W-1:0] value;  // symbol error: error value, or zero for a new random one
    pattern_t pattern;  // flips: four bits per beat
    logic [DEVICE_W-1:0] stuck_mask;
    logic [DEVICE_W-1:0] stuck_value;
  } fault_t;

  typedef enum {
    PHYUPD_IDLE,
    PHYUPD_WAIT,
    PHYUPD_HOLD,
    PHYUPD_DROP
  } phyupd_state_e;

  // KNOBS
  nck_t nck;
  int unsigned rd_latency = 16;  // nCK from a read enable phase to its data phase
  int unsigned rd_spread_pct = 0;  // chance of a gap of one to four phases before a data phase
  bit quiet_errors = 0;  // print errors as expected ones, for the self-test

  // BANK STATE
  logic [DBANKS-1:0] bank_open = '0;
  row_t open_row[DBANKS];
  longint last_act[DBANKS];
  longint last_rd[DBANKS];
  longint last_wr[DBANKS];
  longint precharge_at[DBANKS];  // start of the bank's last precharge
  longint last_act_group[BANK_GROUPS];
  longint last_rd_group[BANK_GROUPS];
  longint last_wr_group[BANK_GROUPS];
  longint act_window[4];  // the last four ACTs
  int unsigned act_slot = 0;
  longint last_rd_any = NEVER;
  longint last_ref = NEVER;
  longint last_rfmab = NEVER;
  longint last_rfmsb[DBANKS];
  longint last_mrd = NEVER;  // MRW or MPC
  longint last_mrr = NEVER;
  logic [7:0] mode_reg[256];

  // COMMAND DECODE
  longint cycle_count;
  bit second_due = 0;
  ca_t first_ca = '1;

  // DATA
  burst_t mem[key_t];
  write_t writes[int];
  int write_seq = 0;
  int expect_wr[longint];  // DRAM clock to write * 8 + phase
  int pending_write[key_t];  // newest write whose data is still due
  read_t reads[int];
  int read_seq = 0;
  bit expect_rd[longint];
  int payload_queue[$];  // read * 8 + phase, in command order
  int return_at[longint];  // DRAM clock to read * 8 + phase
  longint last_return = NEVER;

  // INIT
  int unsigned init_count;

  // REFRESH OBLIGATION
  bit refresh_check = 0;
  longint refresh_start = 0;
  int refresh_done = 0;
  bit owed_over = 0;

  // FAULTS
  fault_t faults[$];

  // REFRESH MANAGEMENT
  bit rfm_check = 0;
  int unsigned raaimt = 32'(RAAIMT_RESET);
  int unsigned raammt = 32'(RAAMMT_RESET);
  int unsigned raa_ref_dec = 32'(RAA_REF_DEC_RESET);
  int unsigned raa[DBANKS];

  // PRAC BACK-OFF
  bit prac_enable = 0;
  int unsigned prac_threshold = 0;  // row activations that raise the alert, 0 for none
  int unsigned abo_window = 32'(ABO_WINDOW_RESET);
  int unsigned abo_rfms = 32'(ABO_RFMS_RESET);
  int unsigned prac_count[row_key_t];
  bit alert_low = 0;
  bit alert_row_due = 0;
  bit alert_forced = 0;
  longint alert_cycle = NEVER;  // first cycle in which the controller sees the alert low
  longint alert_release = NEVER;  // cycle of the RFMab that ended the last back-off
  int unsigned backoff_rfms = 0;

  // PHY UPDATE
  phyupd_state_e phyupd_state = PHYUPD_IDLE;
  bit phyupd_start = 0;
  bit phyupd_req = 0;
  logic [1:0] phyupd_type = 2'b00;
  int unsigned phyupd_hold = 0;
  int unsigned phyupd_resp = 32'(PHYUPD_RESP_RESET);
  longint phyupd_req_cycle = 0;
  longint phyupd_ack_cycle = 0;
  longint phyupd_drop_cycle = 0;
  bit phyupd_reported = 0;

  // CONTROLLER UPDATE
  int ctrlupd_delay = CTRLUPD_DELAY_RESET;  // cycles from request to acknowledge, -1 for never
  int unsigned ctrlupd_wait = 0;
  bit ctrlupd_prev = 0;

  // COUNTERS
  int unsigned command_count[COMMAND_KINDS];
  int unsigned act_count[DBANKS];
  int unsigned row_act_count[row_key_t];
  longint unsigned data_phase_count = 0;
  longint unsigned phase_count = 0;
  int unsigned refab_count = 0;
  int unsigned rfmab_count = 0;
  int unsigned rfmsb_count = 0;
  int unsigned max_raa_seen = 0;
  int unsigned backoff_count = 0;
  longint longest_backoff_seen = 0;
  int unsigned phyupd_count = 0;
  longint worst_phyupd_ack_seen = 0;
  int unsigned ctrlupd_count = 0;
  int max_owed_seen = 0;
  int unsigned error_count = 0;
  int unsigned rule_count[string];

  // OUTPUT REGISTERS
  logic alert_out = 1'b0;
  logic phyupd_req_out = 1'b0;
  logic [1:0] phyupd_type_out = 2'b00;

  initial begin
    int unsigned value;
    if ($value$plusargs("ddr5_phy_rdlat=%d", value)) rd_latency = value;
    if ($value$plusargs("ddr5_rd_spread=%d", value)) rd_spread_pct = value;
    for (int b = 0; b < DBANKS; b++) begin
      act_count[b] = 0;
      open_row[b]  = '0;
    end
    for (int k = 0; k < COMMAND_KINDS; k++) command_count[k] = 0;
    for (int a = 0; a < 256; a++) mode_reg[a] = '0;
    cycle_count = 0;
    init_count  = 0;
    set_timing(TIMING_RESET);
    forget_history();
    faults_from_plusargs();
  end

  // ERRORS
  function automatic void report(input string rule, input string detail);
    error_count++;
    if (rule_count.exists(rule)) rule_count[rule]++;
    else rule_count[rule] = 1;
    if (rule_count[rule] <= PRINT_LIMIT) begin
      if (quiet_errors)
        $display("expected ddr5 sub%0d: %s: %s (time %0t)", SUBCH_ID, rule, detail, $time);
      else $display("FAIL ddr5 sub%0d: %s: %s (time %0t)", SUBCH_ID, rule, detail, $time);
    end
  endfunction

  function automatic void need(input string rule, input longint now, input longint since,
                               input longint gap, input string what);
    if (now - since < gap)
      report(rule, $sformatf(
             "%s at nCK %0d is %0d nCK after nCK %0d, needs %0d", what, now, now - since, since, gap
             ));
  endfunction

  // STATE CLEARING
  function automatic void forget_history();
    bank_open = '0;
    for (int b = 0; b < DBANKS; b++) begin
      last_act[b] = NEVER;
      last_rd[b] = NEVER;
      last_wr[b] = NEVER;
      precharge_at[b] = NEVER;
      last_rfmsb[b] = NEVER;
      raa[b] = 0;
    end
    for (int g = 0; g < BANK_GROUPS; g++) begin
      last_act_group[g] = NEVER;
      last_rd_group[g]  = NEVER;
      last_wr_group[g]  = NEVER;
    end
    for (int i = 0; i < 4; i++) act_window[i] = NEVER;
    act_slot = 0;
    last_rd_any = NEVER;
    last_ref = NEVER;
    last_rfmab = NEVER;
    last_mrd = NEVER;
    last_mrr = NEVER;
    second_due = 0;
    writes.delete();
    expect_wr.delete();
    pending_write.delete();
    reads.delete();
    expect_rd.delete();
    payload_queue.delete();
    return_at.delete();
    last_return = NEVER;
    refresh_check = 0;
    owed_over = 0;
    prac_count.delete();
    alert_low = 0;
    alert_row_due = 0;
    alert_forced = 0;
    alert_cycle = NEVER;
    alert_release = NEVER;
    backoff_rfms = 0;
  endfunction

  // Stored data survives a DRAM reset so that a test can read back what it wrote before one.
  function automatic void dram_reset();
    forget_history();
    for (int a = 0; a < 256; a++) mode_reg[a] = '0;
  endfunction

  // FAULTS
  // Faults change the data of a read at its RD command and never the stored burst.
  function automatic burst_t apply_faults(input key_t key, input burst_t stored);
    burst_t             data;
    int                 device;
    int                 word;
    logic   [SYM_W-1:0] value;
    data = stored;
    foreach (faults[i]) begin
      if (faults[i].line != ALL_LINES && faults[i].line != longint'(key)) continue;
      device = faults[i].device;
      case (faults[i].kind)
        FAULT_FLIP: begin
          for (int beat = 0; beat < BURST_BEATS; beat++)
          data[beat][device*DEVICE_W+:DEVICE_W] ^= faults[i].pattern[beat*DEVICE_W+:DEVICE_W];
        end
        FAULT_SYMBOL: begin
          word  = faults[i].word >= 0 ? faults[i].word : int'($urandom_range(WORDS - 1));
          value = faults[i].value != '0 ? faults[i].value : SYM_W'($urandom_range(255, 1));
          data[2*word][device*DEVICE_W+:DEVICE_W] ^= value[DEVICE_W-1:0];
          data[2*word+1][device*DEVICE_W+:DEVICE_W] ^= value[SYM_W-1:DEVICE_W];
        end
        FAULT_DEVICE: begin
          for (int beat = 0; beat < BURST_BEATS; beat++)
          data[beat][device*DEVICE_W+:DEVICE_W] = DEVICE_W'($urandom);
        end
        FAULT_STUCK: begin
          for (int beat = 0; beat < BURST_BEATS; beat++) begin
            data[beat][device*DEVICE_W+:DEVICE_W] =
                (data[beat][device*DEVICE_W+:DEVICE_W] & ~faults[i].stuck_mask) |
                (faults[i].stuck_value & faults[i].stuck_mask);
          end
        end
        default: ;
      endcase
    end
    return data;
  endfunction

  function automatic fault_t new_fault(input fault_kind_e kind, input int device,
                                       input longint line);
    fault_t fault;
    fault.kind = kind;
    fault.line = line;
    fault.device = device;
    fault.word = -1;
    fault.value = '0;
    fault.pattern = '0;
    fault.stuck_mask = '0;
    fault.stuck_value = '0;
    if (device < 0 || device >= int'(DEVICES)) report("fault", $sformatf("no device %0d", device));
    return fault;
  endfunction

  // +ddr5_fail<s>=<device>, +ddr5_symbol<s>=<device> (random word and value on every read) and
  // +ddr5_stuck<s>=<hex device, mask, value> (one digit each) apply to every line of subchannel s.
  function automatic void faults_from_plusargs();
    int unsigned value;
    fault_t fault;
    if ($value$plusargs($sformatf("ddr5_fail%0d=%%d", SUBCH_ID), value))
      faults.push_back(new_fault(FAULT_DEVICE, int'(value), ALL_LINES));
    if ($value$plusargs($sformatf("ddr5_symbol%0d=%%d", SUBCH_ID), value))
      faults.push_back(new_fault(FAULT_SYMBOL, int'(value), ALL_LINES));
    if ($value$plusargs($sformatf("ddr5_stuck%0d=%%h", SUBCH_ID), value)) begin
      fault = new_fault(FAULT_STUCK, int'(value[11:8]), ALL_LINES);
      fault.stuck_mask = value[7:4];
      fault.stuck_value = value[3:0];
      faults.push_back(fault);
    end
  endfunction

  // DATA
  function automatic void fetch(input int read);
    burst_t data;
    data = mem.exists(reads[read].key) ? mem[reads[read].key] : '0;
    reads[read].data = apply_faults(reads[read].key, data);
    reads[read].fetched = 1;
  endfunction

  function automatic void complete_write(input int write);
    key_t key;
    key = writes[write].key;
    mem[key] = writes[write].data;
    if (pending_write.exists(key) && pending_write[key] == write) pending_write.delete(key);
    foreach (reads[read]) begin
      if (!reads[read].fetched && reads[read].wait_write == write) fetch(read);
    end
    writes.delete(write);
  endfunction

  function automatic void start_read(input longint now, input key_t key, input bit mode_read,
                                     input logic [7:0] mr_addr);
    read_t record;
    record.key = key;
    record.data = '0;
    record.fetched = 0;
    record.wait_write = -1;
    reads[read_seq] = record;
    if (mode_read) begin
      reads[read_seq].data[0][7:0] = mode_reg[mr_addr];
      reads[read_seq].fetched = 1;
    end else if (pending_write.exists(key)) begin
      reads[read_seq].wait_write = pending_write[key];
    end else begin
      fetch(read_seq);
    end
    for (int i = 0; i < BURST_NCK; i++) begin
      if (expect_rd.exists(now + nck.t_rddata_en + longint'(i)))
        report("rddata_en", $sformatf("read data of nCK %0d overlaps an earlier read", now));
      expect_rd[now+nck.t_rddata_en+longint'(i)] = 1;
      payload_queue.push_back(read_seq * BURST_NCK + i);
    end
    read_seq++;
  endfunction

  function automatic void start_write(input longint now, input key_t key);
    write_t record;
    record.key = key;
    record.data = '0;
    writes[write_seq] = record;
    pending_write[key] = write_seq;
    for (int i = 0; i < BURST_NCK; i++) begin
      if (expect_wr.exists(now + nck.t_phy_wrlat + longint'(i)))
        report("wrdata_en", $sformatf("write data of nCK %0d overlaps an earlier write", now));
      expect_wr[now+nck.t_phy_wrlat+longint'(i)] = write_seq * BURST_NCK + i;
    end
    write_seq++;
  endfunction

  // BANK RULES
  function automatic void check_precharge(input longint now, input dbank_t bank, input string what);
    need("tRAS", now, last_act[bank], nck.t_ras, $sformatf("%s of bank %0d", what, bank));
    need("tRTP", now, last_rd[bank], nck.t_rtp, $sformatf("%s of bank %0d", what, bank));
    need("tWR", now, last_wr[bank], nck.cwl + BURST_CLOCKS + nck.t_wr, $sformatf(
         "%s of bank %0d", what, bank));
  endfunction

  // A bank whose RDA or WRA has issued stays open until its precharge point, so every rule that
  // needs a closed bank sees it as open until then.
  function automatic bit closing(input dbank_t bank, input longint now);
    return !bank_open[bank] && precharge_at[bank] > now;
  endfunction

  function automatic logic [DBANKS-1:0] open_banks(input longint now);
    logic [DBANKS-1:0] banks;
    for (int b = 0; b < DBANKS; b++) banks[b] = bank_open[b] || closing(dbank_t'(b), now);
    return banks;
  endfunction

  // A bank counts as idle when it is closed, tRP has passed since its precharge and no RFMsb
  // still refreshes it.
  function automatic void check_idle(input longint now, input logic [DBANKS-1:0] banks,
                                     input string what);
    int open_bank;
    int busy_bank;
    int refresh_bank;
    open_bank = -1;
    busy_bank = -1;
    refresh_bank = -1;
    for (int b = DBANKS - 1; b >= 0; b--) begin
      if (banks[b]) begin
        if (bank_open[b] || closing(dbank_t'(b), now)) open_bank = b;
        else if (now - precharge_at[b] < nck.t_rp) busy_bank = b;
        if (now - last_rfmsb[b] < nck.t_rfmsb) refresh_bank = b;
      end
    end
    if (open_bank >= 0 && !bank_open[open_bank])
      report("bank open", $sformatf(
             "%s at nCK %0d with bank %0d open until its auto-precharge at nCK %0d",
             what,
             now,
             open_bank,
             precharge_at[open_bank]
             ));
    else if (open_bank >= 0)
      report("bank open", $sformatf("%s at nCK %0d with bank %0d open", what, now, open_bank));
    else if (busy_bank >= 0)
      report("tRP", $sformatf(
             "%s at nCK %0d is %0d nCK after the precharge of bank %0d",
             what,
             now,
             now - precharge_at[busy_bank],
             busy_bank
             ));
    if (refresh_bank >= 0)
      report("tRFMsb", $sformatf(
             "%s at nCK %0d is %0d nCK after the RFMsb of bank %0d, needs %0d",
             what,
             now,
             now - last_rfmsb[refresh_bank],
             refresh_bank,
             nck.t_rfmsb
             ));
  endfunction

  function automatic void check_all_idle(input longint now, input string what);
    check_idle(now, '1, what);
  endfunction

  function automatic logic [DBANKS-1:0] same_bank_set(input logic [BA_W-1:0] bank_address);
    logic [DBANKS-1:0] banks;
    banks = '0;
    for (int g = 0; g < BANK_GROUPS; g++) banks[g*(1<<BA_W)+int'(bank_address)] = 1'b1;
    return banks;
  endfunction

  function automatic longint later(input longint a, input longint b);
    return a > b ? a : b;
  endfunction

  // REFRESH MANAGEMENT
  function automatic void lower_raa(input logic [DBANKS-1:0] banks, input int unsigned amount);
    for (int b = 0; b < DBANKS; b++) begin
      if (banks[b]) raa[b] = raa[b] > amount ? raa[b] - amount : 0;
    end
  endfunction

  function automatic void count_act(input longint now, input dbank_t bank, input row_t row);
    row_key_t row_key;
    row_key = {bank, row};
    if (rfm_check && raa[bank] >= raammt)
      report("RAAMMT", $sformatf(
             "ACT of bank %0d at nCK %0d with RAA %0d, RAAMMT %0d", bank, now, raa[bank], raammt));
    if (raa[bank] < RAA_MAX) raa[bank]++;
    if (raa[bank] > max_raa_seen) max_raa_seen = raa[bank];
    if (row_act_count.exists(row_key)) row_act_count[row_key]++;
    else row_act_count[row_key] = 1;

    // PRAC count and the back-off hold
    if (prac_enable) begin
      if (prac_count.exists(row_key)) prac_count[row_key]++;
      else prac_count[row_key] = 1;
      if (prac_threshold != 0 && prac_count[row_key] == prac_threshold) alert_row_due = 1;
      if (alert_low && now / longint'(PHASES) > alert_cycle + longint'(abo_window))
        report("ACT in back-off", $sformatf(
               "ACT of bank %0d at nCK %0d past the deadline of alert %0d, %0d of %0d RFMab",
               bank,
               now,
               alert_cycle,
               backoff_rfms,
               abo_rfms
               ));
    end
  endfunction

  // The back-off RFMs mitigate every row at or past the threshold, so their counts restart.
  function automatic void count_backoff_rfm(input longint now);
    if (!alert_low) return;
    backoff_rfms++;
    if (backoff_rfms < abo_rfms) return;
    if (now / longint'(PHASES) - alert_cycle > longest_backoff_seen)
      longest_backoff_seen = now / longint'(PHASES) - alert_cycle;
    alert_low = 0;
    alert_release = now / longint'(PHASES);
    foreach (prac_count[row_key]) begin
      if (prac_threshold != 0 && prac_count[row_key] >= prac_threshold) prac_count[row_key] = 0;
    end
    alert_row_due = 0;
  endfunction

  function automatic void step_backoff();
    if (!prac_enable) return;
    if (alert_low && cycle_count == alert_cycle + longint'(abo_window))
      report("back-off deadline", $sformatf(
             "%0d of %0d RFMab by cycle %0d, the deadline of the alert of cycle %0d",
             backoff_rfms,
             abo_rfms,
             cycle_count,
             alert_cycle
             ));
    if (!alert_low && (alert_row_due || alert_forced) && cycle_count > alert_release) begin
      alert_low = 1;
      alert_cycle = cycle_count + 1;
      backoff_rfms = 0;
      alert_forced = 0;
      backoff_count++;
    end
  endfunction

  // COMMANDS
  // verilator lint_off UNUSEDSIGNAL
  function automatic dram_cmd_e decode(input ca_t ca, input ca_t ca2);
    if (ca[1:0] == 2'b00) return CMD_ACT;
    if (ca[1:0] == 2'b01) begin
      case (ca[4:2])
        3'b111:  return ca2[10] ? CMD_RD : CMD_RDA;
        3'b011:  return ca2[10] ? CMD_WR : CMD_WRA;
        3'b001:  return CMD_MRW;
        3'b101:  return CMD_MRR;
        default: return CMD_NONE;
      endcase
    end
    if (ca[1:0] == 2'b11) begin
      case (ca[4:2])
        3'b110:  return CMD_PRE;
        3'b010:  return ca[10] ? CMD_NONE : CMD_PREAB;
        3'b100: begin
          case ({
            ca[9], ca[10]
          })
            2'b10:   return CMD_REFAB;
            2'b00:   return CMD_RFMAB;
            2'b01:   return CMD_RFMSB;
            default: return CMD_NONE;
          endcase
        end
        3'b011:  return CMD_MPC;
        3'b111:  return CMD_NOP;
        default: return CMD_NONE;
      endcase
    end
    return CMD_NONE;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic void execute(input longint now, input ca_t ca, input ca_t ca2);
    dram_cmd_e              cmd;
    dbank_t                 bank;
    logic      [  BG_W-1:0] group;
    logic      [DBANKS-1:0] same_banks;
    row_t                   row;
    col_t                   col;
    key_t                   key;
    bit                     bad;
    string                  name;

    cmd   = decode(ca, ca2);
    bank  = {ca[10:8], ca[7:6]};
    group = ca[10:8];
    command_count[int'(cmd)]++;
    if (cmd == CMD_NONE) begin
      report("unsupported", $sformatf("CA %014b at nCK %0d", ca, now));
      return;
    end
    if (cmd == CMD_NOP) return;
    name = cmd.name();
    name = name.substr(4, name.len() - 1);

    // Encoding
    case (cmd)
      CMD_ACT: bad = ca[13:11] != 0 || ca2[13:12] != 0;
      CMD_RD, CMD_RDA, CMD_WR, CMD_WRA:
      bad = !ca[5] || ca[13:11] != 0 || ca2[1:0] != 0 || !ca2[9] || !ca2[11] || ca2[13];
      CMD_MRW: bad = ca2[10] || ca2[13];
      CMD_MRR: bad = ca2[10:0] != 0 || ca2[13];
      CMD_MPC: bad = 1'b0;
      default: bad = ca[5] || ca[13:11] != 0;
    endcase
    if (bad) report("encoding", $sformatf("%s CA %014b %014b at nCK %0d", name, ca, ca2, now));

    // Windows that hold every command
    need("tRFC", now, last_ref, nck.t_rfc, name);
    need("tRFMab", now, last_rfmab, nck.t_rfmab, name);
    need("tMRD", now, last_mrd, nck.t_mrd, name);
    need("tMRR", now, last_mrr, nck.t_mrr, name);

    case (cmd)
      CMD_ACT: begin
        row = {ca2[11:0], ca[5:2]};
        if (bank_open[bank])
          report("ACT open bank", $sformatf("ACT of bank %0d at nCK %0d", bank, now));
        need("tRP", now, precharge_at[bank], nck.t_rp, $sformatf("ACT of bank %0d", bank));
        need("tRC", now, last_act[bank], nck.t_rc, $sformatf("ACT of bank %0d", bank));
        need("tRFMsb", now, last_rfmsb[bank], nck.t_rfmsb, $sformatf("ACT of bank %0d", bank));
        for (int g = 0; g < BANK_GROUPS; g++) begin
          if (g == int'(group))
            need("tRRD_L", now, last_act_group[g], nck.t_rrd_l, $sformatf("ACT of bank %0d", bank));
          else
            need("tRRD_S", now, last_act_group[g], nck.t_rrd_s, $sformatf("ACT of bank %0d", bank));
        end
        if (now - act_window[act_slot] < nck.t_faw)
          report("tFAW", $sformatf(
                 "fifth ACT at nCK %0d is %0d nCK after nCK %0d, needs %0d",
                 now,
                 now - act_window[act_slot],
                 act_window[act_slot],
                 nck.t_faw
                 ));
        act_window[act_slot] = now;
        act_slot = (act_slot + 1) % 4;
        bank_open[bank] = 1'b1;
        open_row[bank] = row;
        last_act[bank] = now;
        last_act_group[group] = now;
        act_count[bank]++;
        count_act(now, bank, row);
      end

      CMD_RD, CMD_RDA, CMD_WR, CMD_WRA: begin
        col = ca2[8:2];
        key = {bank, open_row[bank], col};
        if (!bank_open[bank])
          report("closed bank", $sformatf("%s of bank %0d at nCK %0d", name, bank, now));
        need("tRCD", now, last_act[bank], nck.t_rcd, $sformatf("%s of bank %0d", name, bank));
        if (cmd inside {CMD_RD, CMD_RDA}) begin
          for (int g = 0; g < BANK_GROUPS; g++) begin
            if (g == int'(group)) begin
              need("tCCD_L", now, last_rd_group[g], nck.t_ccd_l, name);
              need("tWTR_L", now, last_wr_group[g], nck.cwl + BURST_CLOCKS + nck.t_wtr_l, name);
            end else begin
              need("tCCD_S", now, last_rd_group[g], nck.t_ccd_s, name);
              need("tWTR_S", now, last_wr_group[g], nck.cwl + BURST_CLOCKS + nck.t_wtr_s, name);
            end
          end
          last_rd[bank] = now;
          last_rd_group[group] = now;
          last_rd_any = now;
          start_read(now, key, 1'b0, 8'h00);
        end else begin
          for (int g = 0; g < BANK_GROUPS; g++) begin
            if (g == int'(group)) need("tCCD_L_WR", now, last_wr_group[g], nck.t_ccd_l_wr, name);
            else need("tCCD_S_WR", now, last_wr_group[g], nck.t_ccd_s_wr, name);
          end
          need("tRTW", now, last_rd_any, nck.t_rtw, name);
          last_wr[bank] = now;
          last_wr_group[group] = now;
          start_write(now, key);
        end

        // Auto precharge starts once tRAS is met. No column command may follow, and the bank
        // stays open for PRE, PREab and updates until its precharge point.
        if (cmd == CMD_RDA && bank_open[bank]) begin
          bank_open[bank] = 1'b0;
          precharge_at[bank] = later(now + nck.t_rtp, last_act[bank] + nck.t_ras);
        end
        if (cmd == CMD_WRA && bank_open[bank]) begin
          bank_open[bank] = 1'b0;
          precharge_at[bank] =
              later(now + nck.cwl + BURST_CLOCKS + nck.t_wr, last_act[bank] + nck.t_ras);
        end
      end

      CMD_PRE: begin
        if (closing(bank, now)) check_precharge(now, bank, name);
        if (bank_open[bank]) begin
          check_precharge(now, bank, name);
          bank_open[bank] = 1'b0;
          precharge_at[bank] = now;
        end
      end

      CMD_PREAB: begin
        for (int b = 0; b < DBANKS; b++) begin
          if (closing(dbank_t'(b), now)) check_precharge(now, dbank_t'(b), name);
          if (bank_open[b]) begin
            check_precharge(now, dbank_t'(b), name);
            precharge_at[b] = now;
          end
        end
        bank_open = '0;
      end

      CMD_REFAB: begin
        check_all_idle(now, name);
        last_ref = now;
        refab_count++;
        lower_raa('1, raa_ref_dec);
        if (refresh_check) begin
          refresh_done++;
          if (owed(now) < -int'(REF_PULL_IN_MAX))
            report("refresh pulled in", $sformatf("REFab at nCK %0d leaves %0d owed", now, owed(now)
                   ));
        end
      end

      CMD_RFMAB: begin
        check_all_idle(now, name);
        last_rfmab = now;
        rfmab_count++;
        lower_raa('1, raaimt);
        count_backoff_rfm(now);
      end

      CMD_RFMSB: begin
        same_banks = same_bank_set(ca[7:6]);
        check_idle(now, same_banks, $sformatf("RFMsb of bank address %0d", ca[7:6]));
        for (int b = 0; b < DBANKS; b++) begin
          if (same_banks[b]) last_rfmsb[b] = now;
        end
        rfmsb_count++;
        lower_raa(same_banks, raaimt);
      end

      CMD_MRW: begin
        check_all_idle(now, name);
        mode_reg[ca[12:5]] = ca2[7:0];
        last_mrd = now;
      end

      CMD_MRR: begin
        check_all_idle(now, name);
        start_read(now, '0, 1'b1, ca[12:5]);
        last_mrr = now;
      end

      CMD_MPC: begin
        check_all_idle(now, name);
        last_mrd = now;
      end

      default: ;
    endcase
  endfunction

  // REFRESH OBLIGATION
  function automatic int owed(input longint now);
    if (nck.t_refi == 0) return 0;
    return int'((now - refresh_start) / nck.t_refi) - refresh_done;
  endfunction

  function automatic void check_owed(input longint now);
    int count;
    count = owed(now);
    if (count > max_owed_seen) max_owed_seen = count;
    if (count > int'(REF_POSTPONE_MAX)) begin
      if (!owed_over)
        report(
            "refresh owed", $sformatf(
            "%0d REFab owed at nCK %0d, %0d since nCK %0d", count, now, refresh_done, refresh_start
            ));
      owed_over = 1;
    end else begin
      owed_over = 0;
    end
  endfunction

  // ONE DRAM CLOCK
  function automatic void step(input longint now, input int phase);
    logic cs;
    ca_t ca;
    int code;
    int spread;
    longint at;

    cs = !i_dfi_cs_n[phase];
    ca = i_dfi_address[phase];

    // Command bus
    if (cs && (i_dfi_ctrlupd_req || i_dfi_phyupd_ack))
      report("update command", $sformatf(
             "command at nCK %0d with dfi_ctrlupd_req %0d and dfi_phyupd_ack %0d",
             now,
             i_dfi_ctrlupd_req,
             i_dfi_phyupd_ack
             ));
    if (second_due) begin
      second_due = 0;
      if (cs) report("second clock", $sformatf("command at nCK %0d on the second clock", now));
      execute(now - 1, first_ca, ca);
    end else if (cs) begin
      if (!o_dfi_init_complete) begin
        report("init", $sformatf("command at nCK %0d before dfi_init_complete", now));
      end else if (!ca[1]) begin
        second_due = 1;
        first_ca   = ca;
      end else begin
        execute(now, ca, '1);
      end
    end else if (o_dfi_init_complete && ca != '1) begin
      report("idle CA", $sformatf("CA %014b at nCK %0d without a command", ca, now));
    end

    // Write data
    if (expect_wr.exists(now)) begin
      code = expect_wr[now];
      expect_wr.delete(now);
      if (!i_dfi_wrdata_en[phase])
        report("wrdata_en", $sformatf("low at nCK %0d, a write data phase", now));
      if (writes.exists(code / BURST_NCK)) begin
        writes[code/BURST_NCK].data[2*(code%BURST_NCK)]   = i_dfi_wrdata[phase][DQ_W-1:0];
        writes[code/BURST_NCK].data[2*(code%BURST_NCK)+1] = i_dfi_wrdata[phase][2*DQ_W-1:DQ_W];
        if (code % BURST_NCK == BURST_NCK - 1) complete_write(code / BURST_NCK);
      end
    end else if (i_dfi_wrdata_en[phase]) begin
      report("wrdata_en", $sformatf("high at nCK %0d without a write", now));
    end

    // Read enables, each returns one phase of data
    if (expect_rd.exists(now)) begin
      expect_rd.delete(now);
      if (!i_dfi_rddata_en[phase])
        report("rddata_en", $sformatf("low at nCK %0d, a read data phase", now));
    end else if (i_dfi_rddata_en[phase]) begin
      report("rddata_en", $sformatf("high at nCK %0d without a read", now));
    end
    if (i_dfi_rddata_en[phase]) begin
      code   = payload_queue.size() != 0 ? payload_queue.pop_front() : -1;
      spread = 0;
      if (rd_spread_pct != 0 && $urandom_range(99) < rd_spread_pct) spread = $urandom_range(4, 1);
      at = later(now + later(longint'(rd_latency), longint'(MIN_RD_LATENCY)), last_return + 1) +
          longint'(spread);
      return_at[at] = code;
      last_return = at;
    end

    // Counters and the refresh obligation
    phase_count++;
    if (i_dfi_wrdata_en[phase] || i_dfi_rddata_en[phase]) data_phase_count++;
    if (refresh_check) check_owed(now);
  endfunction

  // PHY UPDATE HANDSHAKE
  // The request is raised for the next cycle, so the cycle after the call that starts it is
  // the first one in which the controller sees it.
  function automatic void step_phyupd();
    longint latency;
    logic [DBANKS-1:0] open_now;
    if (phyupd_state == PHYUPD_IDLE) begin
      if (i_dfi_phyupd_ack)
        report("phyupd ack", $sformatf(
               "dfi_phyupd_ack high in cycle %0d without a request", cycle_count));
      if (phyupd_start) begin
        phyupd_start = 0;
        phyupd_req = 1;
        phyupd_req_cycle = cycle_count + 1;
        phyupd_reported = 0;
        phyupd_state = PHYUPD_WAIT;
      end
      return;
    end

    if (phyupd_state == PHYUPD_WAIT) begin
      if (!i_dfi_phyupd_ack) begin
        if (!phyupd_reported && cycle_count >= phyupd_req_cycle + longint'(phyupd_resp)) begin
          report("phyupd response", $sformatf(
                 "no dfi_phyupd_ack %0d cycles after the request of cycle %0d",
                 phyupd_resp,
                 phyupd_req_cycle
                 ));
          phyupd_reported = 1;
        end
        return;
      end
      latency = cycle_count - phyupd_req_cycle;
      if (latency > worst_phyupd_ack_seen) worst_phyupd_ack_seen = latency;
      open_now = open_banks(cycle_count * PHASES);
      if (open_now != '0)
        report("update bank open", $sformatf(
               "dfi_phyupd_ack in cycle %0d with banks %08h open", cycle_count, open_now));
      phyupd_ack_cycle = cycle_count;
      phyupd_state = PHYUPD_HOLD;
    end else if (phyupd_state == PHYUPD_HOLD && !i_dfi_phyupd_ack) begin
      report("phyupd ack", $sformatf(
             "dfi_phyupd_ack low in cycle %0d while dfi_phyupd_req is high", cycle_count));
    end

    if (phyupd_state == PHYUPD_HOLD) begin
      if (cycle_count - phyupd_ack_cycle + 1 >= longint'(phyupd_hold)) begin
        phyupd_req = 0;
        phyupd_drop_cycle = cycle_count + 1;
        phyupd_reported = 0;
        phyupd_state = PHYUPD_DROP;
      end
      return;
    end

    // The request is low, the acknowledge must follow
    if (!i_dfi_phyupd_ack && cycle_count >= phyupd_drop_cycle) begin
      phyupd_count++;
      phyupd_state = PHYUPD_IDLE;
    end else if (!phyupd_reported &&
                 cycle_count >= phyupd_drop_cycle + longint'(PHYUPD_DROP_CYCLES)) begin
      report("phyupd ack held", $sformatf(
             "dfi_phyupd_ack high in cycle %0d, %0d cycles after dfi_phyupd_req fell",
             cycle_count,
             cycle_count - phyupd_drop_cycle
             ));
      phyupd_reported = 1;
    end
  endfunction

  // CONTROLLER UPDATE HANDSHAKE
  function automatic logic step_ctrlupd();
    logic ack;
    logic [DBANKS-1:0] open_now;
    ack = 1'b0;
    if (i_dfi_ctrlupd_req) begin
      if (!ctrlupd_prev) begin
        ctrlupd_count++;
        open_now = open_banks(cycle_count * PHASES);
        if (open_now != '0)
          report("update bank open", $sformatf(
                 "dfi_ctrlupd_req in cycle %0d with banks %08h open", cycle_count, open_now));
      end
      if (ctrlupd_wait < 1_000_000) ctrlupd_wait++;
      ack = ctrlupd_delay >= 0 && int'(ctrlupd_wait) >= (ctrlupd_delay > 1 ? ctrlupd_delay : 1);
    end else begin
      ctrlupd_wait = 0;
    end
    ctrlupd_prev = i_dfi_ctrlupd_req;
    return ack;
  endfunction

  // CLOCK
  // The model state changes in order inside one edge, so it is assigned with blocking
  // assignments. Only the outputs use nonblocking ones.
  // verilator lint_off BLKSEQ
  always @(posedge i_clk) begin
    longint base;
    base = cycle_count * PHASES;

    // The PHY keeps dfi_init_complete through a DRAM reset. Only the controller reset restarts
    // its init.
    if (!i_rst_n || !i_dfi_reset_n) begin
      if (i_rst_n && i_dfi_cs_n != '1)
        report("init", $sformatf("command at nCK %0d with dfi_reset_n low", base));
      if (!i_rst_n) forget_history();
      else dram_reset();
      init_count = 0;
      if (!i_rst_n) o_dfi_init_complete <= 1'b0;
    end else begin
      for (int phase = 0; phase < PHASES; phase++) step(base + longint'(phase), phase);
      step_backoff();
      if (i_dfi_init_start && !o_dfi_init_complete) begin
        init_count++;
        if (init_count >= INIT_DELAY) o_dfi_init_complete <= 1'b1;
      end
    end

    // Updates
    if (i_rst_n) begin
      step_phyupd();
      o_dfi_ctrlupd_ack <= step_ctrlupd();
    end else begin
      phyupd_state = PHYUPD_IDLE;
      phyupd_req   = 0;
      ctrlupd_wait = 0;
      ctrlupd_prev = 0;
      o_dfi_ctrlupd_ack <= 1'b0;
    end
    alert_out <= alert_low;
    phyupd_req_out <= phyupd_req;
    phyupd_type_out <= phyupd_type;

    // Read data of the next cycle
    for (int phase = 0; phase < PHASES; phase++) begin
      longint                  at;
      int                      code;
      logic   [DFI_DATA_W-1:0] data;
      at   = base + longint'(PHASES) + longint'(phase);
      data = '0;
      if (return_at.exists(at)) begin
        code = return_at[at];
        return_at.delete(at);
        if (code >= 0 && reads.exists(code / BURST_NCK)) begin
          if (!reads[code/BURST_NCK].fetched) fetch(code / BURST_NCK);
          data = {
            reads[code/BURST_NCK].data[2*(code%BURST_NCK)+1],
            reads[code/BURST_NCK].data[2*(code%BURST_NCK)]
          };
          if (code % BURST_NCK == BURST_NCK - 1) reads.delete(code / BURST_NCK);
        end
        o_dfi_rddata_valid[phase] <= 1'b1;
      end else begin
        o_dfi_rddata_valid[phase] <= 1'b0;
      end
      o_dfi_rddata[phase] <= data;
    end

    cycle_count++;
  end
  // verilator lint_on BLKSEQ

  // A testbench that never reads errors() still ends on a FAIL line.
  final begin
    if (error_count != 0 && !quiet_errors)
      $display("FAIL ddr5 sub%0d: %0d protocol errors in this run", SUBCH_ID, error_count);
  end

  assign o_dfi_alert_n     = {PHASES{!alert_out}};
  assign o_dfi_phyupd_req  = phyupd_req_out;
  assign o_dfi_phyupd_type = phyupd_type_out;

  // TESTBENCH ACCESS
  task automatic set_timing(input mc_timing_t value);
    nck.cl = longint'(value.cl);
    nck.cwl = longint'(value.cwl);
    nck.t_rcd = longint'(value.t_rcd);
    nck.t_rp = longint'(value.t_rp);
    nck.t_ras = longint'(value.t_ras);
    nck.t_rc = longint'(value.t_rc);
    nck.t_rrd_s = longint'(value.t_rrd_s);
    nck.t_rrd_l = longint'(value.t_rrd_l);
    nck.t_faw = longint'(value.t_faw);
    nck.t_ccd_s = longint'(value.t_ccd_s);
    nck.t_ccd_l = longint'(value.t_ccd_l);
    nck.t_ccd_s_wr = longint'(value.t_ccd_s_wr);
    nck.t_ccd_l_wr = longint'(value.t_ccd_l_wr);
    nck.t_wtr_s = longint'(value.t_wtr_s);
    nck.t_wtr_l = longint'(value.t_wtr_l);
    nck.t_rtw = longint'(value.t_rtw);
    nck.t_rtp = longint'(value.t_rtp);
    nck.t_wr = longint'(value.t_wr);
    nck.t_rfc = longint'(value.t_rfc);
    nck.t_refi = longint'(value.t_refi);
    nck.t_mrd = longint'(value.t_mrd);
    nck.t_mrr = longint'(value.t_mrr);
    nck.t_phy_wrlat = longint'(value.t_phy_wrlat);
    nck.t_rddata_en = longint'(value.t_rddata_en);
    nck.t_rfmab = longint'(value.t_rfmab);
    nck.t_rfmsb = longint'(value.t_rfmsb);
  endtask

  task automatic set_read_return(input int unsigned latency, input int unsigned spread_pct);
    rd_latency = latency;
    rd_spread_pct = spread_pct;
  endtask

  task automatic set_quiet(input bit quiet);
    quiet_errors = quiet;
  endtask

  // Refresh is owed from the next clock on. A DRAM reset turns the check off.
  task automatic enable_refresh_check();
    refresh_check = 1;
    refresh_start = cycle_count * PHASES;
    refresh_done  = 0;
    owed_over     = 0;
  endtask

  task automatic disable_refresh_check();
    refresh_check = 0;
  endtask

  // The RAA counts run whatever the settings. The RAAMMT check runs while enable is set.
  task automatic set_rfm(input bit enable, input int unsigned imt = 32'(RAAIMT_RESET),
                         input int unsigned mmt = 32'(RAAMMT_RESET),
                         input int unsigned ref_dec = 32'(RAA_REF_DEC_RESET));
    rfm_check   = enable;
    raaimt      = imt;
    raammt      = mmt;
    raa_ref_dec = ref_dec;
  endtask

  // A threshold of zero leaves the alert to force_alert.
  task automatic set_prac(input bit enable, input int unsigned threshold = 0,
                          input int unsigned window = 32'(ABO_WINDOW_RESET),
                          input int unsigned rfms = 32'(ABO_RFMS_RESET));
    prac_enable = enable;
    prac_threshold = threshold;
    abo_window = window;
    abo_rfms = rfms;
    if (!enable) begin
      alert_low = 0;
      alert_row_due = 0;
      alert_forced = 0;
    end
  endtask

  task automatic force_alert();
    if (!prac_enable) report("prac off", "an alert was forced with PRAC mode off");
    alert_forced = 1;
  endtask

  task automatic set_phyupd_resp(input int unsigned cycles);
    phyupd_resp = cycles;
  endtask

  // The request stays high for hold cycles from the first cycle of the acknowledge.
  task automatic start_phy_update(input int unsigned hold, input logic [1:0] update_type = 2'b00);
    phyupd_hold  = hold;
    phyupd_type  = update_type;
    phyupd_start = 1;
  endtask

  task automatic set_ctrlupd_delay(input int cycles);
    ctrlupd_delay = cycles;
  endtask

  // FAULT INJECTION
  // Each fault hits one line (line_at) or, with the default ALL_LINES, every line, until it is
  // cleared. Bits flipped with flip_bits change the stored burst instead.
  function automatic longint line_at(input dbank_t bank, input row_t row, input col_t col);
    key_t key;
    key = {bank, row, col};
    return longint'(key);
  endfunction

  task automatic inject_flip(input int device, input logic [BURST_BEATS-1:0] beat_mask,
                             input pattern_t pattern, input longint line = ALL_LINES);
    fault_t fault;
    fault = new_fault(FAULT_FLIP, device, line);
    for (int beat = 0; beat < BURST_BEATS; beat++) begin
      if (beat_mask[beat])
        fault.pattern[beat*DEVICE_W+:DEVICE_W] = pattern[beat*DEVICE_W+:DEVICE_W];
    end
    faults.push_back(fault);
  endtask

  // A word of -1 or a value of zero is drawn again on every read.
  task automatic inject_symbol(input int device, input int word = -1,
                               input logic [SYM_W-1:0] value = '0, input longint line = ALL_LINES);
    fault_t fault;
    fault = new_fault(FAULT_SYMBOL, device, line);
    fault.word = word;
    fault.value = value;
    if (word >= int'(WORDS)) report("fault", $sformatf("no word %0d in a burst", word));
    faults.push_back(fault);
  endtask

  task automatic inject_failed_device(input int device, input longint line = ALL_LINES);
    faults.push_back(new_fault(FAULT_DEVICE, device, line));
  endtask

  task automatic inject_stuck(input int device, input logic [DEVICE_W-1:0] mask,
                              input logic [DEVICE_W-1:0] value, input longint line = ALL_LINES);
    fault_t fault;
    fault = new_fault(FAULT_STUCK, device, line);
    fault.stuck_mask = mask;
    fault.stuck_value = value;
    faults.push_back(fault);
  endtask

  task automatic fail_device(input logic [DEVICE_SEL_W-1:0] device);
    inject_failed_device(int'(device));
  endtask

  task automatic clear_faults();
    faults.delete();
  endtask

  task automatic clear_faults_at(input longint line);
    for (int i = faults.size() - 1; i >= 0; i--) begin
      if (faults[i].line == line) faults.delete(i);
    end
  endtask

  function automatic int unsigned fault_count();
    return faults.size();
  endfunction

  // The bits flip in the stored burst, so they stay until the location is written again.
  task automatic flip_bits(input dbank_t bank, input row_t row, input col_t col,
                           input logic [DEVICE_SEL_W-1:0] device,
                           input logic [BURST_BEATS-1:0] beat_mask, input pattern_t pattern);
    key_t   key;
    burst_t data;
    key  = {bank, row, col};
    data = mem.exists(key) ? mem[key] : '0;
    for (int beat = 0; beat < BURST_BEATS; beat++) begin
      if (beat_mask[beat])
        data[beat][device*DEVICE_W+:DEVICE_W] ^= pattern[beat*DEVICE_W+:DEVICE_W];
    end
    mem[key] = data;
  endtask

  task automatic poke(input dbank_t bank, input row_t row, input col_t col,
                      input logic [BURST_W-1:0] data);
    mem[{bank, row, col}] = data;
  endtask

  function automatic logic [BURST_W-1:0] peek(input dbank_t bank, input row_t row, input col_t col);
    key_t key;
    key = {bank, row, col};
    return mem.exists(key) ? mem[key] : '0;
  endfunction

  function automatic logic [7:0] mode_register(input logic [7:0] address);
    return mode_reg[address];
  endfunction

  // COUNTS
  task automatic clear_counters();
    for (int k = 0; k < COMMAND_KINDS; k++) command_count[k] = 0;
    for (int b = 0; b < DBANKS; b++) act_count[b] = 0;
    row_act_count.delete();
    data_phase_count = 0;
    phase_count = 0;
    refab_count = 0;
    rfmab_count = 0;
    rfmsb_count = 0;
    max_raa_seen = 0;
    backoff_count = 0;
    longest_backoff_seen = 0;
    phyupd_count = 0;
    worst_phyupd_ack_seen = 0;
    ctrlupd_count = 0;
    max_owed_seen = 0;
  endtask

  function automatic int unsigned errors();
    return error_count;
  endfunction

  function automatic int unsigned rule_errors(input string rule);
    return rule_count.exists(rule) ? rule_count[rule] : 0;
  endfunction

  function automatic int unsigned commands(input dram_cmd_e cmd);
    return command_count[int'(cmd)];
  endfunction

  function automatic int unsigned acts(input dbank_t bank);
    return act_count[bank];
  endfunction

  function automatic int unsigned row_acts(input dbank_t bank, input row_t row);
    row_key_t row_key;
    row_key = {bank, row};
    return row_act_count.exists(row_key) ? row_act_count[row_key] : 0;
  endfunction

  function automatic int unsigned max_row_acts();
    int unsigned most;
    most = 0;
    foreach (row_act_count[row_key]) begin
      if (row_act_count[row_key] > most) most = row_act_count[row_key];
    end
    return most;
  endfunction

  function automatic int unsigned raa_count(input dbank_t bank);
    return raa[bank];
  endfunction

  function automatic int unsigned max_raa();
    return max_raa_seen;
  endfunction

  function automatic int unsigned rfmab_commands();
    return rfmab_count;
  endfunction

  function automatic int unsigned rfmsb_commands();
    return rfmsb_count;
  endfunction

  function automatic bit alert_active();
    return alert_low;
  endfunction

  function automatic longint alert_start();
    return alert_cycle;
  endfunction

  function automatic int unsigned backoffs();
    return backoff_count;
  endfunction

  // Cycles from the first cycle of an alert to the RFMab that ended it
  function automatic longint longest_backoff();
    return longest_backoff_seen;
  endfunction

  function automatic bit phy_update_busy();
    return phyupd_start || phyupd_state != PHYUPD_IDLE;
  endfunction

  function automatic int unsigned phy_updates();
    return phyupd_count;
  endfunction

  function automatic longint worst_phyupd_ack();
    return worst_phyupd_ack_seen;
  endfunction

  function automatic int unsigned ctrl_updates();
    return ctrlupd_count;
  endfunction

  function automatic int unsigned refreshes();
    return refab_count;
  endfunction

  function automatic int max_owed();
    return max_owed_seen;
  endfunction

  function automatic longint unsigned data_phases();
    return data_phase_count;
  endfunction

  function automatic longint unsigned phases();
    return phase_count;
  endfunction

  function automatic string summary();
    return $sformatf(
        {
          "ddr5 sub%0d RFMab %0d RFMsb %0d max-RAA %0d max-row-ACTs %0d back-offs %0d ",
          "longest-back-off %0d phy-updates %0d worst-phyupd-ack %0d ctrl-updates %0d"
        },
        SUBCH_ID,
        rfmab_count,
        rfmsb_count,
        max_raa_seen,
        max_row_acts(),
        backoff_count,
        longest_backoff_seen,
        phyupd_count,
        worst_phyupd_ack_seen,
        ctrlupd_count
    );
  endfunction

endmodule
