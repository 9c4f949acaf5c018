// Tag pipeline: lookup, hit and miss decision, allocation and row update.
module cml_tag_pipe
  import cml_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // PASS ISSUE
    output logic                   o_slot_free,
    input  logic                   i_pass_valid,
    input  pass_t                  i_pass,
    output logic  [BUSY_SLOTS-1:0] o_busy_valid,
    output set_t  [BUSY_SLOTS-1:0] o_busy_set,

    // READ ID HOLD AND B
    output logic          o_rd_miss_valid,
    output axi_id_t       o_rd_miss_id,
    output logic          o_b_valid,
    output axi_id_t       o_b_id,
    output logic    [1:0] o_b_resp,

    // MSHR LOOKUP AT T1
    output line_addr_t            o_mshr_cam_line,
    input  logic                  i_mshr_cam_hit,
    input  mshr_idx_t             i_mshr_cam_idx,
    input  way_t                  i_mshr_cam_way,
    input  logic       [WAYS-1:0] i_mshr_resv_mask,

    // MSHR ALLOCATE AND ATTACH AT W
    input  mshr_idx_t   i_mshr_alloc_idx,
    output logic        o_mshr_alloc_valid,
    output mshr_alloc_t o_mshr_alloc,
    output logic        o_mshr_attach_valid,
    output mshr_idx_t   o_mshr_attach_idx,
    output mshr_req_t   o_mshr_attach_req,

    // WBQ LOOKUP AND PIN AT T1
    output line_addr_t o_wbq_cam_line,
    input  logic       i_wbq_cam_hit,
    input  wbq_idx_t   i_wbq_cam_idx,
    output logic       o_wbq_pin_valid,
    output wbq_idx_t   o_wbq_pin_idx,

    // WBQ ALLOCATE AT W
    input  wbq_idx_t   i_wbq_alloc_idx,
    output logic       o_wbq_alloc_valid,
    output line_addr_t o_wbq_alloc_line,

    // DATA OPS AT W
    output logic     [1:0] o_op_valid,
    output data_op_t [1:0] o_op,

    // BANK TRACKER
    input  logic  [BANKS-1:0] i_tracker,
    output logic              o_track_set_valid,
    output bank_t             o_track_set_bank,

    // CONFIGURATION
    input logic                    i_search_disable,
    input hash_mask_t [BANK_W-1:0] i_hash_mask,

    // MAINTENANCE RESULT
    output logic          o_maint_done_valid,
    output maint_result_t o_maint_result,

    // ERRORS
    output err_event_t o_err
);

  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned LANE_GROUP_W = WAY_W - LANE_W;

  // Tag entry fields, low to high: tag, state, check bits
  localparam int unsigned STATE_LSB = TAG_W;
  localparam int unsigned CHECK_LSB = TAG_DATA_W;
  localparam int unsigned SPAN_W = 1 << $clog2(TAG_ENTRY_W);

  // Cycles after T1
  localparam int unsigned STEP_W = 2;
  localparam logic [STEP_W-1:0] STEP_T2 = 2'd0;
  localparam logic [STEP_W-1:0] STEP_NORMAL_W = 2'd1;
  localparam logic [STEP_W-1:0] STEP_LONG_W = 2'd3;

  // The all-zero word is a codeword of the linear SECDED code, so a zero tag
  // row holds sixteen INVALID entries with good check bits.
  localparam logic [TAG_ROW_W-1:0] TAG_ROW_INIT = '0;
  localparam logic [REPL_ROW_W-1:0] REPL_ROW_INIT = {{WAY_W{1'b0}}, {(WAYS * RRPV_W) {1'b1}}};
  localparam logic [TAG_DATA_W-1:0] INVALID_ENTRY = '0;

  function automatic logic reads_rows(input pass_kind_e kind);
    return kind != PASS_READ_ERR && kind != PASS_WRITE_ERR;
  endfunction

  function automatic logic is_request(input pass_kind_e kind);
    return kind == PASS_READ || kind == PASS_WRITE;
  endfunction

  function automatic logic is_maint(input pass_kind_e kind);
    return kind == PASS_CLEAN || kind == PASS_CLEAN_INV;
  endfunction

  function automatic way_t lowest_way(input logic [WAYS-1:0] ways);
    way_t way;
    way = '0;
    for (int index = WAYS - 1; index >= 0; index--) begin
      if (ways[index]) way = way_t'(index);
    end
    return way;
  endfunction

  // Balanced tree that tracks "any bit" and "two or more bits" per node.
  function automatic logic at_most_one(input logic [SPAN_W-1:0] bits);
    logic [SPAN_W-1:0] any;
    logic [SPAN_W-1:0] many;
    any  = bits;
    many = '0;
    for (int unsigned step = 1; step < SPAN_W; step = step * 2) begin
      for (int unsigned node = 0; node + step < SPAN_W; node = node + 2 * step) begin
        many[node] = many[node] | many[node+step] | (any[node] & any[node+step]);
        any[node]  = any[node] | any[node+step];
      end
    end
    return !many[0];
  endfunction

  // CYCLE PARITY AND INITIALIZATION
  logic odd_r;
  logic init_done_r;
  set_t init_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      odd_r       <= 1'b0;
      init_done_r <= 1'b0;
      init_set_r  <= '0;
    end else begin
      odd_r <= !odd_r;
      if (!init_done_r) begin
        init_set_r <= init_set_r + 1'b1;
        if (init_set_r == set_t'(SETS - 1)) init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // ISSUE
  logic              pass_accept;
  logic              row_read;
  logic              x_valid_r;
  logic              x_long_r;
  logic [STEP_W-1:0] x_step_r;

  // A long pass keeps the slot closed in the even cycle after its I.
  assign o_slot_free = init_done_r && !odd_r && !(x_valid_r && x_long_r && x_step_r == STEP_T2);
  assign pass_accept = i_pass_valid && o_slot_free;
  assign row_read    = pass_accept && reads_rows(i_pass.kind);

  // T1 STAGE REGISTERS
  logic  t1_valid_r;
  pass_t t1_pass_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) t1_valid_r <= 1'b0;
    else t1_valid_r <= pass_accept;
  end

  always_ff @(posedge i_clk) begin
    if (pass_accept) t1_pass_r <= i_pass;
  end

  // ROW MACROS
  logic                  tag_write;
  logic                  repl_write;
  set_t                  write_set;
  set_t                  x_set;
  set_t                  tag_addr;
  set_t                  repl_addr;
  logic [ TAG_ROW_W-1:0] tag_wdata;
  logic [ TAG_ROW_W-1:0] tag_rdata;
  logic [ TAG_ROW_W-1:0] tag_new_row;
  logic [REPL_ROW_W-1:0] repl_wdata;
  logic [REPL_ROW_W-1:0] repl_rdata;
  logic [REPL_ROW_W-1:0] repl_new_row;

  assign write_set  = init_done_r ? x_set : init_set_r;
  assign tag_addr   = (tag_write || !init_done_r) ? write_set : line_set(i_pass.line);
  assign repl_addr  = (repl_write || !init_done_r) ? write_set : line_set(i_pass.line);
  assign tag_wdata  = init_done_r ? tag_new_row : TAG_ROW_INIT;
  assign repl_wdata = init_done_r ? repl_new_row : REPL_ROW_INIT;

  cml_sram_1p #(
      .DEPTH(SETS),
      .WIDTH(TAG_ROW_W)
  ) u_tag_ram (
      .i_clk  (i_clk),
      .i_en   (row_read || tag_write || !init_done_r),
      .i_we   (tag_write || !init_done_r),
      .i_addr (tag_addr),
      .i_wdata(tag_wdata),
      .o_rdata(tag_rdata)
  );

  cml_sram_1p #(
      .DEPTH(SETS),
      .WIDTH(REPL_ROW_W)
  ) u_repl_ram (
      .i_clk  (i_clk),
      .i_en   (row_read || repl_write || !init_done_r),
      .i_we   (repl_write || !init_done_r),
      .i_addr (repl_addr),
      .i_wdata(repl_wdata),
      .o_rdata(repl_rdata)
  );

  // T1 DECODE AND COMPARE
  tag_t                                   t1_tag;
  set_t                                   t1_set;
  logic [TAG_CHECK_W-1:0]                 clean_check;
  logic [TAG_CHECK_W-1:0]                 dirty_check;
  logic [       WAYS-1:0][TAG_DATA_W-1:0] raw_data;
  logic [       WAYS-1:0][TAG_DATA_W-1:0] fixed_data;
  logic [       WAYS-1:0]                 entry_error;
  logic [       WAYS-1:0]                 entry_ce;
  logic [       WAYS-1:0]                 entry_ue;
  logic [       WAYS-1:0]                 way_valid;
  logic [       WAYS-1:0]                 way_dirty;
  logic [       WAYS-1:0]                 tag_match;

  assign t1_tag = line_tag(t1_pass_r.line);
  assign t1_set = line_set(t1_pass_r.line);

  // The pass tag is encoded while the macro reads, so the compare can run
  // on the raw entries alongside the decoders.
  cml_secded_enc #(
      .DATA_W(TAG_DATA_W)
  ) u_clean_code (
      .i_data ({LINE_CLEAN, t1_tag}),
      .o_check(clean_check)
  );

  cml_secded_enc #(
      .DATA_W(TAG_DATA_W)
  ) u_dirty_code (
      .i_data ({LINE_DIRTY, t1_tag}),
      .o_check(dirty_check)
  );

  for (genvar way = 0; way < WAYS; way++) begin : g_way
    logic [        TAG_CHECK_W-1:0] raw_check;
    logic [              TAG_W-1:0] tag_diff;
    logic [TAG_CHECK_W+STATE_W-1:0] clean_diff;
    logic [TAG_CHECK_W+STATE_W-1:0] dirty_diff;
    logic                           tag_near;
    logic                           clean_near;
    logic                           dirty_near;
    logic [            STATE_W-1:0] state;

    assign raw_data[way] = tag_rdata[way*TAG_ENTRY_W+:TAG_DATA_W];
    assign raw_check     = tag_rdata[way*TAG_ENTRY_W+CHECK_LSB+:TAG_CHECK_W];

    cml_secded_dec #(
        .DATA_W(TAG_DATA_W)
    ) u_decode (
        .i_data (raw_data[way]),
        .i_check(raw_check),
        .o_data (fixed_data[way]),
        .o_error(entry_error[way]),
        .o_ce   (entry_ce[way]),
        .o_ue   (entry_ue[way])
    );

    // A raw entry within one bit of the pass codeword decodes to exactly that
    // codeword, so this matches the corrected entry without waiting for it.
    assign tag_diff = raw_data[way][TAG_W-1:0] ^ t1_tag;
    assign clean_diff = {raw_check ^ clean_check, raw_data[way][STATE_LSB+:STATE_W] ^ LINE_CLEAN};
    assign dirty_diff = {raw_check ^ dirty_check, raw_data[way][STATE_LSB+:STATE_W] ^ LINE_DIRTY};
    assign tag_near = at_most_one(SPAN_W'(tag_diff));
    assign clean_near = at_most_one(SPAN_W'(clean_diff));
    assign dirty_near = at_most_one(SPAN_W'(dirty_diff));

    assign tag_match[way] =
        (tag_diff == '0 && clean_near) || (tag_near && clean_diff == '0) ||
        (tag_diff == '0 && dirty_near) || (tag_near && dirty_diff == '0);

    assign state = fixed_data[way][STATE_LSB+:STATE_W];
    assign way_valid[way] = !entry_ue[way] && (state == LINE_CLEAN || state == LINE_DIRTY);
    assign way_dirty[way] = !entry_ue[way] && state == LINE_DIRTY;
  end

  // T1 DECISION
  logic            t1_rows;
  logic            t1_request;
  logic            t1_read;
  logic            t1_maint;
  logic [WAYS-1:0] hit_ways;
  logic            t1_hit;
  logic            t1_attach;
  logic            t1_alloc;
  logic            t1_fill;  // allocation that takes an MSHR
  logic            t1_search;

  assign t1_rows         = t1_valid_r && reads_rows(t1_pass_r.kind);
  assign t1_request      = t1_valid_r && is_request(t1_pass_r.kind);
  assign t1_read         = t1_valid_r && t1_pass_r.kind == PASS_READ;
  assign t1_maint        = t1_valid_r && is_maint(t1_pass_r.kind);

  assign hit_ways        = tag_match & ~i_mshr_resv_mask;
  assign t1_attach       = t1_request && i_mshr_cam_hit;
  assign t1_hit          = t1_request && !i_mshr_cam_hit && (|hit_ways);
  assign t1_alloc        = t1_request && !i_mshr_cam_hit && !(|hit_ways);
  assign t1_fill         = t1_alloc && (t1_read || !t1_pass_r.full_line);

  assign o_mshr_cam_line = t1_pass_r.line;
  assign o_wbq_cam_line  = t1_pass_r.line;
  assign o_rd_miss_valid = t1_read && !t1_hit;
  assign o_rd_miss_id    = t1_pass_r.id;
  assign o_wbq_pin_valid = t1_fill && i_wbq_cam_hit;
  assign o_wbq_pin_idx   = i_wbq_cam_idx;

  // DECISION STAGE REGISTERS
  // One set serves T2 to W. The next pass loads it at the end of its T1,
  // which is never before the W cycle of the pass holding it.
  logic                                 w_now;
  pass_t                                x_pass_r;
  logic      [WAYS-1:0][TAG_DATA_W-1:0] x_data_r;
  logic                                 x_hit_r;
  logic                                 x_attach_r;
  logic                                 x_alloc_r;
  logic                                 x_retry_r;
  way_t                                 x_hit_way_r;
  mshr_idx_t                            x_mshr_idx_r;
  way_t                                 x_mshr_way_r;
  logic                                 x_wbq_hit_r;
  wbq_idx_t                             x_wbq_idx_r;
  logic                                 x_err_valid_r;
  logic                                 x_err_ue_r;
  way_t                                 x_err_way_r;

  assign w_now = x_valid_r && x_step_r == (x_long_r ? STEP_LONG_W : STEP_NORMAL_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_valid_r <= 1'b0;
      x_step_r  <= STEP_T2;
    end else if (t1_valid_r) begin
      x_valid_r <= 1'b1;
      x_step_r  <= STEP_T2;
    end else if (w_now) begin
      x_valid_r <= 1'b0;
    end else if (x_valid_r) begin
      x_step_r <= x_step_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t1_valid_r) begin
      x_pass_r      <= t1_pass_r;
      x_hit_r       <= t1_hit;
      x_attach_r    <= t1_attach;
      x_alloc_r     <= t1_alloc;
      x_retry_r     <= i_mshr_resv_mask[t1_pass_r.way];
      x_hit_way_r   <= lowest_way(hit_ways);
      x_mshr_idx_r  <= i_mshr_cam_idx;
      x_mshr_way_r  <= i_mshr_cam_way;
      x_wbq_hit_r   <= i_wbq_cam_hit;
      x_wbq_idx_r   <= i_wbq_cam_idx;
      x_err_valid_r <= t1_rows && (|entry_error);
      x_err_ue_r    <= |entry_ue;
      x_err_way_r   <= (|entry_ue) ? lowest_way(entry_ue) : lowest_way(entry_ce);
      for (int unsigned way = 0; way < WAYS; way++) begin
        x_data_r[way] <= entry_ue[way] ? INVALID_ENTRY : fixed_data[way];
      end
    end
  end

  // REPLACEMENT AND BANK LANES
  logic                     lane_valid;
  logic  [LANE_GROUP_W-1:0] lane_group;
  tag_t  [       LANES-1:0] lane_tag;
  set_t                     lane_set;
  tag_t  [       LANES-1:0] row_tag;
  tag_t  [        WAYS-1:0] held_tag;
  logic                     victim_valid;
  way_t                     victim;
  way_t                     victim_next;
  bank_t                    victim_bank;
  logic                     own_select;
  logic                     touch;
  way_t                     touch_way;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_row_tag
    assign row_tag[lane] = raw_data[lane][TAG_W-1:0];
  end

  for (genvar way = 0; way < WAYS; way++) begin : g_held_tag
    assign held_tag[way] = x_data_r[way][TAG_W-1:0];
  end

  // The lanes and the pass length sit in their own module, so that synthesis
  // counts them with the search.
  cml_tag_lanes #(
      .LANES(LANES)
  ) u_lanes (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_load          (t1_valid_r),
      .i_maint         (t1_maint),
      .i_alloc         (t1_alloc),
      .i_search_disable(i_search_disable),
      .i_dirty         (way_dirty),
      .i_resv          (i_mshr_resv_mask),
      .i_row_tag       (row_tag),
      .i_row_set       (t1_set),
      .o_search        (t1_search),
      .i_held_valid    (x_valid_r),
      .i_held_w        (w_now),
      .i_held_step     (x_step_r),
      .i_held_tag      (held_tag),
      .i_held_set      (x_set),
      .o_held_long     (x_long_r),
      .o_lane_valid    (lane_valid),
      .o_lane_group    (lane_group),
      .o_lane_tag      (lane_tag),
      .o_lane_set      (lane_set)
  );

  cml_repl #(
      .LANES(LANES)
  ) u_repl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_load        (t1_valid_r),
      .i_row         (repl_rdata),
      .i_valid       (way_valid),
      .i_resv        (i_mshr_resv_mask),
      .i_fixed       (is_maint(t1_pass_r.kind)),
      .i_fixed_way   (t1_pass_r.way),
      .i_search      (t1_search),
      .i_dirty       (way_dirty),
      .i_error       (entry_error),
      .i_tracker     (i_tracker),
      .o_victim_valid(victim_valid),
      .o_victim      (victim),
      .o_victim_next (victim_next),
      .i_lane_valid  (lane_valid),
      .i_lane_group  (lane_group),
      .i_lane_tag    (lane_tag),
      .i_lane_set    (lane_set),
      .i_hash_mask   (i_hash_mask),
      .o_victim_bank (victim_bank),
      .i_select      (own_select),
      .i_touch_way   (touch_way),
      .i_touch_insert(x_alloc_r),
      .o_row         (repl_new_row)
  );

  // W DECISION
  tag_t                       x_tag;
  logic                       x_read;
  logic                       x_write;
  logic                       x_maint;
  logic                       x_fill;
  logic      [TAG_DATA_W-1:0] victim_data;
  logic      [   STATE_W-1:0] victim_state;
  logic                       victim_dirty;
  logic                       evict;
  mshr_req_t                  request;

  assign x_set = line_set(x_pass_r.line);
  assign x_tag = line_tag(x_pass_r.line);
  assign x_read = x_pass_r.kind == PASS_READ;
  assign x_write = x_pass_r.kind == PASS_WRITE;
  assign x_maint = is_maint(x_pass_r.kind);
  assign x_fill = x_alloc_r && (x_read || !x_pass_r.full_line);

  assign victim_data = x_data_r[victim];
  assign victim_state = victim_data[STATE_LSB+:STATE_W];
  assign victim_dirty = victim_state == LINE_DIRTY;
  assign evict = victim_dirty && (x_alloc_r || (x_maint && !x_retry_r));

  assign request = '{
          is_write: x_write,
          id: x_pass_r.id,
          burst: x_pass_r.burst,
          wdb: x_pass_r.wdb,
          full_line: x_pass_r.full_line
      };

  // DATA OPS
  data_op_t op_base;

  assign op_base = '{
          kind: OP_FENCE,
          set: x_set,
          way: victim,
          id: x_pass_r.id,
          burst: x_pass_r.burst,
          wdb: x_pass_r.wdb,
          wbq: i_wbq_alloc_idx,
          has_mshr: 1'b0,
          mshr: i_mshr_alloc_idx
      };

  always_comb begin
    o_op_valid = '0;
    o_op       = {op_base, op_base};

    if (x_pass_r.kind == PASS_READ_ERR) begin
      o_op_valid[0] = 1'b1;
      o_op[0].kind  = OP_READ_ERR;
    end else if (x_hit_r) begin
      o_op_valid[0] = 1'b1;
      o_op[0].way   = x_hit_way_r;
      if (x_read) o_op[0].kind = OP_READ;
      else if (x_pass_r.full_line) o_op[0].kind = OP_WRITE;
      else o_op[0].kind = OP_RMW;
    end else if (x_fill) begin
      o_op_valid[0]    = 1'b1;
      o_op[0].kind     = evict ? OP_VICTIM : OP_FENCE;
      o_op[0].has_mshr = 1'b1;
    end else if (x_alloc_r) begin
      // Full-line write miss: the victim goes out ahead of the new data.
      o_op_valid[0] = 1'b1;
      o_op[0].kind  = evict ? OP_VICTIM : OP_WRITE;
      o_op_valid[1] = evict;
      o_op[1].kind  = OP_WRITE;
    end else if (evict) begin
      o_op_valid[0] = 1'b1;
      o_op[0].kind  = OP_VICTIM;
    end

    if (!w_now) o_op_valid = '0;
  end

  // TAG ROW UPDATE
  logic                  modify;
  way_t                  modify_way;
  logic [   STATE_W-1:0] modify_state;
  tag_t                  modify_tag;
  logic [      WAYS-1:0] modify_ways;
  logic [      WAYS-1:0] w_modify_ways_r;
  logic [TAG_DATA_W-1:0] w_modify_data_r;

  // A search that moves the victim does so at the end of S4, in time for the
  // row change that is registered in the same cycle.
  always_comb begin
    modify       = 1'b0;
    modify_way   = victim_next;
    modify_state = victim_state;
    modify_tag   = x_maint ? victim_data[TAG_W-1:0] : x_tag;

    if (x_hit_r && x_write) begin
      modify       = 1'b1;
      modify_way   = x_hit_way_r;
      modify_state = LINE_DIRTY;
    end else if (x_attach_r && x_write) begin
      modify       = 1'b1;
      modify_way   = x_mshr_way_r;
      modify_state = LINE_DIRTY;
    end else if (x_alloc_r) begin
      modify       = 1'b1;
      modify_state = x_read ? LINE_CLEAN : LINE_DIRTY;
    end else if (x_maint && !x_retry_r) begin
      if (x_pass_r.kind == PASS_CLEAN_INV) begin
        modify       = victim_state == LINE_CLEAN || victim_dirty;
        modify_state = LINE_INVALID;
      end else begin
        modify       = victim_dirty;
        modify_state = LINE_CLEAN;
      end
    end

    modify_ways = '0;
    modify_ways[modify_way] = modify;
  end

  // The row change is settled in the cycle before W, so the W cycle only
  // muxes and encodes on the way to the macro.
  always_ff @(posedge i_clk) begin
    if (x_valid_r && !w_now) begin
      w_modify_ways_r <= modify_ways;
      w_modify_data_r <= {modify_state, modify_tag};
    end
  end

  for (genvar way = 0; way < WAYS; way++) begin : g_encode
    logic [ TAG_DATA_W-1:0] new_data;
    logic [TAG_CHECK_W-1:0] new_check;

    assign new_data = w_modify_ways_r[way] ? w_modify_data_r : x_data_r[way];

    cml_secded_enc #(
        .DATA_W(TAG_DATA_W)
    ) u_encode (
        .i_data (new_data),
        .o_check(new_check)
    );

    assign tag_new_row[way*TAG_ENTRY_W+:TAG_ENTRY_W] = {new_check, new_data};
  end

  // Corrected and uncorrectable entries go back with good check bits.
  assign tag_write = w_now && ((|w_modify_ways_r) || x_err_valid_r);

  // REPLACEMENT ROW UPDATE
  always_comb begin
    touch_way = victim;
    if (x_hit_r) touch_way = x_hit_way_r;
    else if (x_attach_r) touch_way = x_mshr_way_r;
  end

  assign touch = x_hit_r || x_attach_r || x_alloc_r;
  assign repl_write = w_now && touch;

  // W OUTPUTS
  assign o_b_valid = w_now && (x_write || x_pass_r.kind == PASS_WRITE_ERR);
  assign o_b_id = x_pass_r.id;
  assign o_b_resp = x_write ? RESP_OKAY : RESP_SLVERR;

  assign o_mshr_alloc_valid = w_now && x_fill;
  assign o_mshr_alloc = '{
          line: x_pass_r.line,
          way: victim,
          from_wbq: x_wbq_hit_r,
          wbq: x_wbq_idx_r,
          req: request
      };
  assign o_mshr_attach_valid = w_now && x_attach_r;
  assign o_mshr_attach_idx = x_mshr_idx_r;
  assign o_mshr_attach_req = request;

  assign o_wbq_alloc_valid = w_now && evict;
  assign o_wbq_alloc_line = make_line(victim_data[TAG_W-1:0], x_set);

  assign own_select = w_now && evict;
  assign o_track_set_valid = own_select;
  assign o_track_set_bank = victim_bank;

  assign o_maint_done_valid = w_now && x_maint;
  assign o_maint_result = '{retry: x_retry_r, wrote_back: evict};

  assign o_err = '{
          valid: w_now && x_err_valid_r,
          kind: x_err_ue_r ? ERR_TAG_UE : ERR_TAG_CE,
          line: make_line('0, x_set),
          way: x_err_way_r
      };

  // BUSY SLOTS
  assign o_busy_valid = {x_valid_r, t1_valid_r};
  assign o_busy_set = {x_set, t1_set};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_issue_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_valid |-> o_slot_free);

  a_issue_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_accept |-> !odd_r);

  a_issue_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_accept |-> init_done_r);

  a_two_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pass_accept |-> !t1_valid_r) and (t1_valid_r |-> !x_valid_r || w_now));

  a_row_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_read |-> !tag_write && !repl_write);

  a_row_write_odd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_write || repl_write |-> odd_r);

  a_alloc_or_attach :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_mshr_alloc_valid && o_mshr_attach_valid));

  a_op_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_op_valid[1] |-> o_op_valid[0]);

  a_set_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_now && (x_alloc_r || x_maint) |-> victim_valid);

  a_maint_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_now && x_maint |-> victim == x_pass_r.way);

  a_moved_victim_evicts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    x_valid_r && victim_next != victim |-> !w_now ##1 w_now && x_alloc_r && evict);

  a_single_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) t1_rows |-> $onehot0(tag_match));

  a_lookup_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) t1_rows |-> !$isunknown(
      {i_mshr_cam_hit, i_wbq_cam_hit, i_mshr_resv_mask}
  ));

  a_pin_needs_miss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wbq_pin_valid |-> !i_mshr_cam_hit && !t1_hit);
`endif

endmodule
