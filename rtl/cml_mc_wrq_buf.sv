// Write queue data buffer: one line per entry on a single-port RAM.
module cml_mc_wrq_buf
  import cml_mc_pkg::*;
#(
    parameter  int unsigned OP_DEPTH   = 4,
    parameter  int unsigned COPY_DEPTH = 16,
    localparam int unsigned OP_PTR_W   = $clog2(OP_DEPTH),
    localparam int unsigned OP_COUNT_W = $clog2(OP_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Line writes, merged under a byte select
    input  logic                          i_op_push,
    input  wrq_idx_t                      i_op_entry,
    input  logic                          i_op_read,    // unselected bytes come from the buffer
    input  logic     [MC_LINE_STRB_W-1:0] i_op_sel,
    input  logic     [     MC_LINE_W-1:0] i_op_data,
    output logic     [    OP_COUNT_W-1:0] o_op_count,
    output logic     [   WRQ_ENTRIES-1:0] o_op_pending,

    // Write data
    input  logic        i_issue_valid,
    input  wrq_idx_t    i_issue_entry,
    input  line_flags_t i_issue_poison,
    output logic        o_wr_read_valid,
    output wrq_idx_t    o_wr_read_entry,
    output logic        o_wr_beat_valid,
    output wr_beat_t    o_wr_beat,

    // Copies to the read return buffer
    input  logic                          i_copy_valid,
    input  wrq_idx_t                      i_copy_entry,
    input  ret_idx_t                      i_copy_slot,
    input  logic        [WRQ_ENTRIES-1:0] i_data_ready,
    input  line_flags_t                   i_poison         [WRQ_ENTRIES],
    output logic                          o_copy_valid,
    output ret_write_t                    o_copy,
    input  logic                          i_copy_ready,
    output logic                          o_copy_done,
    output wrq_idx_t                      o_copy_done_entry
);

  localparam int unsigned COPY_W = WRQ_W + RET_W;
  localparam int unsigned COPY_COUNT_W = $clog2(COPY_DEPTH + 1);

  // PORT
  logic                     ram_en;
  logic                     ram_we;
  wrq_idx_t                 ram_addr;
  logic     [MC_LINE_W-1:0] ram_wdata;
  logic     [MC_LINE_W-1:0] ram_rdata;

  cml_sram_1p #(
      .DEPTH       (WRQ_ENTRIES),
      .WIDTH       (MC_LINE_W),
      .READ_LATENCY(1)
  ) u_sram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // WRITE DATA PIPELINE
  // The line is read in the cycle after the issue. Beat 0 leaves straight from the RAM and
  // beat 1 from a register, because the port may read something else in between.
  logic                        issue_r;
  wrq_idx_t                    issue_entry_r;
  line_flags_t                 issue_poison_r;
  logic                        beat0_r;
  beat_flags_t                 beat0_poison_r;
  beat_flags_t                 beat1_poison_next_r;
  logic                        beat1_r;
  logic        [MC_DATA_W-1:0] beat1_data_r;
  beat_flags_t                 beat1_poison_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= 1'b0;
      beat0_r <= 1'b0;
      beat1_r <= 1'b0;
    end else begin
      issue_r <= i_issue_valid;
      beat0_r <= issue_r;
      beat1_r <= beat0_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue_valid) begin
      issue_entry_r  <= i_issue_entry;
      issue_poison_r <= i_issue_poison;
    end
    if (issue_r) begin
      beat0_poison_r <= issue_poison_r[MC_WORDS_PER_BEAT-1:0];
      beat1_poison_next_r <= issue_poison_r[MC_LINE_WORDS-1:MC_WORDS_PER_BEAT];
    end
    if (beat0_r) begin
      beat1_data_r   <= ram_rdata[MC_LINE_W-1:MC_DATA_W];
      beat1_poison_r <= beat1_poison_next_r;
    end
  end

  assign o_wr_read_valid = issue_r;
  assign o_wr_read_entry = issue_entry_r;
  assign o_wr_beat_valid = beat0_r || beat1_r;

  always_comb begin
    if (beat0_r) begin
      o_wr_beat.beat   = 1'b0;
      o_wr_beat.data   = ram_rdata[MC_DATA_W-1:0];
      o_wr_beat.poison = beat0_poison_r;
    end else begin
      o_wr_beat.beat   = 1'b1;
      o_wr_beat.data   = beat1_data_r;
      o_wr_beat.poison = beat1_poison_r;
    end
  end

  // LINE WRITE QUEUE
  // A head that keeps bytes of the row reads it first and writes the merged line in the next
  // cycle. When a write data read takes that cycle, the head is merged in place and written
  // later as a plain line. Writes of one entry land in push order.
  wrq_idx_t                      op_entry_r                                     [OP_DEPTH];
  logic     [      OP_DEPTH-1:0] op_read_r;
  logic     [MC_LINE_STRB_W-1:0] op_sel_r                                       [OP_DEPTH];
  logic     [     MC_LINE_W-1:0] op_data_r                                      [OP_DEPTH];
  logic     [      OP_PTR_W-1:0] op_head_r;
  logic     [      OP_PTR_W-1:0] op_tail_r;
  logic     [    OP_COUNT_W-1:0] op_count_r;
  logic                          op_merge_r;  // head row read in the last cycle
  logic     [      OP_DEPTH-1:0] op_live_r;  // slot holds a queued line write
  logic     [     MC_LINE_W-1:0] op_merged;
  logic                          op_want;
  logic                          op_grant;
  logic                          copy_read;
  logic                          op_merge_write;
  logic                          op_pop;

  if (OP_DEPTH != 2 ** OP_PTR_W) begin : g_bad_depth
    $error("cml_mc_wrq_buf: OP_DEPTH must be a power of two");
  end

  function automatic logic [MC_LINE_W-1:0] merge_line(input logic [MC_LINE_STRB_W-1:0] sel,
                                                      input logic [MC_LINE_W-1:0] data,
                                                      input logic [MC_LINE_W-1:0] old);
    logic [MC_LINE_W-1:0] line;
    for (int b = 0; b < MC_LINE_STRB_W; b++) line[b*8+:8] = sel[b] ? data[b*8+:8] : old[b*8+:8];
    return line;
  endfunction

  assign op_merged      = merge_line(op_sel_r[op_head_r], op_data_r[op_head_r], ram_rdata);
  assign op_want        = op_count_r != '0 && !op_merge_r;
  assign op_grant       = op_want && !issue_r && !copy_read;
  assign op_merge_write = op_merge_r && !issue_r;
  assign op_pop         = (op_grant && !op_read_r[op_head_r]) || op_merge_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_head_r  <= '0;
      op_tail_r  <= '0;
      op_count_r <= '0;
      op_merge_r <= 1'b0;
      op_live_r  <= '0;
    end else begin
      op_merge_r <= op_grant && op_read_r[op_head_r];
      if (op_pop) op_live_r[op_head_r] <= 1'b0;
      if (i_op_push) op_live_r[op_tail_r] <= 1'b1;
      if (i_op_push) op_tail_r <= op_tail_r + 1'b1;
      if (op_pop) op_head_r <= op_head_r + 1'b1;
      op_count_r <= op_count_r + OP_COUNT_W'(i_op_push) - OP_COUNT_W'(op_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_op_push) begin
      op_entry_r[op_tail_r] <= i_op_entry;
      op_read_r[op_tail_r]  <= i_op_read;
      op_sel_r[op_tail_r]   <= i_op_sel;
      op_data_r[op_tail_r]  <= i_op_data;
    end
    if (op_merge_r && issue_r) begin
      op_read_r[op_head_r] <= 1'b0;
      op_data_r[op_head_r] <= op_merged;
    end
  end

  // Each slot keeps its own live bit, so the pending flags need no pointer arithmetic
  always_comb begin
    o_op_pending = '0;
    for (int i = 0; i < OP_DEPTH; i++) if (op_live_r[i]) o_op_pending[op_entry_r[i]] = 1'b1;
  end

  assign o_op_count = op_count_r;

  // COPY REQUESTS
  logic                        copy_empty;
  logic                        copy_full;
  logic     [COPY_COUNT_W-1:0] copy_count;
  logic     [      COPY_W-1:0] copy_head;
  wrq_idx_t                    copy_head_entry;
  ret_idx_t                    copy_head_slot;

  cml_fifo #(
      .WIDTH(COPY_W),
      .DEPTH(COPY_DEPTH)
  ) u_copy_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_copy_valid),
      .i_data ({i_copy_entry, i_copy_slot}),
      .i_pop  (copy_read),
      .o_data (copy_head),
      .o_empty(copy_empty),
      .o_full (copy_full),
      .o_count(copy_count)
  );

  assign {copy_head_entry, copy_head_slot} = copy_head;

  // COPY OUTPUT
  logic                        fetch_r;
  wrq_idx_t                    fetch_entry_r;
  ret_idx_t                    fetch_slot_r;
  line_flags_t                 fetch_poison_r;
  logic                        hold_r;
  logic                        hold_beat_r;
  wrq_idx_t                    hold_entry_r;
  ret_idx_t                    hold_slot_r;
  line_flags_t                 hold_poison_r;
  logic        [MC_LINE_W-1:0] hold_data_r;
  logic                        hold_take;

  assign hold_take = hold_r && i_copy_ready;
  assign copy_read = !copy_empty && i_data_ready[copy_head_entry] && !fetch_r &&
      (!hold_r || (hold_beat_r && i_copy_ready)) && !issue_r && !op_merge_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_r     <= 1'b0;
      hold_r      <= 1'b0;
      hold_beat_r <= 1'b0;
    end else begin
      fetch_r <= copy_read;
      if (fetch_r) begin
        hold_r      <= 1'b1;
        hold_beat_r <= 1'b0;
      end else if (hold_take) begin
        hold_r      <= !hold_beat_r;
        hold_beat_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (copy_read) begin
      fetch_entry_r  <= copy_head_entry;
      fetch_slot_r   <= copy_head_slot;
      fetch_poison_r <= i_poison[copy_head_entry];
    end
    if (fetch_r) begin
      hold_entry_r  <= fetch_entry_r;
      hold_slot_r   <= fetch_slot_r;
      hold_poison_r <= fetch_poison_r;
      hold_data_r   <= ram_rdata;
    end
  end

  assign o_copy_valid = hold_r;
  assign o_copy.slot = hold_slot_r;
  assign o_copy.beat = hold_beat_r;
  assign o_copy.data = hold_beat_r ? hold_data_r[MC_LINE_W-1:MC_DATA_W] :
      hold_data_r[MC_DATA_W-1:0];
  assign o_copy.poison = hold_beat_r ? hold_poison_r[MC_LINE_WORDS-1:MC_WORDS_PER_BEAT] :
      hold_poison_r[MC_WORDS_PER_BEAT-1:0];
  assign o_copy_done = hold_take && hold_beat_r;
  assign o_copy_done_entry = hold_entry_r;

  // PORT ARBITER
  // Write data reads come first because their timing is fixed. The second cycle of a line
  // merge comes next, then copies, then new line writes. Copies go ahead of line writes
  // because a stream of merges would otherwise hold a forwarded read out. A merged line goes
  // from the RAM output through the byte select back to its input in one cycle. Nothing reaches
  // the RAM in reset, because the registers that drive it are not known yet.
  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = op_data_r[op_head_r];
    if (!i_rst_n) begin
      ram_en = 1'b0;
    end else if (issue_r) begin
      ram_en   = 1'b1;
      ram_addr = issue_entry_r;
    end else if (op_merge_write) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = op_entry_r[op_head_r];
      ram_wdata = op_merged;
    end else if (copy_read) begin
      ram_en   = 1'b1;
      ram_addr = copy_head_entry;
    end else if (op_grant) begin
      ram_en   = 1'b1;
      ram_we   = !op_read_r[op_head_r];
      ram_addr = op_entry_r[op_head_r];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_op_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_op_push |-> op_count_r != OP_COUNT_W'(OP_DEPTH));
  for (genvar i = 0; i < OP_DEPTH; i++) begin : g_op_live_check
    logic [OP_PTR_W-1:0] rank;  // place of slot i behind the head
    assign rank = OP_PTR_W'(i) - op_head_r;
    a_op_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        op_live_r[i] == (OP_COUNT_W'(rank) < op_count_r));
  end
  a_ram_only_for_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_en |-> issue_r || op_merge_write || copy_read || op_grant);
  a_copy_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_copy_valid |-> !copy_full);
  a_wr_beats_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(beat0_r && beat1_r));
  a_copy_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(copy_count) <= COPY_DEPTH);
  a_copy_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_copy_valid && !i_copy_ready |=> o_copy_valid && $stable(
      o_copy
  ));
`endif

endmodule
