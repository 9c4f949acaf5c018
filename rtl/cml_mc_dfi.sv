// DFI 5.0 interface of one subchannel at a 1:4 frequency ratio.
module cml_mc_dfi
  import cml_mc_pkg::*;
#(
    parameter int unsigned SUBCH_ID = 0
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input mc_cfg_t i_cfg,

    input dram_cmd_t i_cmd,

    // DATA
    input  logic             i_wr_beat_valid,
    input  wr_beat_t         i_wr_beat,
    output logic             o_rd_beat_valid,
    output rd_beat_t         o_rd_beat,
    output ecc_event_t       o_ecc_event,
    output logic             o_mrr_valid,
    output logic       [7:0] o_mrr_data,

    // INIT CONTROL
    input  logic i_dfi_reset_n,
    input  logic i_init_start,
    output logic o_init_complete,

    // SCHEDULER
    output logic o_alert,
    output logic o_upd_req,
    input  logic i_upd_grant,
    input  logic i_refresh_gap,

    // DFI
    output logic                              o_dfi_reset_n,
    output logic [PHASES-1:0][  DFI_CA_W-1:0] o_dfi_address,
    output logic [PHASES-1:0]                 o_dfi_cs_n,
    output logic [PHASES-1:0]                 o_dfi_wrdata_en,
    output logic [PHASES-1:0][DFI_DATA_W-1:0] o_dfi_wrdata,
    output logic [PHASES-1:0]                 o_dfi_rddata_en,
    input  logic [PHASES-1:0][DFI_DATA_W-1:0] i_dfi_rddata,
    input  logic [PHASES-1:0]                 i_dfi_rddata_valid,
    output logic                              o_dfi_init_start,
    input  logic                              i_dfi_init_complete,
    output logic                              o_dfi_ctrlupd_req,
    input  logic                              i_dfi_ctrlupd_ack,
    input  logic                              i_dfi_phyupd_req,
    input  logic [       1:0]                 i_dfi_phyupd_type,
    output logic                              o_dfi_phyupd_ack,
    input  logic [PHASES-1:0]                 i_dfi_alert_n
);

  typedef logic [DFI_CA_W-1:0] ca_t;
  typedef logic [PHASES-1:0] phase_flags_t;
  typedef logic [DFI_DATA_W-1:0] phase_data_t;
  typedef logic [CODEWORD_W-1:0] codeword_t;

  // Write data is held from the write queue until its phases. Eight beats cover a write
  // every two cycles up to a PHY write latency of 36 DRAM clocks.
  localparam int unsigned WRLAT_MIN = 16;
  localparam int unsigned WRLAT_MAX = 36;
  localparam int unsigned WR_SLOTS = 8;
  localparam int unsigned WR_SLOT_W = 3;
  localparam int unsigned RDEN_MAX = 255;
  localparam int unsigned WR_START_W = $clog2(WRLAT_MAX + PHASES);
  localparam int unsigned RD_START_W = $clog2(RDEN_MAX + PHASES);

  // Reads in flight: every return line, the two kept reads and one MRR
  localparam int unsigned TAG_DEPTH = RET_LINES + 3;
  localparam int unsigned TAG_COUNT_W = $clog2(TAG_DEPTH + 1);

  typedef struct packed {
    logic       mrr;
    rd_tag_t    tag;
    dram_addr_t addr;
  } rd_pending_t;

  localparam int unsigned PENDING_W = $bits(rd_pending_t);

  // BEAT LAYOUT
  // Symbol bits [3:0] of device d go in the even beat and bits [7:4] in the odd beat.
  function automatic phase_data_t codeword_to_phase(input codeword_t codeword);
    phase_data_t phase_data;
    for (int d = 0; d < DEVICES; d++) begin
      phase_data[d*DEVICE_W+:DEVICE_W]      = codeword[d*SYM_W+:DEVICE_W];
      phase_data[DQ_W+d*DEVICE_W+:DEVICE_W] = codeword[d*SYM_W+DEVICE_W+:DEVICE_W];
    end
    return phase_data;
  endfunction

  function automatic codeword_t phase_to_codeword(input phase_data_t phase_data);
    codeword_t codeword;
    for (int d = 0; d < DEVICES; d++) begin
      codeword[d*SYM_W+:DEVICE_W]          = phase_data[d*DEVICE_W+:DEVICE_W];
      codeword[d*SYM_W+DEVICE_W+:DEVICE_W] = phase_data[DQ_W+d*DEVICE_W+:DEVICE_W];
    end
    return codeword;
  endfunction

  // COMMAND ENCODING
  // CA[4:0] of the first clock per command, CA0 in bit 0. Chip ID bits CA[13:11] stay zero.
  localparam logic [4:0] CA_ACT = 5'b00000;
  localparam logic [4:0] CA_RD = 5'b11101;
  localparam logic [4:0] CA_WR = 5'b01101;
  localparam logic [4:0] CA_MRW = 5'b00101;
  localparam logic [4:0] CA_MRR = 5'b10101;
  localparam logic [4:0] CA_PRE = 5'b11011;
  localparam logic [4:0] CA_PREAB = 5'b01011;
  localparam logic [4:0] CA_REF = 5'b10011;  // REFab, RFMab, RFMsb
  localparam logic [4:0] CA_MPC = 5'b01111;
  localparam logic [4:0] CA_NOP = 5'b11111;

  ca_t cmd_ca_first;
  ca_t cmd_ca_second;

  always_comb begin
    cmd_ca_first = '1;
    unique case (i_cmd.cmd)
      CMD_ACT: begin
        cmd_ca_first[1:0]   = CA_ACT[1:0];
        cmd_ca_first[5:2]   = i_cmd.addr.row[3:0];
        cmd_ca_first[7:6]   = i_cmd.addr.bank[BA_W-1:0];
        cmd_ca_first[10:8]  = bank_group(i_cmd.addr.bank);
        cmd_ca_first[13:11] = '0;
      end
      CMD_RD, CMD_RDA, CMD_WR, CMD_WRA: begin
        cmd_ca_first[4:0]   = i_cmd.cmd inside {CMD_RD, CMD_RDA} ? CA_RD : CA_WR;
        cmd_ca_first[5]     = 1'b1;  // BL16
        cmd_ca_first[7:6]   = i_cmd.addr.bank[BA_W-1:0];
        cmd_ca_first[10:8]  = bank_group(i_cmd.addr.bank);
        cmd_ca_first[13:11] = '0;
      end
      CMD_MRW, CMD_MRR: begin
        cmd_ca_first[4:0]  = (i_cmd.cmd == CMD_MRW) ? CA_MRW : CA_MRR;
        cmd_ca_first[12:5] = i_cmd.mr_addr;
      end
      CMD_PRE: begin
        cmd_ca_first[4:0]   = CA_PRE;
        cmd_ca_first[5]     = 1'b0;
        cmd_ca_first[7:6]   = i_cmd.addr.bank[BA_W-1:0];
        cmd_ca_first[10:8]  = bank_group(i_cmd.addr.bank);
        cmd_ca_first[13:11] = '0;
      end
      CMD_PREAB: begin
        cmd_ca_first[4:0]   = CA_PREAB;
        cmd_ca_first[5]     = 1'b0;  // CID3
        cmd_ca_first[10]    = 1'b0;
        cmd_ca_first[13:11] = '0;
      end
      CMD_REFAB, CMD_RFMAB, CMD_RFMSB: begin
        cmd_ca_first[4:0]   = CA_REF;
        cmd_ca_first[5]     = 1'b0;  // CID3
        cmd_ca_first[9]     = (i_cmd.cmd == CMD_REFAB);
        cmd_ca_first[10]    = (i_cmd.cmd == CMD_RFMSB);
        cmd_ca_first[13:11] = '0;
        if (i_cmd.cmd == CMD_RFMSB) cmd_ca_first[7:6] = i_cmd.addr.bank[BA_W-1:0];
      end
      CMD_MPC: begin
        cmd_ca_first[4:0]  = CA_MPC;
        cmd_ca_first[12:5] = i_cmd.op;
      end
      default: cmd_ca_first[4:0] = CA_NOP;
    endcase
  end

  always_comb begin
    cmd_ca_second = '1;
    unique case (i_cmd.cmd)
      CMD_ACT: begin
        cmd_ca_second[11:0]  = i_cmd.addr.row[ROW_W-1:4];
        cmd_ca_second[13:12] = '0;  // R16 and the chip ID
      end
      CMD_RD, CMD_RDA, CMD_WR, CMD_WRA: begin
        cmd_ca_second[8:0] = {i_cmd.addr.col, 2'b00};  // C[10:2]
        cmd_ca_second[10]  = !(i_cmd.cmd inside {CMD_RDA, CMD_WRA});  // AP low closes the bank
        cmd_ca_second[13]  = 1'b0;
      end
      CMD_MRW: begin
        cmd_ca_second[7:0] = i_cmd.op;
        cmd_ca_second[10]  = 1'b0;
        cmd_ca_second[13]  = 1'b0;
      end
      CMD_MRR: begin
        cmd_ca_second[10:0] = '0;
        cmd_ca_second[13]   = 1'b0;
      end
      default: cmd_ca_second = '1;
    endcase
  end

  // COMMAND PHASES
  // A two-clock command in phase 3 drives its second CA word in phase 0 of the next cycle.
  logic cmd_valid;
  logic cmd_two;
  logic spill_valid_r;
  ca_t  spill_ca_r;

  assign cmd_valid = (i_cmd.cmd != CMD_NONE);
  assign cmd_two   = cmd_two_clocks(i_cmd.cmd);

  always_comb begin
    o_dfi_cs_n    = '1;
    o_dfi_address = '1;
    if (spill_valid_r) o_dfi_address[0] = spill_ca_r;
    if (cmd_valid) begin
      o_dfi_cs_n[i_cmd.phase]    = 1'b0;
      o_dfi_address[i_cmd.phase] = cmd_ca_first;
      if (cmd_two && i_cmd.phase != PHASE_W'(PHASES - 1)) begin
        o_dfi_address[i_cmd.phase+1'b1] = cmd_ca_second;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spill_valid_r <= 1'b0;
    end else begin
      spill_valid_r <= cmd_valid && cmd_two && i_cmd.phase == PHASE_W'(PHASES - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    spill_ca_r <= cmd_ca_second;
  end

  // WRITE WINDOWS
  logic                          cmd_write;
  logic         [WR_START_W-1:0] wr_start;
  phase_flags_t                  wr_next_en;

  assign cmd_write = i_cmd.cmd inside {CMD_WR, CMD_WRA};
  assign wr_start  = WR_START_W'(i_cmd.phase) + WR_START_W'(i_cfg.timing.t_phy_wrlat);

  logic wr_window_busy;

  cml_mc_dfi_window #(
      .MAX_DELAY(WRLAT_MAX),
      .LEAD     (1)
  ) u_wr_window (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start_valid(cmd_write),
      .i_start      (wr_start),
      .o_en         (wr_next_en),
      .o_busy       (wr_window_busy)
  );

  // WRITE BEAT STORE
  logic        [MC_DATA_W-1:0] wr_slot_data_r                                     [WR_SLOTS];
  beat_flags_t                 wr_slot_poison_r                                   [WR_SLOTS];
  logic        [WR_SLOT_W-1:0] wr_head_r;
  logic        [WR_SLOT_W-1:0] wr_tail_r;
  logic        [  WR_SLOT_W:0] wr_count_r;
  logic        [          1:0] wr_word_r;  // next word of the head beat
  logic                        wr_expect_beat_r;
  logic        [          2:0] wr_used;  // words taken by the next cycle's phases
  logic        [          2:0] wr_word_sum;
  logic                        wr_pop;

  always_ff @(posedge i_clk) begin
    if (i_wr_beat_valid) begin
      wr_slot_data_r[wr_tail_r]   <= i_wr_beat.data;
      wr_slot_poison_r[wr_tail_r] <= i_wr_beat.poison;
    end
  end

  // WORD SELECTION FOR THE NEXT CYCLE
  // Phases take words in order, so phase p takes the word after those of the enabled phases
  // below it, from the head beat or the one behind it.
  logic        [PHASES-1:0][MC_WORD_W-1:0] enc_data;
  beat_flags_t                             enc_poison;

  always_comb begin
    logic [          2:0] position;
    logic [WR_SLOT_W-1:0] slot;
    position = {1'b0, wr_word_r};
    for (int p = 0; p < PHASES; p++) begin
      slot          = wr_head_r + WR_SLOT_W'(position[2]);
      enc_data[p]   = wr_slot_data_r[slot][position[1:0]*MC_WORD_W+:MC_WORD_W];
      enc_poison[p] = wr_slot_poison_r[slot][position[1:0]];
      position      = position + 3'(wr_next_en[p]);
    end
    wr_word_sum = position;
  end

  assign wr_used = wr_word_sum - {1'b0, wr_word_r};
  assign wr_pop  = wr_word_sum[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_head_r        <= '0;
      wr_tail_r        <= '0;
      wr_count_r       <= '0;
      wr_word_r        <= '0;
      wr_expect_beat_r <= 1'b0;
    end else begin
      if (i_wr_beat_valid) begin
        wr_tail_r        <= wr_tail_r + 1'b1;
        wr_expect_beat_r <= !wr_expect_beat_r;
      end
      if (wr_pop) wr_head_r <= wr_head_r + 1'b1;
      wr_count_r <= wr_count_r + (WR_SLOT_W + 1)'(i_wr_beat_valid) - (WR_SLOT_W + 1)'(wr_pop);
      wr_word_r  <= wr_word_sum[1:0];
    end
  end

  // ENCODE AND DRIVE
  // The encoder register is the write data output register.
  logic        [PHASES-1:0][CODEWORD_W-1:0] enc_codeword;
  logic                                     enc_valid;
  logic                                     dec_valid;
  logic        [PHASES-1:0][CODEWORD_W-1:0] dec_codeword;
  logic                                     dec_out_valid;
  logic        [PHASES-1:0][ MC_WORD_W-1:0] dec_data;
  ecc_status_e [PHASES-1:0]                 dec_status;
  logic        [PHASES-1:0][  DEVICE_W-1:0] dec_device;
  logic        [PHASES-1:0][SYNDROME_W-1:0] dec_syndrome;
  beat_flags_t                              dec_corrected;
  beat_flags_t                              dec_poison;

  cml_mc_ecc u_ecc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enc_valid    (|wr_next_en),
      .i_enc_data     (enc_data),
      .i_enc_poison   (enc_poison),
      .o_enc_valid    (enc_valid),
      .o_enc_codeword (enc_codeword),
      .i_mark_valid   (i_cfg.mark_valid[SUBCH_ID]),
      .i_mark_device  (i_cfg.mark_device[SUBCH_ID]),
      .i_dec_valid    (dec_valid),
      .i_dec_codeword (dec_codeword),
      .o_dec_valid    (dec_out_valid),
      .o_dec_data     (dec_data),
      .o_dec_status   (dec_status),
      .o_dec_device   (dec_device),
      .o_dec_syndrome (dec_syndrome),
      .o_dec_corrected(dec_corrected),
      .o_dec_poison   (dec_poison)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dfi_wrdata_en <= '0;
    end else begin
      o_dfi_wrdata_en <= wr_next_en;
    end
  end

  always_comb begin
    for (int p = 0; p < PHASES; p++) o_dfi_wrdata[p] = codeword_to_phase(enc_codeword[p]);
  end

  // READ ENABLES
  logic                  cmd_read;
  logic [RD_START_W-1:0] rd_start;

  assign cmd_read = i_cmd.cmd inside {CMD_RD, CMD_RDA, CMD_MRR};
  assign rd_start = RD_START_W'(i_cmd.phase) + RD_START_W'(i_cfg.timing.t_rddata_en);

  logic rd_window_busy;

  cml_mc_dfi_window #(
      .MAX_DELAY(RDEN_MAX),
      .LEAD     (0)
  ) u_rd_window (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start_valid(cmd_read),
      .i_start      (rd_start),
      .o_en         (o_dfi_rddata_en),
      .o_busy       (rd_window_busy)
  );

  // READ TAGS
  rd_pending_t                   tag_push;
  rd_pending_t                   tag_head;
  logic                          tag_pop;
  logic                          tag_empty;
  logic                          tag_full;
  logic        [TAG_COUNT_W-1:0] tag_count;

  assign tag_push.mrr  = (i_cmd.cmd == CMD_MRR);
  assign tag_push.tag  = i_cmd.tag;
  assign tag_push.addr = i_cmd.addr;

  cml_fifo #(
      .WIDTH(PENDING_W),
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (cmd_read),
      .i_data (tag_push),
      .i_pop  (tag_pop),
      .o_data (tag_head),
      .o_empty(tag_empty),
      .o_full (tag_full),
      .o_count(tag_count)
  );

  // READ CAPTURE
  // Valid phases that come while no tag is queued belong to no read of ours, for example the
  // tail of a burst that was in flight at reset. They are dropped, or they would shift the
  // words of every later burst.
  logic [PHASES-1:0] rd_valid;

  assign rd_valid = tag_empty ? '0 : i_dfi_rddata_valid;

  // Valid phases carry the words of a burst in order, one word a phase. Words are numbered
  // across cycles, and the beat of four words is decoded in the cycle that brings its last
  // word, from the staged words and the ones of this cycle.
  logic        [                  2:0]      rd_word_r;  // number of the next word in its burst
  phase_data_t [MC_WORDS_PER_BEAT-1:0]      rd_stage_r;
  logic        [           PHASES-1:0][2:0] rd_word_number;
  logic        [           PHASES-1:0]      rd_beat_end;
  logic        [           PHASES-1:0]      rd_after_end;
  logic                                     rd_done;
  logic                                     rd_done_beat;
  logic        [                  2:0]      rd_word_sum;
  phase_data_t [MC_WORDS_PER_BEAT-1:0]      rd_beat_words;

  always_comb begin
    logic [2:0] number;
    logic       ended;
    number       = rd_word_r;
    ended        = 1'b0;
    rd_done_beat = 1'b0;
    for (int p = 0; p < PHASES; p++) begin
      rd_word_number[p] = number;
      rd_after_end[p]   = ended;
      rd_beat_end[p]    = rd_valid[p] && number[1:0] == 2'd3;
      if (rd_beat_end[p]) rd_done_beat = number[2];
      ended  = ended || rd_beat_end[p];
      number = number + 3'(rd_valid[p]);
    end
    rd_word_sum = number;
    rd_done     = ended;
  end

  always_comb begin
    for (int s = 0; s < MC_WORDS_PER_BEAT; s++) begin
      rd_beat_words[s] = rd_stage_r[s];
      for (int p = 0; p < PHASES; p++) begin
        if (rd_valid[p] && !rd_after_end[p] && rd_word_number[p][1:0] == 2'(s)) begin
          rd_beat_words[s] = i_dfi_rddata[p];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PHASES; p++) begin
      if (rd_valid[p]) rd_stage_r[rd_word_number[p][1:0]] <= i_dfi_rddata[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_word_r <= '0;
    end else begin
      rd_word_r <= rd_word_sum;
    end
  end

  assign tag_pop   = rd_done && rd_done_beat;
  assign dec_valid = rd_done && !tag_head.mrr;

  always_comb begin
    for (int s = 0; s < MC_WORDS_PER_BEAT; s++)
    dec_codeword[s] = phase_to_codeword(rd_beat_words[s]);
  end

  // DECODED BEAT OUT
  rd_tag_t    rd_tag_r [2];
  logic       rd_beat_r[2];
  dram_addr_t rd_addr_r[2];

  always_ff @(posedge i_clk) begin
    if (dec_valid) begin
      rd_tag_r[0]  <= tag_head.tag;
      rd_beat_r[0] <= rd_done_beat;
      rd_addr_r[0] <= tag_head.addr;
    end
    rd_tag_r[1]  <= rd_tag_r[0];
    rd_beat_r[1] <= rd_beat_r[0];
    rd_addr_r[1] <= rd_addr_r[0];
  end

  assign o_rd_beat_valid     = dec_out_valid;
  assign o_rd_beat.tag       = rd_tag_r[1];
  assign o_rd_beat.beat      = rd_beat_r[1];
  assign o_rd_beat.data      = dec_data;
  assign o_rd_beat.corrected = dec_corrected;
  assign o_rd_beat.poison    = dec_poison;

  // ECC EVENT
  always_comb begin
    o_ecc_event.valid = 1'b0;
    o_ecc_event.kind  = rd_tag_r[1].kind;
    o_ecc_event.addr  = rd_addr_r[1];
    o_ecc_event.beat  = rd_beat_r[1];
    for (int w = 0; w < MC_WORDS_PER_BEAT; w++) begin
      o_ecc_event.word[w].status   = dec_status[w];
      o_ecc_event.word[w].device   = dec_device[w];
      o_ecc_event.word[w].syndrome = dec_syndrome[w];
      if (dec_status[w] != ECC_CLEAN) o_ecc_event.valid = dec_out_valid;
    end
  end

  // MODE REGISTER READS
  // The value is DQ[7:0] of the first DRAM beat, taken raw.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_mrr_valid <= 1'b0;
    end else begin
      o_mrr_valid <= rd_done && !rd_done_beat && tag_head.mrr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_done && !rd_done_beat && tag_head.mrr) o_mrr_data <= rd_beat_words[0][7:0];
  end

  // INIT
  // dfi_reset_n is registered like init_start, because the scheduler stops
  // choosing commands in the cycle the register falls and the last one it
  // chose is driven in the next. It also stays high until every read on the
  // DFI has returned its data, so that no tag is left for data that never comes.
  logic dfi_reset_n_r;
  logic init_start_r;
  logic init_complete_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dfi_reset_n_r   <= 1'b0;
      init_start_r    <= 1'b0;
      init_complete_r <= 1'b0;
    end else begin
      dfi_reset_n_r   <= i_dfi_reset_n || (dfi_reset_n_r && (cmd_read || !tag_empty));
      init_start_r    <= i_init_start;
      init_complete_r <= i_dfi_init_complete;
    end
  end

  assign o_dfi_reset_n    = dfi_reset_n_r;
  assign o_dfi_init_start = init_start_r;
  assign o_init_complete  = init_complete_r;

  // ALERT
  // Passed on whatever prac_enable is. The scheduler ignores it while PRAC is off.
  logic alert_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alert_r <= 1'b0;
    end else begin
      alert_r <= (i_dfi_alert_n != '1);
    end
  end

  assign o_alert = alert_r;

  // UPDATES
  // An update window opens only when the grant is high and the data of every earlier command
  // has left the bus, because DFI allows no data traffic while the PHY updates.
  typedef enum logic [2:0] {
    UPD_IDLE      = 3'd0,
    UPD_PHY_WAIT  = 3'd1,  // PHY request seen, waiting for the grant and a quiet bus
    UPD_PHY_ACK   = 3'd2,  // dfi_phyupd_ack high until the PHY drops its request
    UPD_CTRL_GAP  = 3'd3,  // controller update due, waiting for a refresh gap
    UPD_CTRL_WAIT = 3'd4,
    UPD_CTRL_REQ  = 3'd5   // dfi_ctrlupd_req high for ctrlupd_time cycles
  } upd_state_e;

  upd_state_e        upd_state_r;
  upd_state_e        upd_state_nxt;
  logic       [19:0] ctrl_count_r;  // cycles since the last controller update
  logic       [19:0] ctrl_count_nxt;
  logic       [ 7:0] ctrl_time_r;  // cycles of dfi_ctrlupd_req so far
  logic       [ 7:0] ctrl_time_nxt;
  logic              ctrl_due;
  logic              ctrl_done;
  logic              data_quiet;
  logic              upd_req_r;
  logic              upd_req_nxt;
  logic              phyupd_ack_r;
  logic              ctrlupd_req_r;

  assign upd_req_nxt = !(upd_state_nxt inside {UPD_IDLE, UPD_CTRL_GAP});
  assign data_quiet = !wr_window_busy && o_dfi_wrdata_en == '0 && !rd_window_busy && tag_empty
      && !spill_valid_r;
  assign ctrl_due = i_cfg.ctrlupd_enable && ctrl_count_r >= i_cfg.ctrlupd_interval;
  assign ctrl_done = ctrl_time_r + 8'd1 >= i_cfg.ctrlupd_time;

  always_comb begin
    upd_state_nxt = upd_state_r;
    unique case (upd_state_r)
      UPD_IDLE: begin
        if (i_dfi_phyupd_req) upd_state_nxt = UPD_PHY_WAIT;
        else if (ctrl_due) upd_state_nxt = UPD_CTRL_GAP;
      end
      UPD_PHY_WAIT: begin
        if (!i_dfi_phyupd_req) upd_state_nxt = UPD_IDLE;
        else if (i_upd_grant && data_quiet) upd_state_nxt = UPD_PHY_ACK;
      end
      UPD_PHY_ACK: begin
        if (!i_dfi_phyupd_req) upd_state_nxt = UPD_IDLE;
      end
      UPD_CTRL_GAP: begin
        if (i_dfi_phyupd_req) upd_state_nxt = UPD_PHY_WAIT;
        else if (!i_cfg.ctrlupd_enable) upd_state_nxt = UPD_IDLE;
        else if (i_refresh_gap) upd_state_nxt = UPD_CTRL_WAIT;
      end
      UPD_CTRL_WAIT: begin
        if (i_dfi_phyupd_req) upd_state_nxt = UPD_PHY_WAIT;
        else if (!i_cfg.ctrlupd_enable) upd_state_nxt = UPD_IDLE;
        else if (i_upd_grant && data_quiet) upd_state_nxt = UPD_CTRL_REQ;
      end
      UPD_CTRL_REQ: begin
        if (ctrl_done) upd_state_nxt = UPD_IDLE;
      end
      default: upd_state_nxt = UPD_IDLE;
    endcase
  end

  // Interval and window counts
  always_comb begin
    ctrl_count_nxt = ctrl_count_r;
    ctrl_time_nxt  = '0;
    if (!i_cfg.ctrlupd_enable || (upd_state_r == UPD_CTRL_REQ && ctrl_done)) begin
      ctrl_count_nxt = '0;
    end else if (!ctrl_due) begin
      ctrl_count_nxt = ctrl_count_r + 20'd1;
    end
    if (upd_state_r == UPD_CTRL_REQ) ctrl_time_nxt = ctrl_time_r + 8'd1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_state_r   <= UPD_IDLE;
      ctrl_count_r  <= '0;
      ctrl_time_r   <= '0;
      upd_req_r     <= 1'b0;
      phyupd_ack_r  <= 1'b0;
      ctrlupd_req_r <= 1'b0;
    end else begin
      upd_state_r   <= upd_state_nxt;
      ctrl_count_r  <= ctrl_count_nxt;
      ctrl_time_r   <= ctrl_time_nxt;
      upd_req_r     <= upd_req_nxt;
      phyupd_ack_r  <= (upd_state_nxt == UPD_PHY_ACK);
      ctrlupd_req_r <= (upd_state_nxt == UPD_CTRL_REQ);
    end
  end

  assign o_upd_req         = upd_req_r;
  assign o_dfi_phyupd_ack  = phyupd_ack_r;
  assign o_dfi_ctrlupd_req = ctrlupd_req_r;

  logic unused_inputs;
  assign unused_inputs = ^{i_dfi_ctrlupd_ack, i_dfi_phyupd_type, i_cfg, i_wr_beat.beat, enc_valid,
                           wr_used};

  // ASSERTIONS
`ifndef SYNTHESIS
  // Bursts touched by this cycle's valid phases: the one in progress, and one more when a
  // burst ends before the last valid phase
  logic [1:0] rd_bursts_seen;

  always_comb begin
    rd_bursts_seen = (rd_valid != '0) ? 2'd1 : 2'd0;
    for (int p = 0; p < PHASES; p++) begin
      if (rd_valid[p] && rd_after_end[p] && rd_word_number[p] == 3'd0) begin
        rd_bursts_seen = 2'd2;
      end
    end
  end

  a_no_cmd_on_second_clock :
  assert property (@(posedge i_clk) !i_rst_n || !spill_valid_r || !cmd_valid || i_cmd.phase != '0);
  a_cmd_known :
  assert property (@(posedge i_clk) !i_rst_n || !cmd_valid || i_cmd.cmd inside {
    CMD_ACT, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA, CMD_PRE, CMD_PREAB, CMD_REFAB, CMD_RFMAB, CMD_RFMSB,
    CMD_MRW, CMD_MRR, CMD_MPC, CMD_NOP});
  a_write_latency :
  assert property (@(posedge i_clk)
    !i_rst_n || !cmd_write
    || (i_cfg.timing.t_phy_wrlat >= 8'(WRLAT_MIN) && i_cfg.timing.t_phy_wrlat <= 8'(WRLAT_MAX)));
  a_write_beat_order :
  assert property (@(posedge i_clk)
    !i_rst_n || !i_wr_beat_valid || i_wr_beat.beat == wr_expect_beat_r);
  a_write_store_room :
  assert property (@(posedge i_clk)
    !i_rst_n || !i_wr_beat_valid || wr_pop || 32'(wr_count_r) < WR_SLOTS);
  a_write_data_present :
  assert property (@(posedge i_clk)
    !i_rst_n || (WR_SLOT_W + 3)'(wr_word_r) + (WR_SLOT_W + 3)'(wr_used)
    <= (WR_SLOT_W + 3)'({wr_count_r, 2'b00}));
  a_encoder_valid :
  assert property (@(posedge i_clk) !i_rst_n || enc_valid == (o_dfi_wrdata_en != '0));
  a_tag_room :
  assert property (@(posedge i_clk) !i_rst_n || !cmd_read || !tag_full || tag_pop);
  a_read_data_tagged :
  assert property (@(posedge i_clk) !i_rst_n || 32'(rd_bursts_seen) <= 32'(tag_count));
  a_no_cmd_while_granted :
  assert property (@(posedge i_clk) !i_rst_n || !i_upd_grant || !cmd_valid);
  a_grant_held_in_window :
  assert property (@(posedge i_clk) !i_rst_n || !(phyupd_ack_r || ctrlupd_req_r) || i_upd_grant);
  a_one_update_at_a_time :
  assert property (@(posedge i_clk) !i_rst_n || !(phyupd_ack_r && ctrlupd_req_r));
  a_no_data_in_window :
  assert property (@(posedge i_clk)
    !i_rst_n || !(phyupd_ack_r || ctrlupd_req_r)
    || (o_dfi_wrdata_en == '0 && o_dfi_rddata_en == '0 && o_dfi_cs_n == '1));
  a_event_with_beat :
  assert property (@(posedge i_clk) !i_rst_n || !o_ecc_event.valid || o_rd_beat_valid);
`endif

endmodule
