// Data array: two beat banks, the data-op queue and the R output.
module cml_data
  import cml_pkg::*;
#(
    parameter int unsigned RAM_LATENCY = 3  // read latency of the beat banks, 1 to 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // OP QUEUE
    input  logic     [    1:0] i_pipe_op_valid,
    input  data_op_t [    1:0] i_pipe_op,
    input  logic               i_mshr_op_valid,
    input  data_op_t           i_mshr_op,
    output logic     [OPQ_W:0] o_opq_free,

    // FILL BEATS AND VICTIM OP RETIRE
    input  logic       i_fill_valid,
    input  fill_beat_t i_fill,
    output logic       o_fill_ready,
    output logic       o_fill_early_taken,
    input  logic       i_early_commit_valid,
    input  mshr_idx_t  i_early_commit_idx,
    output logic       o_vop_retire_valid,
    output mshr_idx_t  o_vop_retire_idx,

    // WDB READ PORT
    output wdb_idx_t                   o_wdb_rd_idx,
    input  logic     [LINE_DATA_W-1:0] i_wdb_rd_data,
    input  logic     [ LINE_BYTES-1:0] i_wdb_rd_mask,
    output logic                       o_wdb_release_valid,
    output wdb_idx_t                   o_wdb_release_idx,

    // VICTIM DATA TO THE WBQ
    output logic                      o_evict_valid,
    output wbq_idx_t                  o_evict_idx,
    output logic                      o_evict_beat,
    output logic     [BEAT_ECC_W-1:0] o_evict_data,

    // AXI4 SLAVE R
    output logic                     o_s_rvalid,
    input  logic                     i_s_rready,
    output axi_id_t                  o_s_rid,
    output logic    [AXI_DATA_W-1:0] o_s_rdata,
    output logic    [           1:0] o_s_rresp,
    output logic                     o_s_rlast,

    // ERRORS
    output err_event_t o_err
);

  // SIZES
  // Step k of an op is the cycle k after it leaves the queue. A bank read at step k comes out at
  // step k + RAM_LATENCY, and a read-modify-write writes its second beat two steps after that.
  localparam int unsigned DATA_STEP = RAM_LATENCY;  // first beat out of its bank
  localparam int unsigned RETIRE_STEP = DATA_STEP + 1;  // second beat out, victim op retires
  localparam int unsigned LAST_STEP = DATA_STEP + 2;
  localparam int unsigned BEAT_BYTES = LINE_BYTES / BEATS;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned RBUF_DEPTH = RAM_LATENCY + 3;  // one beat per cycle with RREADY high
  localparam int unsigned RBUF_COUNT_W = $clog2(RBUF_DEPTH + 1);
  localparam int unsigned RBUF_W = ID_W + AXI_DATA_W + 2 + 1;
  localparam int unsigned FILL_SLOTS = 2;
  localparam int unsigned FILL_COUNT_W = $clog2(FILL_SLOTS + 1);
  localparam int unsigned FILL_PATIENCE = 2;
  localparam int unsigned WAIT_W = 2;

  // Resources an op holds in one cycle. Bits 0 and 1 are the beat banks.
  localparam int unsigned USE_W = 5;
  localparam int unsigned USE_CORR = 2;  // decode path
  localparam int unsigned USE_EVICT = 3;  // evict port
  localparam int unsigned USE_WDB = 4;

  // Bank write sources
  localparam logic [1:0] SRC_WDB = 2'd0;
  localparam logic [1:0] SRC_MERGE = 2'd1;
  localparam logic [1:0] SRC_FILL = 2'd2;

  if (RAM_LATENCY < 1 || RAM_LATENCY > 3) begin : g_bad_latency
    $error("cml_data: RAM_LATENCY must be 1, 2 or 3");
  end

  // Beat b always lives in bank b. Line accesses take steps 0 and 1, their data is decoded or
  // sent to the WBQ at DATA_STEP and DATA_STEP + 1, and a read-modify-write merges there and
  // writes each merged beat back in the following step. WDB data is registered at the port, so
  // an op reads the port one step before it uses the data. A full-line write reads it at step 0
  // and writes both banks at step 1.
  function automatic logic [USE_W-1:0] op_use(input logic valid, input op_kind_e kind,
                                              input logic first_beat, input logic two_beats,
                                              input int unsigned step);
    logic [USE_W-1:0] uses;
    logic             data_step;
    uses      = '0;
    data_step = (step == DATA_STEP) || (step == DATA_STEP + 1);
    if (valid) begin
      case (kind)
        OP_READ: begin
          if (step == 0) uses[BEATS-1:0] = first_beat ? 2'b10 : 2'b01;
          if (step == 1 && two_beats) uses[BEATS-1:0] = first_beat ? 2'b01 : 2'b10;
          uses[USE_CORR] = (step == DATA_STEP) || (step == DATA_STEP + 1 && two_beats);
        end
        OP_READ_ERR: uses[USE_CORR] = (step == DATA_STEP);  // one beat per issue
        OP_WRITE: begin
          if (step == 0) begin
            uses[USE_WDB] = 1'b1;
          end else if (step == 1) begin
            uses[BEATS-1:0] = '1;
          end
        end
        OP_VICTIM: begin
          if (step < BEATS) uses[step] = 1'b1;
          uses[USE_EVICT] = data_step;
        end
        OP_RMW: begin
          if (step < BEATS) uses[step] = 1'b1;
          if (step == DATA_STEP + 1) uses[0] = 1'b1;
          if (step == DATA_STEP + 2) uses[1] = 1'b1;
          uses[USE_CORR] = data_step;
          uses[USE_WDB]  = (step == DATA_STEP - 1) || (step == DATA_STEP);
        end
        default: ;
      endcase
    end
    return uses;
  endfunction

  // OP QUEUE
  logic     head_valid;
  data_op_t head_op;
  logic     start;
  logic     pop;

  cml_data_opq u_opq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid({i_mshr_op_valid, i_pipe_op_valid}),
      .i_push_op   ({i_mshr_op, i_pipe_op}),
      .i_pop       (pop),
      .o_head_valid(head_valid),
      .o_head      (head_op),
      .o_free      (o_opq_free)
  );

  // STEP REGISTERS
  logic     stage_valid_r[1:LAST_STEP];
  data_op_t stage_op_r   [1:LAST_STEP];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned s = 1; s <= LAST_STEP; s++) stage_valid_r[s] <= 1'b0;
    end else begin
      stage_valid_r[1] <= start;
      for (int unsigned s = 2; s <= LAST_STEP; s++) stage_valid_r[s] <= stage_valid_r[s-1];
    end
  end

  // An error burst leaves the head one beat at a time. Its step copy carries the beats still to
  // come in burst.len, so the last one is marked.
  logic     [LEN_W-1:0] err_beat_r;
  logic                 err_last;
  data_op_t             step_op;

  assign err_last = (err_beat_r == head_op.burst.len);

  always_comb begin
    step_op = head_op;
    if (head_op.kind == OP_READ_ERR) begin
      step_op.burst.two_beats = 1'b0;
      step_op.burst.len       = head_op.burst.len - err_beat_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) err_beat_r <= '0;
    else if (pop) err_beat_r <= '0;
    else if (start) err_beat_r <= err_beat_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    stage_op_r[1] <= step_op;
    for (int unsigned s = 2; s <= LAST_STEP; s++) stage_op_r[s] <= stage_op_r[s-1];
  end

  // RESOURCE CHECK
  // booked_r[k] holds what the ops already started use k cycles from now. The head starts only
  // if none of its steps meets a booked resource.
  logic [USE_W-1:0] head_use [LAST_STEP+1];
  logic [USE_W-1:0] stage_now[1:LAST_STEP];
  logic [USE_W-1:0] booked_r [  LAST_STEP];
  logic             fits;

  always_comb begin
    for (int unsigned k = 0; k <= LAST_STEP; k++) begin
      head_use[k] =
          op_use(head_valid, head_op.kind, head_op.burst.first_beat, head_op.burst.two_beats, k);
    end
    for (int unsigned s = 1; s <= LAST_STEP; s++) begin
      stage_now[s] = op_use(
        stage_valid_r[s],
        stage_op_r[s].kind,
        stage_op_r[s].burst.first_beat,
        stage_op_r[s].burst.two_beats,
        s
      );
    end
  end

  always_comb begin
    fits = 1'b1;
    for (int unsigned k = 0; k < LAST_STEP; k++) begin
      if ((head_use[k] & booked_r[k]) != '0) fits = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned k = 0; k < LAST_STEP; k++) booked_r[k] <= '0;
    end else begin
      for (int unsigned k = 0; k + 1 < LAST_STEP; k++) begin
        booked_r[k] <= booked_r[k+1] | (start ? head_use[k+1] : '0);
      end
      booked_r[LAST_STEP-1] <= start ? head_use[LAST_STEP] : '0;
    end
  end

  // FILL BUFFER
  fill_beat_t                    fill_slot_r   [FILL_SLOTS];
  logic       [FILL_COUNT_W-1:0] fill_count_r;
  logic       [      WAIT_W-1:0] fill_wait_r;
  logic                          fill_take;
  logic                          fill_write;
  logic                          fill_starving;
  logic                          fill_hold;
  logic                          early_wait;

  assign o_fill_ready  = i_rst_n && (fill_count_r != FILL_COUNT_W'(FILL_SLOTS)) && !early_wait;
  assign fill_take     = i_fill_valid && o_fill_ready;
  assign fill_starving = (fill_wait_r >= WAIT_W'(FILL_PATIENCE));

  always_ff @(posedge i_clk) begin
    if (fill_write) fill_slot_r[0] <= fill_slot_r[1];
    if (fill_take) fill_slot_r[fill_count_r[0]^fill_write] <= i_fill;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_count_r <= '0;
      fill_wait_r  <= '0;
    end else begin
      fill_count_r <= fill_count_r + FILL_COUNT_W'(fill_take) - FILL_COUNT_W'(fill_write);
      if (fill_count_r == '0 || fill_write) fill_wait_r <= '0;
      else if (!fill_starving) fill_wait_r <= fill_wait_r + 1'b1;
    end
  end

  // An op waits for a buffered fill of its line, because it was queued after the fill. The banks
  // keep their port order through the RAM register stages, so an op that starts after the fill
  // write reads the filled data.
  always_comb begin
    fill_hold = 1'b0;
    for (int unsigned s = 0; s < FILL_SLOTS; s++) begin
      if (fill_count_r > FILL_COUNT_W'(s) && fill_slot_r[s].set == head_op.set
          && fill_slot_r[s].way == head_op.way) begin
        fill_hold = 1'b1;
      end
    end
    if (head_op.kind == OP_READ_ERR) fill_hold = 1'b0;
  end

  // START
  logic [RBUF_COUNT_W-1:0] rbuf_used_r;  // beats in the R buffer and on their way to it
  logic [RBUF_COUNT_W-1:0] head_r_beats;
  logic                    rbuf_room;
  logic                    rmw_hold;
  logic                    rbuf_pop;

  always_comb begin
    head_r_beats = '0;
    if (head_op.kind == OP_READ) begin
      head_r_beats = head_op.burst.two_beats ? RBUF_COUNT_W'(2) : RBUF_COUNT_W'(1);
    end else if (head_op.kind == OP_READ_ERR) begin
      head_r_beats = RBUF_COUNT_W'(1);
    end
    rbuf_room = ((RBUF_COUNT_W + 1)'(rbuf_used_r) + (RBUF_COUNT_W + 1)'(head_r_beats))
              <= (RBUF_COUNT_W + 1)'(RBUF_DEPTH);
  end

  // A read-modify-write holds later ops of its line until both merged beats are written.
  always_comb begin
    rmw_hold = 1'b0;
    for (int unsigned s = 1; s < LAST_STEP; s++) begin
      if (stage_valid_r[s] && stage_op_r[s].kind == OP_RMW && stage_op_r[s].set == head_op.set
          && stage_op_r[s].way == head_op.way) begin
        rmw_hold = 1'b1;
      end
    end
    if (head_op.kind == OP_READ_ERR) rmw_hold = 1'b0;
  end

  assign start = head_valid && fits && rbuf_room && !rmw_hold && !fill_hold && !fill_starving;
  assign pop   = start && (head_op.kind != OP_READ_ERR || err_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rbuf_used_r <= '0;
    else begin
      rbuf_used_r <= rbuf_used_r + (start ? head_r_beats : '0) - RBUF_COUNT_W'(rbuf_pop);
    end
  end

  // BANK ACCESS
  // Only steps 0 and 1 and the two write-back steps of a read-modify-write touch a bank, and
  // the resource check leaves at most one of them on each bank.
  logic         [      USE_W-1:0] start_now;
  logic         [      BEATS-1:0] bank_en;
  logic         [      BEATS-1:0] bank_we;
  logic         [DATA_ADDR_W-1:0] bank_addr      [BEATS];
  logic         [            1:0] bank_src       [BEATS];
  logic         [      BEATS-1:0] fill_bank;
  logic         [ BEAT_ECC_W-1:0] bank_wdata     [BEATS];
  logic         [ BEAT_ECC_W-1:0] bank_rdata     [BEATS];
  logic         [     BEAT_W-1:0] merge_data_r;
  beat_poison_t                   merge_poison_r;
  logic         [LINE_DATA_W-1:0] wdb_data_r;  // WDB answer to the last cycle's index
  logic         [ LINE_BYTES-1:0] wdb_mask_r;

  assign start_now = start ? head_use[0] : '0;

  always_comb begin
    for (int unsigned b = 0; b < BEATS; b++) begin
      bank_en[b]   = 1'b0;
      bank_we[b]   = 1'b0;
      bank_addr[b] = {head_op.set, head_op.way};
      bank_src[b]  = SRC_WDB;
      fill_bank[b] = 1'b0;
      if (start_now[b]) begin
        bank_en[b] = 1'b1;
        bank_we[b] = (head_op.kind == OP_WRITE);
      end else if (booked_r[0][b]) begin
        bank_en[b] = 1'b1;
        for (int unsigned s = 1; s <= LAST_STEP; s++) begin
          if (stage_now[s][b]) begin
            bank_we[b]   = (stage_op_r[s].kind == OP_WRITE) || (s > 1);
            bank_addr[b] = {stage_op_r[s].set, stage_op_r[s].way};
            bank_src[b]  = (s > 1) ? SRC_MERGE : SRC_WDB;
          end
        end
      end else if (fill_count_r != '0 && fill_slot_r[0].beat == 1'(b)) begin
        fill_bank[b] = 1'b1;
        bank_en[b]   = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = {fill_slot_r[0].set, fill_slot_r[0].way};
        bank_src[b]  = SRC_FILL;
      end
      bank_en[b] = bank_en[b] && i_rst_n;
    end
  end

  assign fill_write = (fill_bank != '0) && i_rst_n;

  for (genvar b = 0; b < BEATS; b++) begin : g_bank
    logic         [BEAT_W-1:0] enc_data;
    beat_poison_t              enc_poison;

    always_comb begin
      case (bank_src[b])
        SRC_MERGE: begin
          enc_data   = merge_data_r;
          enc_poison = merge_poison_r;
        end
        SRC_FILL: begin
          enc_data   = fill_slot_r[0].data;
          enc_poison = fill_slot_r[0].poison;
        end
        default: begin
          enc_data   = wdb_data_r[b*BEAT_W+:BEAT_W];
          enc_poison = '0;
        end
      endcase
    end

    cml_data_beat_enc u_enc (
        .i_data  (enc_data),
        .i_poison(enc_poison),
        .o_beat  (bank_wdata[b])
    );

    cml_sram_1p #(
        .DEPTH       (DATA_DEPTH),
        .WIDTH       (BEAT_ECC_W),
        .READ_LATENCY(RAM_LATENCY)
    ) u_sram (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_addr[b]),
        .i_wdata(bank_wdata[b]),
        .o_rdata(bank_rdata[b])
    );
  end

  // WDB PORT
  // The port belongs to whichever op needs it in this cycle. The check at start keeps it single.
  // The answer is registered before any logic, because the read crosses cml_req_in and back
  // within the cycle, and its data is used in the following step.
  always_ff @(posedge i_clk) begin
    wdb_data_r <= i_wdb_rd_data;
    wdb_mask_r <= i_wdb_rd_mask;
  end

  always_comb begin
    o_wdb_rd_idx = head_op.wdb;
    for (int unsigned s = 1; s <= LAST_STEP; s++) begin
      if (stage_now[s][USE_WDB]) o_wdb_rd_idx = stage_op_r[s].wdb;
    end
  end

  logic write_release;
  logic rmw_release;

  assign write_release = stage_valid_r[1] && stage_op_r[1].kind == OP_WRITE;
  assign rmw_release = stage_valid_r[RETIRE_STEP] && stage_op_r[RETIRE_STEP].kind == OP_RMW;
  assign o_wdb_release_valid = write_release || rmw_release;
  assign o_wdb_release_idx = write_release ? stage_op_r[1].wdb : stage_op_r[RETIRE_STEP].wdb;

  // DECODE PATH
  logic                      corr_valid;
  logic                      corr_second;
  op_kind_e                  corr_kind;
  burst_t                    corr_burst;
  axi_id_t                   corr_id;
  set_t                      corr_set;
  way_t                      corr_way;
  logic                      corr_bank;
  logic         [BEAT_W-1:0] dec_data;
  beat_poison_t              dec_ce;
  beat_poison_t              dec_ue;

  assign corr_second = stage_now[DATA_STEP+1][USE_CORR];
  assign corr_valid  = stage_now[DATA_STEP][USE_CORR] || corr_second;
  assign corr_kind   = corr_second ? stage_op_r[DATA_STEP+1].kind : stage_op_r[DATA_STEP].kind;
  assign corr_burst  = corr_second ? stage_op_r[DATA_STEP+1].burst : stage_op_r[DATA_STEP].burst;
  assign corr_id     = corr_second ? stage_op_r[DATA_STEP+1].id : stage_op_r[DATA_STEP].id;
  assign corr_set    = corr_second ? stage_op_r[DATA_STEP+1].set : stage_op_r[DATA_STEP].set;
  assign corr_way    = corr_second ? stage_op_r[DATA_STEP+1].way : stage_op_r[DATA_STEP].way;
  assign corr_bank   = (corr_kind == OP_READ) ? (corr_burst.first_beat ^ corr_second) : corr_second;

  cml_data_beat_dec u_dec (
      .i_beat(corr_bank ? bank_rdata[1] : bank_rdata[0]),
      .o_data(dec_data),
      .o_ce  (dec_ce),
      .o_ue  (dec_ue)
  );

  // READ-MODIFY-WRITE MERGE
  // A word that stays uncorrectable and is not fully rewritten keeps a poison code.
  logic         [    BEAT_W-1:0] wdb_beat;
  logic         [BEAT_BYTES-1:0] wdb_beat_mask;
  logic         [    BEAT_W-1:0] merged;
  beat_poison_t                  merged_poison;

  always_comb begin
    wdb_beat = corr_second ? wdb_data_r[BEAT_W+:BEAT_W] : wdb_data_r[0+:BEAT_W];
    wdb_beat_mask = corr_second ? wdb_mask_r[BEAT_BYTES+:BEAT_BYTES]
                                : wdb_mask_r[0+:BEAT_BYTES];
    for (int unsigned y = 0; y < BEAT_BYTES; y++) begin
      merged[y*8+:8] = wdb_beat_mask[y] ? wdb_beat[y*8+:8] : dec_data[y*8+:8];
    end
    for (int unsigned w = 0; w < WORDS_PER_BEAT; w++) begin
      merged_poison[w] = dec_ue[w] && !(&wdb_beat_mask[w*WORD_BYTES+:WORD_BYTES]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (corr_valid && corr_kind == OP_RMW) begin
      merge_data_r   <= merged;
      merge_poison_r <= merged_poison;
    end
  end

  // R OUTPUT BUFFER
  logic                    rbuf_push;
  logic                    rbuf_empty;
  logic                    unused_rbuf_full;
  logic [RBUF_COUNT_W-1:0] unused_rbuf_count;
  logic                    beat_error;
  logic [      RBUF_W-1:0] rbuf_in;
  logic [      RBUF_W-1:0] rbuf_out;

  assign beat_error = (corr_kind == OP_READ_ERR) || (dec_ue != '0);
  assign rbuf_push = corr_valid && (corr_kind == OP_READ || corr_kind == OP_READ_ERR);
  assign rbuf_in = {
    corr_id,
    (corr_kind == OP_READ_ERR) ? BEAT_W'(0) : dec_data,
    beat_error ? RESP_SLVERR : RESP_OKAY,
    (corr_kind == OP_READ_ERR) ? (corr_burst.len == '0) : (!corr_burst.two_beats || corr_second)
  };

  cml_fifo #(
      .WIDTH(RBUF_W),
      .DEPTH(RBUF_DEPTH)
  ) u_rbuf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rbuf_push),
      .i_data (rbuf_in),
      .i_pop  (rbuf_pop),
      .o_data (rbuf_out),
      .o_empty(rbuf_empty),
      .o_full (unused_rbuf_full),
      .o_count(unused_rbuf_count)
  );

  // EARLY BURSTS AND R ORDER
  logic array_burst;

  assign array_burst = start && (head_op.kind == OP_READ ||
      (head_op.kind == OP_READ_ERR && err_beat_r == '0));

  cml_data_early #(
      .RBUF_W(RBUF_W)
  ) u_early (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_fill_valid  (i_fill_valid),
      .i_fill        (i_fill),
      .i_fill_take   (fill_take),
      .o_fill_wait   (early_wait),
      .o_fill_taken  (o_fill_early_taken),
      .i_commit_valid(i_early_commit_valid),
      .i_commit_idx  (i_early_commit_idx),
      .i_array_burst (array_burst),
      .i_rbuf_valid  (!rbuf_empty),
      .i_rbuf_data   (rbuf_out),
      .o_rbuf_pop    (rbuf_pop),
      .o_s_rvalid    (o_s_rvalid),
      .i_s_rready    (i_s_rready),
      .o_s_rid       (o_s_rid),
      .o_s_rdata     (o_s_rdata),
      .o_s_rresp     (o_s_rresp),
      .o_s_rlast     (o_s_rlast)
  );

  // VICTIM BEATS AND RETIRE
  // Victim ops always read beat 0 first, so the step tells the beat.
  assign o_evict_valid = stage_now[DATA_STEP][USE_EVICT] || stage_now[DATA_STEP+1][USE_EVICT];
  assign o_evict_beat = stage_now[DATA_STEP+1][USE_EVICT];
  assign o_evict_idx = o_evict_beat ? stage_op_r[DATA_STEP+1].wbq : stage_op_r[DATA_STEP].wbq;
  assign o_evict_data = o_evict_beat ? bank_rdata[1] : bank_rdata[0];

  // A fence retires at the same step as a victim read, so the port is never needed twice.
  assign o_vop_retire_valid = stage_valid_r[RETIRE_STEP] && stage_op_r[RETIRE_STEP].has_mshr
      && (stage_op_r[RETIRE_STEP].kind == OP_VICTIM || stage_op_r[RETIRE_STEP].kind == OP_FENCE);
  assign o_vop_retire_idx = stage_op_r[RETIRE_STEP].mshr;

  // ERROR EVENTS
  // One decode per cycle, so one event per cycle. A beat with both kinds reports the UE.
  err_event_t err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) err_r <= '0;
    else begin
      err_r.valid <= corr_valid && (corr_kind != OP_READ_ERR) && (dec_ce != '0 || dec_ue != '0);
      err_r.kind  <= (dec_ue != '0) ? ERR_DATA_UE : ERR_DATA_CE;
      err_r.line  <= make_line('0, corr_set);
      err_r.way   <= corr_way;
    end
  end

  assign o_err = err_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Uses of every started op at every step, rebuilt from the step registers
  logic [USE_W-1:0] stage_use     [1:LAST_STEP] [LAST_STEP+1];
  logic [USE_W-1:0] booked_check  [  LAST_STEP];
  logic             fill_meets_op;

  always_comb begin
    for (int unsigned s = 1; s <= LAST_STEP; s++) begin
      for (int unsigned k = 0; k <= LAST_STEP; k++) begin
        stage_use[s][k] = op_use(
          stage_valid_r[s],
          stage_op_r[s].kind,
          stage_op_r[s].burst.first_beat,
          stage_op_r[s].burst.two_beats,
          k
        );
      end
    end
    for (int unsigned k = 0; k < LAST_STEP; k++) begin
      booked_check[k] = '0;
      for (int unsigned s = 1; s + k <= LAST_STEP; s++) booked_check[k] |= stage_use[s][s+k];
    end
  end

  // A fill write never meets a started op of its line that still has a bank access to make.
  always_comb begin
    fill_meets_op = 1'b0;
    for (int unsigned s = 1; s <= LAST_STEP; s++) begin
      for (int unsigned k = s; k <= LAST_STEP; k++) begin
        if (stage_use[s][k][BEATS-1:0] != '0 && stage_op_r[s].set == fill_slot_r[0].set
            && stage_op_r[s].way == fill_slot_r[0].way) begin
          fill_meets_op = 1'b1;
        end
      end
    end
  end

  for (genvar k = 0; k < LAST_STEP; k++) begin : g_booked_check
    a_booked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) booked_r[k] == booked_check[k]);
  end

  for (genvar b = 0; b < BEATS; b++) begin : g_bank_check
    logic [LAST_STEP-1:0] stage_bank;
    for (genvar s = 1; s <= LAST_STEP; s++) begin : g_stage
      assign stage_bank[s-1] = stage_now[s][b];
    end

    a_bank_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
        {start_now[b], stage_bank, fill_bank[b]}
    ) <= 1);
    a_write_full_mask :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bank_en[b] && bank_we[b] && bank_src[b] == SRC_WDB
      |-> &wdb_mask_r[b*BEAT_BYTES+:BEAT_BYTES]);
  end

  for (genvar u = BEATS; u < USE_W; u++) begin : g_use_check
    logic [LAST_STEP-1:0] stage_port;
    for (genvar s = 1; s <= LAST_STEP; s++) begin : g_stage
      assign stage_port[s-1] = stage_now[s][u];
    end

    a_port_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
        {start_now[u], stage_port}
    ) <= 1);
  end

  a_pipe_op_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pipe_op_valid[1] |-> i_pipe_op_valid[0]);
  a_rbuf_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rbuf_used_r <= RBUF_COUNT_W'(RBUF_DEPTH));
  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_rvalid && !i_s_rready
    |=> o_s_rvalid && $stable(
      {o_s_rid, o_s_rdata, o_s_rresp, o_s_rlast}
  ));
  a_release_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start && head_op.kind == OP_WRITE
    |=> o_wdb_release_valid && o_wdb_release_idx == $past(
      head_op.wdb
  ));
  a_release_rmw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start && head_op.kind == OP_RMW
    |-> ##RETIRE_STEP o_wdb_release_valid && o_wdb_release_idx == $past(
      head_op.wdb, RETIRE_STEP
  ));
  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_release && rmw_release));
  a_fill_after_ops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_write |-> !fill_meets_op);
`endif

endmodule
