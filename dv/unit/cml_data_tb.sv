// Unit testbench of the data array against a line model with its own SECDED code.
module cml_data_tb;
  import cml_pkg::*;

  localparam int unsigned CODE_W = WORD_W + WORD_CHECK_W;
  localparam int unsigned HAMMING_W = WORD_CHECK_W - 1;
  localparam int unsigned POOL = 24;  // lines the traffic works on
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned DRAIN_LIMIT = 3000;
  localparam int unsigned QUIET_CYCLES = 16;
  localparam int unsigned FILL_STALL_LIMIT = 16;
  localparam int unsigned LATENCY_LIMIT = 5;  // push to first R beat of an idle read hit

  // CLOCK, RESET, WATCHDOG
  logic clk = 1'b0;
  logic rst_n;
  int   cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog expired");
  end

  task automatic fail(input string reason);
    $display("FAIL cml_data_tb: %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endtask

  // DUT
  logic       [            1:0] pipe_op_valid;
  data_op_t   [            1:0] pipe_op;
  logic                         mshr_op_valid;
  data_op_t                     mshr_op;
  logic       [        OPQ_W:0] opq_free;
  logic                         fill_valid;
  fill_beat_t                   fill;
  logic                         fill_ready;
  logic                         fill_early_taken;
  logic                         early_commit_valid;
  mshr_idx_t                    early_commit_idx;
  logic                         vop_retire_valid;
  mshr_idx_t                    vop_retire_idx;
  wdb_idx_t                     wdb_rd_idx;
  logic       [LINE_DATA_W-1:0] wdb_rd_data;
  logic       [ LINE_BYTES-1:0] wdb_rd_mask;
  logic                         wdb_release_valid;
  wdb_idx_t                     wdb_release_idx;
  logic                         evict_valid;
  wbq_idx_t                     evict_idx;
  logic                         evict_beat;
  logic       [ BEAT_ECC_W-1:0] evict_data;
  logic                         rvalid;
  logic                         rready;
  axi_id_t                      rid;
  logic       [ AXI_DATA_W-1:0] rdata;
  logic       [            1:0] rresp;
  logic                         rlast;
  err_event_t                   err;

  cml_data u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_pipe_op_valid     (pipe_op_valid),
      .i_pipe_op           (pipe_op),
      .i_mshr_op_valid     (mshr_op_valid),
      .i_mshr_op           (mshr_op),
      .o_opq_free          (opq_free),
      .i_fill_valid        (fill_valid),
      .i_fill              (fill),
      .o_fill_ready        (fill_ready),
      .o_fill_early_taken  (fill_early_taken),
      .i_early_commit_valid(early_commit_valid),
      .i_early_commit_idx  (early_commit_idx),
      .o_vop_retire_valid  (vop_retire_valid),
      .o_vop_retire_idx    (vop_retire_idx),
      .o_wdb_rd_idx        (wdb_rd_idx),
      .i_wdb_rd_data       (wdb_rd_data),
      .i_wdb_rd_mask       (wdb_rd_mask),
      .o_wdb_release_valid (wdb_release_valid),
      .o_wdb_release_idx   (wdb_release_idx),
      .o_evict_valid       (evict_valid),
      .o_evict_idx         (evict_idx),
      .o_evict_beat        (evict_beat),
      .o_evict_data        (evict_data),
      .o_s_rvalid          (rvalid),
      .i_s_rready          (rready),
      .o_s_rid             (rid),
      .o_s_rdata           (rdata),
      .o_s_rresp           (rresp),
      .o_s_rlast           (rlast),
      .o_err               (err)
  );

  // WRITE DATA BUFFER MODEL
  logic [LINE_DATA_W-1:0] wdb_data[WDB_ENTRIES];
  logic [ LINE_BYTES-1:0] wdb_mask[WDB_ENTRIES];
  bit                     wdb_busy[WDB_ENTRIES];

  assign wdb_rd_data = wdb_data[wdb_rd_idx];
  assign wdb_rd_mask = wdb_mask[wdb_rd_idx];

  // SECDED REFERENCE
  // Written from the code definition: data bits fill the codeword positions that are not powers
  // of two, check bit j covers the positions with bit j set, and the top bit is overall parity.
  function automatic logic [WORD_CHECK_W-1:0] ref_check(input logic [WORD_W-1:0] data);
    logic        [        127:0] codeword;
    logic        [HAMMING_W-1:0] hamming;
    int unsigned                 next_bit;
    codeword = '0;
    next_bit = 0;
    for (int unsigned position = 1; next_bit < WORD_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        codeword[position] = data[next_bit];
        next_bit++;
      end
    end
    for (int unsigned j = 0; j < HAMMING_W; j++) begin
      hamming[j] = 1'b0;
      for (int unsigned position = 1; position < 128; position++) begin
        if (((position >> j) & 1) != 0) hamming[j] ^= codeword[position];
      end
    end
    return {(^data) ^ (^hamming), hamming};
  endfunction

  function automatic logic [CODE_W-1:0] ref_encode(input logic [WORD_W-1:0] data, input bit poison);
    logic [WORD_CHECK_W-1:0] check;
    check = ref_check(data);
    if (poison) check ^= POISON_FLIP;
    return {check, data};
  endfunction

  // Returns the corrected data; ce and ue tell the outcome.
  function automatic logic [WORD_W-1:0] ref_decode(input logic [CODE_W-1:0] code, output bit ce,
                                                   output bit ue);
    logic        [      WORD_W-1:0] data;
    logic        [WORD_CHECK_W-1:0] check;
    logic        [   HAMMING_W-1:0] syndrome;
    bit                             odd;
    int unsigned                    next_bit;
    data     = code[WORD_W-1:0];
    check    = code[CODE_W-1:WORD_W];
    syndrome = check[HAMMING_W-1:0] ^ ref_check(data) [HAMMING_W-1:0];
    odd      = ^code;
    ce       = 0;
    ue       = 0;
    if (odd && syndrome <= HAMMING_W'(WORD_W + HAMMING_W)) begin
      ce       = 1;
      next_bit = 0;
      for (int unsigned position = 1; next_bit < WORD_W; position++) begin
        if ((position & (position - 1)) != 0) begin
          if (position == int'(syndrome)) data[next_bit] = !data[next_bit];
          next_bit++;
        end
      end
    end else if (odd || syndrome != '0) begin
      ue = 1;
    end
    return data;
  endfunction

  // LINE MODEL
  // Every line keeps its exact stored codewords, so raw victim beats can be predicted too.
  set_t pool_set[POOL];
  way_t pool_way[POOL];
  logic [CODE_W-1:0] model_code[POOL][BEATS][WORDS_PER_BEAT];
  bit pool_valid[POOL];
  bit pool_alloc[POOL];  // between its victim op and its last fill beat
  int pool_busy[POOL];  // ops pushed and not yet seen to finish
  int pool_quiet[POOL];  // earliest cycle for error injection
  bit [BEATS-1:0] pool_filled[POOL];
  bit mshr_busy[MSHRS];
  int alloc_line[MSHRS];  // line of each allocation until its retire

  typedef struct {
    axi_id_t                   id;
    logic [BEAT_W-1:0]         data;
    logic [WORDS_PER_BEAT-1:0] skip;  // uncorrectable words, data not compared
    logic [1:0]                resp;
    logic                      last;
    int                        pool;
  } r_beat_t;

  typedef struct {
    wbq_idx_t              idx;
    logic                  beat;
    logic [BEAT_ECC_W-1:0] data;
    int                    pool;
  } evict_beat_t;

  typedef struct {
    mshr_idx_t mshr;
    int        pool;
  } retire_t;

  typedef struct {
    wdb_idx_t idx;
    int       pool;
    bit       rmw;
  } release_t;

  typedef struct {
    err_kind_e kind;
    set_t      set;
    way_t      way;
  } err_t;

  typedef struct {
    int                pool;
    int                mshr;
    logic              beat;
    logic [BEAT_W-1:0] data;
    beat_poison_t      poison;
    int                due;
  } fill_t;

  // Early reads. Their IDs have the top bit set and array reads never do, so the checker tells
  // the two R sources apart by ID.
  typedef struct {
    axi_id_t           id;
    logic              first_beat;
    logic              two_beats;
    logic [BEAT_W-1:0] data[BEATS];
    logic [1:0]        resp[BEATS];
    int                array_before;  // array bursts started before the commit
  } early_t;

  bit early_want[MSHRS];  // allocation carries an early read
  axi_id_t early_id[MSHRS];
  logic early_first[MSHRS];
  logic early_two[MSHRS];
  bit [BEATS-1:0] early_have[MSHRS];  // beats placed in the data unit
  bit [BEATS-1:0] early_fill[MSHRS];  // fill beats taken
  int early_commit_due[MSHRS];
  logic [BEAT_W-1:0] early_data[MSHRS][BEATS];
  logic [1:0] early_resp[MSHRS][BEATS];
  early_t expect_early[$];
  int early_rate = 0;  // percent of allocations with an early read
  int commit_delay_max = 6;
  int array_started = 0;
  int array_done = 0;
  int r_source = 0;  // 0 between bursts, 1 array burst, 2 early burst
  int early_bursts = 0;
  int early_refused = 0;
  int early_waits = 0;
  int early_slverr = 0;
  int early_wrap = 0;
  int early_stalled = 0;  // early bursts with RREADY low inside
  int early_interleaved = 0;  // another line's fill beat between the two beats
  int last_fill_mshr = -1;

  r_beat_t expect_r[$];
  evict_beat_t expect_evict[$];
  retire_t expect_retire[$];
  release_t expect_release[$];
  err_t expect_err[$];
  fill_t fill_todo[$];

  // Counters
  int r_beats_seen = 0;
  int evict_beats_seen = 0;
  int retires_seen = 0;
  int releases_seen = 0;
  int fills_done = 0;
  int ce_seen = 0;
  int ue_seen = 0;
  int injected = 0;
  int first_rvalid_cycle = -1;
  bit measure_r = 0;
  int r_busy_beats = 0;
  int r_busy_first = -1;
  int r_busy_last = 0;
  int ops_pushed[6];

  function automatic logic [BEAT_ECC_W-1:0] model_beat(input int pool, input int beat);
    logic [BEAT_ECC_W-1:0] value;
    for (int w = 0; w < WORDS_PER_BEAT; w++) value[w*CODE_W+:CODE_W] = model_code[pool][beat][w];
    return value;
  endfunction

  function automatic void expect_beat_events(input int pool, input bit [WORDS_PER_BEAT-1:0] ce,
                                             input bit [WORDS_PER_BEAT-1:0] ue);
    if (ue != 0) expect_err.push_back('{ERR_DATA_UE, pool_set[pool], pool_way[pool]});
    else if (ce != 0) expect_err.push_back('{ERR_DATA_CE, pool_set[pool], pool_way[pool]});
  endfunction

  // OP MODEL
  typedef struct {
    op_kind_e               kind;
    int                     pool;
    logic                   first_beat;
    logic                   two_beats;
    logic [LEN_W-1:0]       len;
    axi_id_t                id;
    bit                     has_mshr;
    mshr_idx_t              mshr;
    wbq_idx_t               wbq;
    logic [LINE_DATA_W-1:0] wdata;
    logic [LINE_BYTES-1:0]  wmask;
  } tb_op_t;

  function automatic tb_op_t empty_op();
    tb_op_t op;
    op.kind       = OP_FENCE;
    op.pool       = 0;
    op.first_beat = 1'b0;
    op.two_beats  = 1'b0;
    op.len        = '0;
    op.id         = '0;
    op.has_mshr   = 0;
    op.mshr       = '0;
    op.wbq        = '0;
    op.wdata      = '0;
    op.wmask      = '1;
    return op;
  endfunction

  // Applies an op to the model in queue order and returns what the DUT is given.
  function automatic data_op_t model_op(input tb_op_t op, input wdb_idx_t wdb);
    data_op_t hw;
    op.id[ID_W-1] = 1'b0;
    hw = '0;
    hw.kind = op.kind;
    hw.id = op.id;
    hw.burst.first_beat = op.first_beat;
    hw.burst.two_beats = op.two_beats;
    hw.burst.len = op.len;
    hw.wdb = wdb;
    hw.wbq = op.wbq;
    hw.has_mshr = op.has_mshr;
    hw.mshr = op.mshr;
    if (op.kind == OP_READ_ERR) begin
      hw.set = set_t'($urandom);
      hw.way = way_t'($urandom);
    end else begin
      hw.set = pool_set[op.pool];
      hw.way = pool_way[op.pool];
      pool_busy[op.pool]++;
    end
    ops_pushed[op.kind]++;
    case (op.kind)
      OP_READ: begin
        for (int order = 0; order < (op.two_beats ? 2 : 1); order++) begin
          int                           beat;
          r_beat_t                      item;
          bit      [WORDS_PER_BEAT-1:0] ce;
          bit      [WORDS_PER_BEAT-1:0] ue;
          beat = int'(op.first_beat) ^ order;
          for (int w = 0; w < WORDS_PER_BEAT; w++) begin
            bit word_ce;
            bit word_ue;
            item.data[w*WORD_W+:WORD_W] =
                ref_decode(model_code[op.pool][beat][w], word_ce, word_ue);
            ce[w] = word_ce;
            ue[w] = word_ue;
          end
          item.id   = op.id;
          item.skip = ue;
          item.resp = (ue != 0) ? RESP_SLVERR : RESP_OKAY;
          item.last = (order == (op.two_beats ? 1 : 0));
          item.pool = (item.last) ? op.pool : -1;
          expect_r.push_back(item);
          expect_beat_events(op.pool, ce, ue);
        end
      end
      OP_READ_ERR: begin
        for (int order = 0; order <= int'(op.len); order++) begin
          r_beat_t item;
          item.id   = op.id;
          item.data = '0;
          item.skip = '0;
          item.resp = RESP_SLVERR;
          item.last = (order == int'(op.len));
          item.pool = -1;
          expect_r.push_back(item);
        end
      end
      OP_WRITE: begin
        for (int beat = 0; beat < BEATS; beat++) begin
          for (int w = 0; w < WORDS_PER_BEAT; w++) begin
            model_code[op.pool][beat][w] =
                ref_encode(op.wdata[(beat*WORDS_PER_BEAT+w)*WORD_W+:WORD_W], 0);
          end
        end
        pool_valid[op.pool] = 1;
        expect_release.push_back('{wdb, op.pool, 0});
      end
      OP_RMW: begin
        for (int beat = 0; beat < BEATS; beat++) begin
          bit [WORDS_PER_BEAT-1:0] ce;
          bit [WORDS_PER_BEAT-1:0] ue;
          for (int w = 0; w < WORDS_PER_BEAT; w++) begin
            logic [WORD_W-1:0] old;
            logic [WORD_W-1:0] merged;
            logic [       7:0] byte_mask;
            bit                word_ce;
            bit                word_ue;
            int                word;
            word      = beat * WORDS_PER_BEAT + w;
            old       = ref_decode(model_code[op.pool][beat][w], word_ce, word_ue);
            byte_mask = op.wmask[word*8+:8];
            for (int y = 0; y < 8; y++) begin
              merged[y*8+:8] = byte_mask[y] ? op.wdata[word*WORD_W+y*8+:8] : old[y*8+:8];
            end
            model_code[op.pool][beat][w] = ref_encode(merged, word_ue && (byte_mask != 8'hff));
            ce[w] = word_ce;
            ue[w] = word_ue;
          end
          expect_beat_events(op.pool, ce, ue);
        end
        expect_release.push_back('{wdb, op.pool, 1});
      end
      OP_VICTIM: begin
        for (int beat = 0; beat < BEATS; beat++) begin
          expect_evict.push_back('{op.wbq, 1'(beat), model_beat(op.pool, beat),
                                 (beat == 1) ? op.pool : -1});
        end
        if (op.has_mshr) begin
          expect_retire.push_back('{op.mshr, -1});
          pool_alloc[op.pool] = 1;
          alloc_line[op.mshr] = op.pool;
        end
      end
      OP_FENCE: begin
        expect_retire.push_back('{op.mshr, op.pool});
        pool_alloc[op.pool] = 1;
        alloc_line[op.mshr] = op.pool;
      end
      default: ;
    endcase
    return hw;
  endfunction

  // PUSH DRIVER
  // Inputs change on the falling edge, so a push sees the free count of its own cycle.
  tb_op_t directed                                                               [$];
  int     push_rate = 0;  // percent of cycles with pushes from the random source
  bit     greedy = 0;  // fill every free slot
  int     mix_read = 40;
  int     mix_write = 15;
  int     mix_rmw = 15;
  int     mix_victim = 10;
  int     mix_alloc = 12;
  int     mix_err = 8;
  int     rready_mode = 0;  // 0 high, 1 random, 2 long stalls, 3 low
  int     fill_delay_max = 6;
  int     held_fill_pool = -1;  // beat 1 of this line waits until released
  int     inject_rate = 0;  // per mille of cycles
  int     last_push_cycle = 0;
  int     recent_fill = -1;
  int     fill_stall = 0;  // cycles the current fill beat has been refused
  int     fill_stall_max = 0;
  int     pushed_total = 0;

  // A third of the picks go to the line filled last, so ops often follow a fill closely.
  function automatic int pick_line(input bit need_valid);
    int tries;
    if (recent_fill >= 0 && $urandom_range(2) == 0 && !pool_alloc[recent_fill]) return recent_fill;
    for (tries = 0; tries < 64; tries++) begin
      int pool;
      pool = $urandom_range(POOL - 1);
      if (!pool_alloc[pool] && (pool_valid[pool] || !need_valid)) return pool;
    end
    return -1;
  endfunction

  // Tracker numbers rotate, so allocations built back to back get different ones.
  int mshr_rotor = 0;

  function automatic int free_mshr();
    for (int i = 0; i < MSHRS; i++) begin
      mshr_rotor = (mshr_rotor + 1) % MSHRS;
      if (!mshr_busy[mshr_rotor]) return mshr_rotor;
    end
    return -1;
  endfunction

  function automatic int free_wdb();
    for (int i = 0; i < WDB_ENTRIES; i++) if (!wdb_busy[i]) return i;
    return -1;
  endfunction

  function automatic logic [LINE_BYTES-1:0] random_mask();
    logic [LINE_BYTES-1:0] mask;
    for (int w = 0; w < BEATS * WORDS_PER_BEAT; w++) begin
      case ($urandom_range(
          3
      ))
        0: mask[w*8+:8] = 8'h00;
        1: mask[w*8+:8] = 8'hff;
        default: mask[w*8+:8] = 8'($urandom);
      endcase
    end
    return mask;
  endfunction

  function automatic logic [LINE_DATA_W-1:0] random_line();
    logic [LINE_DATA_W-1:0] value;
    for (int i = 0; i < LINE_DATA_W / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  // Builds a random op that follows the rules of the pipeline and the trackers.
  function automatic bit random_op(output tb_op_t op);
    int pick;
    int total;
    op = empty_op();
    op.id = axi_id_t'($urandom);
    op.wbq = wbq_idx_t'($urandom);
    op.wdata = random_line();
    op.wmask = '1;
    total = mix_read + mix_write + mix_rmw + mix_victim + mix_alloc + mix_err;
    pick = $urandom_range(total - 1);
    if (pick < mix_read) begin
      op.kind = OP_READ;
      op.pool = pick_line(1);
      op.two_beats = ($urandom_range(4) != 0);
      op.first_beat = 1'($urandom);
      op.len = LEN_W'(op.two_beats);
    end else if (pick < mix_read + mix_write) begin
      op.kind = OP_WRITE;
      op.pool = pick_line(0);
    end else if (pick < mix_read + mix_write + mix_rmw) begin
      op.kind  = OP_RMW;
      op.pool  = pick_line(1);
      op.wmask = random_mask();
    end else if (pick < mix_read + mix_write + mix_rmw + mix_victim) begin
      op.kind = OP_VICTIM;
      op.pool = pick_line(1);
    end else if (pick < total - mix_err) begin
      int mshr;
      mshr = free_mshr();
      if (mshr < 0) return 0;
      op.has_mshr = 1;
      op.mshr = mshr_idx_t'(mshr);
      op.pool = pick_line(0);
      if (op.pool >= 0 && pool_valid[op.pool] && $urandom_range(1) == 1) op.kind = OP_VICTIM;
      else op.kind = OP_FENCE;
    end else begin
      op.kind = OP_READ_ERR;
      op.pool = 0;
      op.len = ($urandom_range(7) == 0) ? LEN_W'($urandom_range(20)) : LEN_W'($urandom_range(1));
      op.two_beats = (op.len == 1);
    end
    return op.pool >= 0;
  endfunction

  // Takes the resources an op needs; returns 0 if it must wait.
  function automatic bit claim(input tb_op_t op, output wdb_idx_t wdb);
    int entry;
    wdb = '0;
    if (op.kind != OP_READ_ERR && pool_alloc[op.pool]) return 0;
    if ((op.kind == OP_READ || op.kind == OP_RMW) && !pool_valid[op.pool]) return 0;
    if (op.kind == OP_VICTIM && !pool_valid[op.pool]) return 0;
    if (op.has_mshr && mshr_busy[op.mshr]) return 0;
    if (op.kind == OP_WRITE || op.kind == OP_RMW) begin
      entry = free_wdb();
      if (entry < 0) return 0;
      wdb = wdb_idx_t'(entry);
      wdb_busy[entry] = 1;
      wdb_data[entry] = op.wdata;
      wdb_mask[entry] = op.wmask;
    end
    if (op.has_mshr) begin
      mshr_busy[op.mshr]        = 1;
      early_want[op.mshr]       = ($urandom_range(99) < early_rate);
      early_id[op.mshr]         = axi_id_t'($urandom) | 8'h80;
      early_first[op.mshr]      = 1'($urandom);
      early_two[op.mshr]        = ($urandom_range(3) != 0);
      early_have[op.mshr]       = '0;
      early_fill[op.mshr]       = '0;
      early_commit_due[op.mshr] = -1;
    end
    return 1;
  endfunction

  always @(negedge clk) begin
    pipe_op_valid <= '0;
    mshr_op_valid <= 1'b0;
    if (rst_n) begin
      int       budget;
      int       count;
      data_op_t ops    [3];
      budget = int'(opq_free);
      count  = 0;
      while (count < 3 && count < budget && directed.size() != 0) begin
        wdb_idx_t wdb;
        if (!claim(directed[0], wdb)) break;
        ops[count] = model_op(directed.pop_front(), wdb);
        count++;
      end
      if (directed.size() == 0 && push_rate > 0 && $urandom_range(99) < push_rate) begin
        int want;
        want = greedy ? 3 : $urandom_range(1, 3);
        while (count < want && count < budget) begin
          tb_op_t   op;
          wdb_idx_t wdb;
          if (!random_op(op)) break;
          if (!claim(op, wdb)) break;
          ops[count] = model_op(op, wdb);
          count++;
        end
      end

      // Ports fill in queue order: pipe op 0, pipe op 1, MSHR op. A lone op may use any port.
      if (count == 1 && $urandom_range(1) == 1) begin
        mshr_op_valid <= 1'b1;
        mshr_op       <= ops[0];
      end else begin
        for (int i = 0; i < count; i++) begin
          if (i < 2) begin
            pipe_op_valid[i] <= 1'b1;
            pipe_op[i]       <= ops[i];
          end else begin
            mshr_op_valid <= 1'b1;
            mshr_op       <= ops[i];
          end
        end
      end
      if (count != 0) last_push_cycle = cycle;
      pushed_total += count;

      // R backpressure
      case (rready_mode)
        0: rready <= 1'b1;
        1: rready <= ($urandom_range(1) == 1);
        2: rready <= ($urandom_range(15) != 0) ? rready : !rready;
        default: rready <= 1'b0;
      endcase

      if (inject_rate > 0 && $urandom_range(999) < inject_rate) inject_random();
    end
  end

  // FILL DRIVER
  // Fill beats of different lines interleave, and the two beats of a line come in either order.
  always @(negedge clk) begin
    if (rst_n) begin
      if (!fill_valid || fill_ready_seen) begin
        int ready_items[$];
        fill_valid <= 1'b0;
        ready_items = fill_todo.find_index(item)
            with (item.due <= cycle && !(item.pool == held_fill_pool && item.beat == 1'b1));
        if (ready_items.size() != 0) begin
          int    pick;
          fill_t item;
          pick = ready_items[$urandom_range(ready_items.size()-1)];
          item = fill_todo[pick];
          fill_todo.delete(pick);
          fill_valid <= 1'b1;
          fill.set <= pool_set[item.pool];
          fill.way <= pool_way[item.pool];
          fill.beat <= item.beat;
          fill.data <= item.data;
          fill.poison <= item.poison;
          fill_pool <= item.pool;
          fill_mshr <= item.mshr;
          fill.early.valid <= early_want[item.mshr] &&
              (item.beat == early_first[item.mshr] || early_two[item.mshr]);
          fill.early.mshr <= mshr_idx_t'(item.mshr);
          fill.early.id <= early_id[item.mshr];
          fill.early.first_beat <= early_first[item.mshr];
          fill.early.two_beats <= early_two[item.mshr];
        end
      end
    end else begin
      fill_valid <= 1'b0;
    end
  end

  int fill_pool;
  int fill_mshr;
  bit fill_ready_seen;

  // EARLY COMMIT DRIVER
  always @(negedge clk) begin
    early_commit_valid <= 1'b0;
    if (rst_n) begin
      for (int m = 0; m < MSHRS; m++) begin
        if (early_want[m] && early_commit_due[m] >= 0 && early_commit_due[m] <= cycle) begin
          early_commit_valid <= 1'b1;
          early_commit_idx   <= mshr_idx_t'(m);
          early_commit_due[m] = -1;
          break;
        end
      end
    end
  end

  // An early read that starts at beat 1 gets that beat first, as from a WRAP burst.
  function automatic void schedule_fill(input int pool, input int mshr);
    int first;
    first = (pool == held_fill_pool) ? 0 : $urandom_range(1);
    if (early_want[mshr] && early_first[mshr] && pool != held_fill_pool) first = 1;
    for (int order = 0; order < 2; order++) begin
      fill_t item;
      item.pool = pool;
      item.mshr = mshr;
      item.beat = 1'(first ^ order);
      for (int i = 0; i < BEAT_W / 32; i++) item.data[i*32+:32] = $urandom;
      item.poison = ($urandom_range(9) == 0) ? beat_poison_t'($urandom) : '0;
      item.due = cycle + $urandom_range(fill_delay_max);
      fill_todo.push_back(item);
    end
  endfunction

  // ERROR INJECTION
  // Bits are flipped only in a line that no op or fill is using.
  task automatic flip_stored(input int pool, input int beat, input int word, input int bit_index);
    logic [DATA_ADDR_W-1:0] addr;
    int                     position;
    addr = {pool_set[pool], pool_way[pool]};
    position = word * CODE_W + bit_index;
    if (beat == 0) begin
      u_dut.g_bank[0].u_sram.g_flops.memory[addr][position] =
        !u_dut.g_bank[0].u_sram.g_flops.memory[addr][position];
    end else begin
      u_dut.g_bank[1].u_sram.g_flops.memory[addr][position] =
        !u_dut.g_bank[1].u_sram.g_flops.memory[addr][position];
    end
    model_code[pool][beat][word][bit_index] = !model_code[pool][beat][word][bit_index];
  endtask

  function automatic bit line_quiet(input int pool);
    return pool_valid[pool] && !pool_alloc[pool] && pool_busy[pool] == 0
        && cycle >= pool_quiet[pool];
  endfunction

  // Flips one bit (correctable) or two (uncorrectable) in a word that decodes clean.
  task automatic inject(input int pool, input int beat, input int word, input bit double);
    bit ce;
    bit ue;
    int first;
    int second;
    void'(ref_decode(model_code[pool][beat][word], ce, ue));
    if (ce || ue) return;
    first = $urandom_range(CODE_W - 1);
    flip_stored(pool, beat, word, first);
    if (double) begin
      second = (first + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
      flip_stored(pool, beat, word, second);
    end
    injected++;
  endtask

  task automatic inject_random();
    int pool;
    pool = $urandom_range(POOL - 1);
    if (line_quiet(pool)) begin
      inject(pool, $urandom_range(1), $urandom_range(WORDS_PER_BEAT - 1), $urandom_range(3) == 0);
    end
  endtask

  // MONITOR
  always @(posedge clk) begin
    fill_ready_seen <= fill_valid && fill_ready;
    if (rst_n) begin
      if (rvalid && first_rvalid_cycle < 0) first_rvalid_cycle = cycle;
      if (measure_r && rvalid && rready) begin
        if (r_busy_first < 0) r_busy_first = cycle;
        r_busy_last = cycle;
        r_busy_beats++;
      end

      // Early commits take their place in the R order before an array burst of the same cycle
      if (early_commit_valid) begin
        int m;
        m = int'(early_commit_idx);
        if (!early_want[m] || early_have[m] == '0) fail("early commit of a tracker with no burst");
        else begin
          early_t item;
          item.id           = early_id[m];
          item.first_beat   = early_first[m];
          item.two_beats    = early_two[m];
          item.data         = early_data[m];
          item.resp         = early_resp[m];
          item.array_before = array_started;
          expect_early.push_back(item);
          if (early_first[m]) early_wrap++;
        end
        early_want[m] = 0;
        mshr_busy[m]  = 0;
      end
      if (u_dut.array_burst) array_started++;
      if (u_dut.early_wait) early_waits++;

      // Early bursts
      if (rvalid && r_source == 0 && rid[ID_W-1]) r_source = 2;
      if (rvalid && r_source == 0 && !rid[ID_W-1]) begin
        r_source = 1;
        if (expect_early.size() != 0 && expect_early[0].array_before == array_done) begin
          fail("array burst overtook an early burst committed before it started");
        end
      end
      if (rvalid && !rready && r_source == 2) early_stalled++;
      if (rvalid && rready && r_source == 2) begin
        early_t want;
        int     order;
        int     beat;
        if (expect_early.size() == 0)
          fail($sformatf("early R beat id %0h with none expected", rid));
        want  = expect_early[0];
        order = (rlast && want.two_beats) ? 1 : 0;
        beat  = int'(want.first_beat) ^ order;
        if (want.array_before != array_done) begin
          fail($sformatf(
               "early burst id %0h after %0d array bursts, committed after %0d",
               rid,
               array_done,
               want.array_before
               ));
        end
        if (rid != want.id || rresp != want.resp[beat] || rlast != (order == int'(want.two_beats))) begin
          fail($sformatf(
               "early R beat id %0h resp %0d last %0d, expected id %0h resp %0d",
               rid,
               rresp,
               rlast,
               want.id,
               want.resp[beat]
               ));
        end
        if (rresp == RESP_OKAY && rdata !== want.data[beat]) fail("early R data");
        if (rresp != RESP_OKAY) early_slverr++;
        if (rlast) begin
          void'(expect_early.pop_front());
          early_bursts++;
          r_source = 0;
        end
        r_beats_seen++;
      end

      // R beats
      if (rvalid && rready && r_source == 1) begin
        r_beat_t want;
        if (rlast) begin
          r_source = 0;
          array_done++;
        end
        if (expect_r.size() == 0) fail("R beat with none expected");
        want = expect_r.pop_front();
        if (rid != want.id || rresp != want.resp || rlast != want.last) begin
          fail($sformatf(
               "R beat id %0h resp %0d last %0d, expected id %0h resp %0d last %0d",
               rid,
               rresp,
               rlast,
               want.id,
               want.resp,
               want.last
               ));
        end
        for (int w = 0; w < WORDS_PER_BEAT; w++) begin
          if (!want.skip[w] && rdata[w*WORD_W+:WORD_W] !== want.data[w*WORD_W+:WORD_W]) begin
            fail($sformatf(
                 "R data word %0d is %h, expected %h",
                 w,
                 rdata[w*WORD_W+:WORD_W],
                 want.data[w*WORD_W+:WORD_W]
                 ));
          end
        end
        if (want.pool >= 0) finish_op(want.pool, 0);
        r_beats_seen++;
      end

      // Victim beats
      if (evict_valid) begin
        evict_beat_t want;
        if (expect_evict.size() == 0) fail("evict beat with none expected");
        want = expect_evict.pop_front();
        if (evict_idx != want.idx || evict_beat != want.beat || evict_data !== want.data) begin
          fail($sformatf("evict beat %0d of entry %0d differs from the model", evict_beat, evict_idx
               ));
        end
        if (want.pool >= 0) finish_op(want.pool, 0);
        evict_beats_seen++;
      end

      // Victim op retire
      if (vop_retire_valid) begin
        retire_t want;
        if (expect_retire.size() == 0) fail("retire with none expected");
        want = expect_retire.pop_front();
        if (vop_retire_idx != want.mshr) begin
          fail($sformatf("retire of tracker %0d, expected %0d", vop_retire_idx, want.mshr));
        end
        if (want.pool >= 0) finish_op(want.pool, 0);
        schedule_fill(alloc_line[want.mshr], want.mshr);
        retires_seen++;
      end

      // WDB release
      // A write releases its entry at once and a read-modify-write only after its merge, so a
      // write may overtake an older read-modify-write. Every other pair keeps queue order.
      if (wdb_release_valid) begin
        release_t want;
        int       position;
        position = -1;
        foreach (expect_release[i]) begin
          if (position < 0 && expect_release[i].idx == wdb_release_idx) position = i;
        end
        if (position < 0) fail($sformatf("WDB release of %0d with none expected", wdb_release_idx));
        want = expect_release[position];
        for (int i = 0; i < position; i++) begin
          if (want.rmw || !expect_release[i].rmw) begin
            fail($sformatf(
                 "WDB release of %0d overtakes the release of %0d",
                 wdb_release_idx,
                 expect_release[i].idx
                 ));
          end
        end
        expect_release.delete(position);
        wdb_busy[want.idx] = 0;
        finish_op(want.pool, want.rmw ? 4 : 0);
        releases_seen++;
      end

      // Fill beats taken
      if (fill_valid && fill_ready && fill.early.valid) begin
        int m;
        m = fill_mshr;
        if (fill_early_taken) begin
          if (early_have[m] != '0 && last_fill_mshr != m) early_interleaved++;
          early_have[m][fill.beat] = 1;
          early_data[m][fill.beat] = fill.data;
          early_resp[m][fill.beat] = (fill.poison != '0) ? RESP_SLVERR : RESP_OKAY;
        end else begin
          if (early_have[m] != '0) fail("second beat of an early read refused");
          early_want[m] = 0;
          early_refused++;
        end
      end
      // The tracker number is reused only after its fill, or after its early commit
      if (fill_valid && fill_ready) begin
        last_fill_mshr = fill_mshr;
        early_fill[fill_mshr][fill.beat] = 1;
        if (early_fill[fill_mshr] == 2'b11) begin
          if (early_want[fill_mshr]) begin
            early_commit_due[fill_mshr] = cycle + $urandom_range(commit_delay_max);
          end else mshr_busy[fill_mshr] = 0;
        end
      end
      if (fill_valid && fill_ready) begin
        for (int w = 0; w < WORDS_PER_BEAT; w++) begin
          model_code[fill_pool][fill.beat][w] =
              ref_encode(fill.data[w*WORD_W+:WORD_W], fill.poison[w]);
        end
        pool_filled[fill_pool][fill.beat] = 1;
        if (pool_filled[fill_pool] == 2'b11) begin
          pool_filled[fill_pool] = 0;
          pool_alloc[fill_pool]  = 0;
          pool_valid[fill_pool]  = 1;
          pool_quiet[fill_pool]  = cycle + QUIET_CYCLES;
          recent_fill            = fill_pool;
        end
        fills_done++;
      end

      // A fill beat may wait for a bank only a few cycles
      if (fill_valid && !fill_ready && !u_dut.early_wait) begin
        fill_stall++;
        if (fill_stall > fill_stall_max) fill_stall_max = fill_stall;
        if (fill_stall > FILL_STALL_LIMIT) fail("fill beats starved by ops");
      end else begin
        fill_stall = 0;
      end

      // Error events
      if (err.valid) begin
        err_t want;
        if (expect_err.size() == 0)
          fail($sformatf("error event %s with none expected", err.kind.name()));
        want = expect_err.pop_front();
        if (err.kind != want.kind || line_set(err.line) != want.set || err.way != want.way) begin
          fail($sformatf(
               "error event %s set %0d way %0d, expected %s set %0d way %0d",
               err.kind.name(),
               line_set(
                   err.line
               ),
               err.way,
               want.kind.name(),
               want.set,
               want.way
               ));
        end
        if (err.kind == ERR_DATA_CE) ce_seen++;
        else ue_seen++;
      end

      // The free count can never exceed the depth
      if (opq_free > (OPQ_W + 1)'(OPQ_DEPTH)) fail("op queue free count above its depth");
    end
  end

  function automatic void finish_op(input int pool, input int extra);
    pool_busy[pool]--;
    if (cycle + QUIET_CYCLES + extra > pool_quiet[pool]) pool_quiet[pool] = cycle + QUIET_CYCLES;
  endfunction

  // SEQUENCING HELPERS
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit idle();
    foreach (early_want[m]) if (early_want[m]) return 0;
    return expect_r.size() == 0 && expect_evict.size() == 0 && expect_retire.size() == 0
        && expect_early.size() == 0
        && expect_release.size() == 0 && fill_todo.size() == 0 && directed.size() == 0
        && !fill_valid && expect_err.size() == 0;
  endfunction

  task automatic drain(input string phase);
    int start;
    push_rate = 0;
    rready_mode = 0;
    inject_rate = 0;
    start = cycle;
    while (!idle() || (opq_free != (OPQ_W + 1)'(OPQ_DEPTH))) begin
      @(posedge clk);
      if (cycle - start > DRAIN_LIMIT) begin
        fail($sformatf(
             "%s did not drain: %0d R, %0d evict, %0d retire, %0d release, %0d fill left",
             phase,
             expect_r.size(),
             expect_evict.size(),
             expect_retire.size(),
             expect_release.size(),
             fill_todo.size()
             ));
      end
    end
    wait_cycles(8);
    if (expect_err.size() != 0)
      fail($sformatf("%s: %0d error events missing", phase, expect_err.size()));
  endtask

  function automatic tb_op_t make_op(input op_kind_e kind, input int pool);
    tb_op_t op;
    op = empty_op();
    op.kind = kind;
    op.pool = pool;
    op.id = axi_id_t'($urandom);
    op.two_beats = 1;
    op.len = 1;
    op.wbq = wbq_idx_t'($urandom);
    op.wdata = random_line();
    op.wmask = '1;
    return op;
  endfunction

  function automatic tb_op_t make_read(input int pool, input bit first_beat, input bit two_beats);
    tb_op_t op;
    op = make_op(OP_READ, pool);
    op.first_beat = first_beat;
    op.two_beats = two_beats;
    op.len = LEN_W'(two_beats);
    return op;
  endfunction

  function automatic tb_op_t make_alloc(input op_kind_e kind, input int pool);
    tb_op_t op;
    op = make_op(kind, pool);
    op.has_mshr = 1;
    op.mshr = mshr_idx_t'(free_mshr());
    return op;
  endfunction

  task automatic reset_model();
    expect_r.delete();
    expect_evict.delete();
    expect_retire.delete();
    expect_release.delete();
    expect_err.delete();
    fill_todo.delete();
    directed.delete();
    for (int i = 0; i < POOL; i++) begin
      pool_valid[i]  = 0;
      pool_alloc[i]  = 0;
      pool_busy[i]   = 0;
      pool_quiet[i]  = 0;
      pool_filled[i] = 0;
    end
    recent_fill = -1;
    for (int i = 0; i < MSHRS; i++) begin
      mshr_busy[i]  = 0;
      early_want[i] = 0;
      early_fill[i] = '0;
    end
    expect_early.delete();
    r_source      = 0;
    array_started = 0;
    array_done    = 0;
    for (int i = 0; i < WDB_ENTRIES; i++) wdb_busy[i] = 0;
  endtask

  // Every line is written once, half by full writes and half by fills.
  task automatic init_lines();
    for (int i = 0; i < POOL; i++) begin
      if (i % 2 == 0) directed.push_back(make_op(OP_WRITE, i));
      else directed.push_back(make_alloc(OP_FENCE, i));
      if (directed.size() >= 4) wait_cycles(4);
    end
    drain("line init");
    for (int i = 0; i < POOL; i++) if (!pool_valid[i]) fail("line init left a line invalid");
  endtask

  // PHASES
  int seed;
  int latency;

  // Idle read hit: the first R beat must come within the data unit's share of the read-hit
  // budget, counted from the push.
  task automatic check_latency();
    first_rvalid_cycle = -1;
    directed.push_back(make_read(1, 0, 1));
    while (first_rvalid_cycle < 0) @(posedge clk);
    latency = first_rvalid_cycle - last_push_cycle;
    $display("idle read: first R beat %0d cycles after the push", latency);
    if (latency > LATENCY_LIMIT) begin
      fail($sformatf("idle read latency %0d cycles, limit %0d", latency, LATENCY_LIMIT));
    end
    drain("latency");
  endtask

  // Reads pushed one every two cycles with RREADY high keep R busy without a gap.
  task automatic check_r_busy();
    measure_r = 1;
    for (int i = 0; i < 32; i++) begin
      directed.push_back(make_read(i % POOL, i % 3 == 0, 1));
      wait_cycles(2);
    end
    drain("R busy");
    measure_r = 0;
    $display("R busy: %0d beats in %0d cycles", r_busy_beats, r_busy_last - r_busy_first + 1);
    if (r_busy_beats != 64) fail($sformatf("R busy test saw %0d beats, expected 64", r_busy_beats));
    if (r_busy_last - r_busy_first + 1 != r_busy_beats) begin
      fail("R channel idle between back-to-back read hits");
    end
  endtask

  // A WRAP read from beat 1 followed by INCR reads, victim reads, writes and RMWs.
  task automatic check_bank_conflicts();
    for (int i = 0; i < 12; i++) begin
      directed.push_back(make_read(i, 1, 1));
      directed.push_back(make_read(i + 1, 0, 1));
      directed.push_back(make_read(i + 2, 1, 1));
      directed.push_back(make_op(OP_VICTIM, i + 3));
      directed.push_back(make_read(i + 4, 1, 0));
      directed.push_back(make_op(OP_WRITE, i + 5));
      directed.push_back(make_read(i + 5, 1, 1));
      directed.push_back(make_op(OP_RMW, i + 6));
      directed.push_back(make_read(i + 6, 0, 1));
    end

    // Full writes, a partial write and a WRAP read of one line back to back
    for (int i = 0; i < 8; i++) begin
      tb_op_t op;
      directed.push_back(make_op(OP_WRITE, i + 7));
      directed.push_back(make_op(OP_WRITE, i + 7));
      op = make_op(OP_RMW, i + 7);
      op.wmask = random_mask();
      directed.push_back(op);
      directed.push_back(make_read(i + 7, 1, 1));
      directed.push_back(make_op(OP_WRITE, i + 8));
      directed.push_back(make_read(i + 8, 0, 1));
    end
    drain("bank conflicts");
  endtask

  // Uncorrectable words and partial writes: poison stays unless a word is fully rewritten.
  task automatic check_poison();
    tb_op_t op;
    // word 0 partly covered, word 1 fully covered, word 2 untouched, all uncorrectable
    inject(2, 0, 0, 1);
    inject(2, 0, 1, 1);
    inject(2, 0, 2, 1);
    inject(2, 1, 3, 0);
    op = make_op(OP_RMW, 2);
    op.wmask = '0;
    op.wmask[7:0] = 8'h0f;
    op.wmask[15:8] = 8'hff;
    directed.push_back(op);
    directed.push_back(make_read(2, 0, 1));
    directed.push_back(make_op(OP_VICTIM, 2));
    drain("poison");
    begin
      bit ce;
      bit ue;
      void'(ref_decode(model_code[2][0][0], ce, ue));
      if (!ue) fail("model lost the poison of a partly written word");
      void'(ref_decode(model_code[2][0][1], ce, ue));
      if (ue || ce) fail("model kept an error in a fully written word");
    end

    // a poisoned fill beat
    directed.push_back(make_alloc(OP_FENCE, 3));
    drain("poisoned fill");
    directed.push_back(make_read(3, 0, 1));
    drain("poisoned fill read");
  endtask

  // Queued reads of a way that is then reallocated must return the old line.
  task automatic check_victim_order();
    rready_mode = 3;
    fill_delay_max = 0;
    for (int i = 0; i < 4; i++) directed.push_back(make_read(4, 1'(i % 2), 1));
    directed.push_back(make_op(OP_RMW, 4));
    directed.push_back(make_alloc(OP_FENCE, 4));
    directed.push_back(make_read(5, 0, 1));
    directed.push_back(make_alloc(OP_VICTIM, 5));
    wait_cycles(30);
    rready_mode = 0;
    drain("victim order");
    // fill first, then an op right behind it
    directed.push_back(make_alloc(OP_FENCE, 6));
    while (pool_alloc[6]) @(posedge clk);
    directed.push_back(make_read(6, 1, 1));
    directed.push_back(make_op(OP_RMW, 6));
    directed.push_back(make_read(6, 0, 1));
    drain("read behind fill");
    fill_delay_max = 6;
  endtask

  // A read queued right behind the last fill beat of its line, while older ops keep that beat's
  // bank busy, must wait for the fill.
  task automatic check_fill_then_read();
    held_fill_pool = 8;
    fill_delay_max = 0;
    directed.push_back(make_alloc(OP_FENCE, 8));
    while (!pool_filled[8][0]) @(posedge clk);
    wait_cycles(4);
    #1;
    directed.push_back(make_read(9, 0, 1));
    @(posedge clk);
    #1;
    directed.push_back(make_op(OP_VICTIM, 10));
    held_fill_pool = -1;
    @(posedge clk);
    #1;
    if (pool_alloc[8]) fail("directed fill beat was not taken in its cycle");
    directed.push_back(make_read(8, 0, 1));
    drain("read behind fill");
    fill_delay_max = 6;
  endtask

  // Ops that keep both banks busy every cycle must still let a waiting fill in.
  task automatic check_fill_priority();
    fill_delay_max = 0;
    fill_stall_max = 0;
    directed.push_back(make_alloc(OP_FENCE, 11));
    directed.push_back(make_alloc(OP_FENCE, 14));
    directed.push_back(make_alloc(OP_FENCE, 15));
    for (int i = 0; i < 40; i++) begin
      directed.push_back(make_read(12, 0, 1));
      directed.push_back(make_op(OP_VICTIM, 13));
    end
    drain("fill priority");
    if (fill_stall_max < 2) fail("fill priority case never made a fill wait");
    fill_delay_max = 6;
  endtask

  // Early reads: WRAP and one-beat bursts, RREADY held low across them until the places are full
  // of ordered bursts, and late commits that leave every place open, so a read is refused.
  task automatic check_early();
    early_rate = 100;
    fill_delay_max = 2;
    for (int i = 0; i < 8; i++) begin
      directed.push_back(make_alloc(OP_FENCE, 16 + i));
      directed.push_back(make_read(i, 1'(i), 1));
    end
    drain("early reads");

    rready_mode = 3;
    for (int i = 0; i < 8; i++) directed.push_back(make_alloc(OP_FENCE, 16 + i));
    wait_cycles(80);
    if (early_waits == 0) fail("no fill waited for an early place while R was stalled");
    rready_mode = 2;
    drain("early reads, R stalled");

    commit_delay_max = 60;
    for (int i = 0; i < 8; i++) directed.push_back(make_alloc(OP_FENCE, 16 + i));
    drain("early reads, late commits");
    if (early_refused == 0) fail("no early read was refused with every place open");
    commit_delay_max = 6;
    fill_delay_max = 6;
    early_rate = 50;
  endtask

  task automatic random_phase(input string name, input int cycles, input int rate, input int r_mode,
                              input bit fill_all);
    push_rate   = rate;
    rready_mode = r_mode;
    greedy      = fill_all;
    inject_rate = 20;
    wait_cycles(cycles);
    greedy = 0;
    drain(name);
    $display("%s: %0d pushed so far, %0d R beats, %0d evict beats, %0d fills, %0d CE, %0d UE",
             name, pushed_total, r_beats_seen, evict_beats_seen, fills_done, ce_seen, ue_seen);
  endtask

  // Reset in the middle of traffic, then an op in the first cycle after reset.
  task automatic check_reset();
    push_rate   = 70;
    rready_mode = 1;
    wait_cycles(200 + $urandom_range(50));
    @(negedge clk);
    push_rate = 0;
    rst_n = 1'b0;
    reset_model();
    wait_cycles(3);
    #1;
    rst_n = 1'b1;
    directed.push_back(make_op(OP_WRITE, 7));
    directed.push_back(make_read(7, 1, 1));
    drain("after reset");
    if (!pool_valid[7]) fail("write after reset left its line invalid");
    init_lines();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    rready = 1'b1;
    fill_valid = 1'b0;
    fill = '0;
    early_commit_valid = 1'b0;
    early_commit_idx = '0;
    pipe_op_valid = '0;
    mshr_op_valid = 1'b0;
    fill_ready_seen = 0;
    for (int i = 0; i < WDB_ENTRIES; i++) begin
      wdb_data[i] = '0;
      wdb_mask[i] = '1;
    end
    for (int i = 0; i < 6; i++) ops_pushed[i] = 0;
    for (int i = 0; i < POOL; i++) begin
      pool_set[i] = set_t'($urandom);
      pool_way[i] = way_t'($urandom);
      // a few lines share a set, and no two lines share a set and a way
      if (i >= 4 && i % 4 == 0) pool_set[i] = pool_set[i-4];
      for (int j = 0; j < i; j++) begin
        if (pool_set[j] == pool_set[i] && pool_way[j] == pool_way[i]) begin
          pool_way[i] = pool_way[i] + 1'b1;
          j = -1;
        end
      end
    end
    reset_model();
    wait_cycles(5);
    #1;
    rst_n = 1'b1;

    init_lines();
    check_latency();
    check_r_busy();
    check_bank_conflicts();
    check_poison();
    check_victim_order();
    check_fill_then_read();
    check_fill_priority();
    check_early();
    random_phase("random, R open", 20000, 60, 0, 0);
    random_phase("random, R random", 20000, 80, 1, 0);
    random_phase("random, R stalls", 20000, 90, 2, 1);
    mix_read = 10;
    mix_alloc = 40;
    fill_delay_max = 2;
    random_phase("random, fill heavy", 20000, 90, 1, 1);
    mix_read  = 60;
    mix_alloc = 12;
    mix_rmw   = 25;
    random_phase("random, reads and RMW", 20000, 100, 0, 1);
    check_reset();
    random_phase("random, after reset", 10000, 80, 1, 0);

    $display(
        "early bursts %0d (WRAP %0d, stalled %0d, SLVERR beats %0d), refused %0d, wait cycles %0d",
        early_bursts, early_wrap, early_stalled, early_slverr, early_refused, early_waits);
    $display("early bursts with another fill between their beats: %0d", early_interleaved);
    if (early_bursts < 100 || early_wrap == 0 || early_stalled == 0 || early_slverr == 0 ||
        early_refused == 0 || early_waits == 0 || early_interleaved == 0) begin
      fail("early read cases not all exercised");
    end
    if (injected == 0 || ce_seen == 0 || ue_seen == 0) begin
      fail($sformatf(
           "error paths not exercised: %0d injected, %0d CE, %0d UE", injected, ce_seen, ue_seen));
    end
    $display("ops pushed: read %0d, read_err %0d, write %0d, rmw %0d, victim %0d, fence %0d",
             ops_pushed[OP_READ], ops_pushed[OP_READ_ERR], ops_pushed[OP_WRITE],
             ops_pushed[OP_RMW], ops_pushed[OP_VICTIM], ops_pushed[OP_FENCE]);
    $display("longest fill stall: %0d cycles", fill_stall_max);
    $display("checked: %0d R beats, %0d evict beats, %0d retires, %0d releases, %0d fill beats",
             r_beats_seen, evict_beats_seen, retires_seen, releases_seen, fills_done);
    $display("PASS cml_data_tb");
    $finish;
  end

endmodule
