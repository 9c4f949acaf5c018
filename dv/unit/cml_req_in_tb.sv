// Unit testbench for the AXI4 slave front end, write data buffer and pass issue.
module cml_req_in_tb;
  import cml_pkg::*;

  localparam int unsigned IDS = 1 << ID_W;
  localparam int unsigned POOL_LINES = 24;
  localparam int unsigned POOL_SETS = 6;
  localparam int unsigned WATCHDOG_CYCLES = 600000;
  localparam int unsigned FULL_LINES = 3;  // lines answered merge full
  localparam int unsigned FULL_SETS = 2;  // sets answered set full
  localparam int unsigned PASS_SPACING = 2;  // cycles between passes with every even slot free

  typedef struct {
    axi_id_t           id;
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0]  len;
    logic [2:0]        size;
    logic [1:0]        burst;
  } axi_req_t;

  typedef struct {
    axi_req_t               req;
    logic [LINE_DATA_W-1:0] image;
    logic [LINE_BYTES-1:0]  mask;
  } write_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [STRB_W-1:0]     strb;
    logic                  last;
  } w_beat_t;

  typedef struct {
    pass_t       pass;
    int unsigned issue;
    int unsigned w_cycle;
    int unsigned slot;
    bit          miss;
    bit          parked;   // miss held until release_id()
    write_t      write;
  } flight_t;

  typedef struct {
    wdb_idx_t               idx;
    logic [LINE_DATA_W-1:0] image;
    logic [LINE_BYTES-1:0]  mask;
    int unsigned            due;
  } wdb_job_t;

  typedef struct {
    axi_id_t     id;
    int unsigned due;
  } release_t;

  typedef struct {
    set_t        set;
    int unsigned ops;
    int unsigned due;
  } mshr_hold_t;

  typedef struct {
    pass_t       pass;
    int unsigned cycle;
  } pass_log_t;

  // CLOCK AND RESET
  logic        clk;
  logic        rst_n;
  int unsigned cycle;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // DUT PORTS
  logic                         init_done;
  logic                         s_awvalid;
  logic                         s_awready;
  axi_id_t                      s_awid;
  logic       [     ADDR_W-1:0] s_awaddr;
  logic       [      LEN_W-1:0] s_awlen;
  logic       [            2:0] s_awsize;
  logic       [            1:0] s_awburst;
  logic                         s_wvalid;
  logic                         s_wready;
  logic       [ AXI_DATA_W-1:0] s_wdata;
  logic       [     STRB_W-1:0] s_wstrb;
  logic                         s_wlast;
  logic                         s_bvalid;
  logic                         s_bready;
  axi_id_t                      s_bid;
  logic       [            1:0] s_bresp;
  logic                         s_arvalid;
  logic                         s_arready;
  axi_id_t                      s_arid;
  logic       [     ADDR_W-1:0] s_araddr;
  logic       [      LEN_W-1:0] s_arlen;
  logic       [            2:0] s_arsize;
  logic       [            1:0] s_arburst;
  logic                         slot_free;
  logic                         pass_valid;
  pass_t                        pass;
  logic       [ BUSY_SLOTS-1:0] busy_valid;
  set_t       [ BUSY_SLOTS-1:0] busy_set;
  logic                         stream_valid;
  set_t                         stream_set;
  line_addr_t                   mshr_check_line;
  logic                         mshr_merge_full;
  logic                         mshr_set_full;
  logic                         rd_miss_valid;
  axi_id_t                      rd_miss_id;
  logic                         id_release_valid;
  axi_id_t                      id_release_id;
  logic       [       MSHR_W:0] mshr_free;
  logic       [        WBQ_W:0] wbq_free;
  logic       [        OPQ_W:0] opq_free;
  logic                         b_valid;
  axi_id_t                      b_id;
  logic       [            1:0] b_resp;
  wdb_idx_t                     wdb_rd_idx;
  logic       [LINE_DATA_W-1:0] wdb_rd_data;
  logic       [ LINE_BYTES-1:0] wdb_rd_mask;
  logic                         wdb_release_valid;
  wdb_idx_t                     wdb_release_idx;
  logic                         maint_valid;
  maint_req_t                   maint;
  logic                         maint_accept;

  cml_req_in u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_init_done        (init_done),
      .i_s_awvalid        (s_awvalid),
      .o_s_awready        (s_awready),
      .i_s_awid           (s_awid),
      .i_s_awaddr         (s_awaddr),
      .i_s_awlen          (s_awlen),
      .i_s_awsize         (s_awsize),
      .i_s_awburst        (s_awburst),
      .i_s_wvalid         (s_wvalid),
      .o_s_wready         (s_wready),
      .i_s_wdata          (s_wdata),
      .i_s_wstrb          (s_wstrb),
      .i_s_wlast          (s_wlast),
      .o_s_bvalid         (s_bvalid),
      .i_s_bready         (s_bready),
      .o_s_bid            (s_bid),
      .o_s_bresp          (s_bresp),
      .i_s_arvalid        (s_arvalid),
      .o_s_arready        (s_arready),
      .i_s_arid           (s_arid),
      .i_s_araddr         (s_araddr),
      .i_s_arlen          (s_arlen),
      .i_s_arsize         (s_arsize),
      .i_s_arburst        (s_arburst),
      .i_slot_free        (slot_free),
      .o_pass_valid       (pass_valid),
      .o_pass             (pass),
      .i_busy_valid       (busy_valid),
      .i_busy_set         (busy_set),
      .i_stream_valid     (stream_valid),
      .i_stream_set       (stream_set),
      .o_mshr_check_line  (mshr_check_line),
      .i_mshr_merge_full  (mshr_merge_full),
      .i_mshr_set_full    (mshr_set_full),
      .i_rd_miss_valid    (rd_miss_valid),
      .i_rd_miss_id       (rd_miss_id),
      .i_id_release_valid (id_release_valid),
      .i_id_release_id    (id_release_id),
      .i_mshr_free        (mshr_free),
      .i_wbq_free         (wbq_free),
      .i_opq_free         (opq_free),
      .i_b_valid          (b_valid),
      .i_b_id             (b_id),
      .i_b_resp           (b_resp),
      .i_wdb_rd_idx       (wdb_rd_idx),
      .o_wdb_rd_data      (wdb_rd_data),
      .o_wdb_rd_mask      (wdb_rd_mask),
      .i_wdb_release_valid(wdb_release_valid),
      .i_wdb_release_idx  (wdb_release_idx),
      .i_maint_valid      (maint_valid),
      .i_maint            (maint),
      .o_maint_accept     (maint_accept)
  );

  // KNOBS
  int unsigned ar_rate;  // percent of cycles a free AR driver presents a request
  int unsigned aw_rate;
  int unsigned w_rate;
  int unsigned b_rate;
  int unsigned maint_rate;
  int unsigned long_rate;
  int unsigned miss_rate;
  bit manual_release;  // missed reads wait for release_id()
  int unsigned release_max;
  int unsigned opq_drain_rate;
  int unsigned mshr_hold_max;
  int unsigned wbq_hold_max;
  int unsigned stream_rate;
  bit full_answers;  // merge full and set full answers in use
  bit rotate_answers;  // answers move to other lines now and then
  bit maint_long;  // maintenance passes close the next slot, as in the tag pipeline
  int unsigned init_cycles;
  bit start_phase;

  // STIMULUS QUEUES
  axi_req_t ar_todo[$];
  axi_req_t aw_todo[$];
  w_beat_t w_todo[$];
  maint_req_t maint_todo[$];
  maint_req_t maint_accepted[$];  // taken by the step register and not yet issued

  // EXPECTED TRAFFIC
  axi_req_t reads_expected[$];
  write_t writes_expected[$];
  logic [ID_W+1:0] b_expected[$];
  pass_log_t pass_log[$];

  // TAG PIPE MODEL
  logic even_r;
  int unsigned init_count;
  flight_t flight[$];
  bit pending_tb[IDS];
  release_t releases[$];
  axi_id_t manual_held[$];
  bit park_next[IDS];  // next read of the ID misses and waits for release_id()
  int unsigned last_long_issue;
  bit long_valid;

  // RESOURCE MODEL
  int unsigned mshr_used;
  int unsigned wbq_used;
  int unsigned opq_used;
  int unsigned wbq_frees[$];
  mshr_hold_t mshr_holds[$];
  mshr_hold_t stream_now;
  bit stream_active;
  int unsigned b_held;  // pushed into the B queue and not yet taken

  // MSHR CHECK ANSWERS
  line_addr_t full_lines[FULL_LINES];
  set_t full_sets[FULL_SETS];

  // DATA UNIT MODEL
  wdb_job_t wdb_jobs[$];
  bit wdb_read_now;
  wdb_job_t wdb_read_job;
  bit wdb_in_use[WDB_ENTRIES];
  int unsigned wdb_entries_used;  // W bursts started and not yet released
  bit w_in_burst;

  // ADDRESS POOL
  line_addr_t pool[POOL_LINES];

  // DRIVER STATE
  axi_req_t ar_current;
  axi_req_t aw_current;
  maint_req_t maint_current;

  // STATISTICS
  int unsigned passes_seen;
  int unsigned last_mshr_credit;  // passes issued on the last credit
  int unsigned last_wbq_credit;
  int unsigned last_opq_credit;
  int unsigned last_b_credit;
  int unsigned wait_full_cycles;
  int unsigned held_candidates;
  int unsigned wdb_checks;
  int unsigned b_checks;
  int unsigned error_passes;
  int unsigned max_opq_used;
  int unsigned max_mshr_used;
  int unsigned max_wbq_used;
  int unsigned cycles_ar_blocked;

  // FAILURE
  task automatic fail(input string reason);
    $display("FAIL cml_req_in_tb: %s (cycle %0d)", reason, cycle);
    $fatal(0);
  endtask

  // REFERENCE RULES
  function automatic bit supported(input axi_req_t request);
    if (request.size != 3'd5) return 1'b0;
    if (request.burst == 2'd1) return request.len == 0 || (request.len == 1 && !request.addr[5]);
    if (request.burst == 2'd2) return request.len == 1 && request.addr[4:0] == 5'd0;
    return 1'b0;
  endfunction

  function automatic pass_t read_pass(input axi_req_t request);
    pass_t expected;
    expected                  = '0;
    expected.kind             = supported(request) ? PASS_READ : PASS_READ_ERR;
    expected.line             = request.addr[ADDR_W-1:6];
    expected.id               = request.id;
    expected.burst.first_beat = request.addr[5];
    expected.burst.two_beats  = request.len == 8'd1;
    expected.burst.len        = request.len;
    return expected;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] random_beat();
    logic [AXI_DATA_W-1:0] data;
    for (int word = 0; word < AXI_DATA_W / 32; word++) data[word*32+:32] = $urandom;
    return data;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // STIMULUS BUILDERS
  task automatic send_read(input axi_req_t request);
    ar_todo.push_back(request);
  endtask

  task automatic send_write(input axi_req_t request, input int unsigned strobe_style);
    write_t  write;
    w_beat_t beat;
    int      beats;
    beats       = int'(request.len) + 1;
    write.req   = request;
    write.image = '0;
    write.mask  = '0;
    for (int index = 0; index < beats; index++) begin
      beat.data = random_beat();
      case (strobe_style)
        0: beat.strb = '1;
        1: beat.strb = STRB_W'($urandom & $urandom);
        default: beat.strb = chance(50) ? '1 : STRB_W'($urandom);
      endcase
      beat.last = index == beats - 1;
      w_todo.push_back(beat);
      if (index < 2) begin
        int half;
        half = int'(request.addr[5]) ^ index;
        write.image[half*BEAT_W+:BEAT_W] = beat.data;
        write.mask[half*STRB_W+:STRB_W] = beat.strb;
      end
    end
    writes_expected.push_back(write);
    aw_todo.push_back(request);
  endtask

  function automatic axi_req_t make_req(input axi_id_t id, input line_addr_t line,
                                        input logic [5:0] offset, input logic [7:0] len,
                                        input logic [2:0] size, input logic [1:0] burst);
    axi_req_t request;
    request.id    = id;
    request.addr  = {line, offset};
    request.len   = len;
    request.size  = size;
    request.burst = burst;
    return request;
  endfunction

  // Supported shapes most of the time, and every unsupported shape now and then.
  function automatic axi_req_t random_req(input bit wide_ids, input int unsigned error_rate);
    axi_id_t    id;
    line_addr_t line;
    id   = wide_ids ? axi_id_t'($urandom) : axi_id_t'($urandom_range(7));
    line = pool[$urandom_range(POOL_LINES-1)];
    if (chance(error_rate)) begin
      case ($urandom_range(
          6
      ))
        0: return make_req(id, line, 6'($urandom_range(1) * 32), 8'($urandom_range(1)), 3'd4, 2'd1);
        1: return make_req(id, line, 6'd0, 8'($urandom_range(2, 7)), 3'd5, 2'd1);
        2: return make_req(id, line, 6'd0, 8'd0, 3'd5, 2'd0);
        3: return make_req(id, line, 6'd32, 8'd0, 3'd5, 2'd2);
        4: return make_req(id, line, 6'($urandom_range(1, 31)), 8'd1, 3'd5, 2'd2);
        5: return make_req(id, line, 6'd32, 8'd1, 3'd5, 2'd1);
        default: return make_req(id, line, 6'd0, 8'd1, 3'd5, 2'd3);
      endcase
    end
    case ($urandom_range(
        3
    ))
      0: return make_req(id, line, 6'($urandom_range(31)), 8'd1, 3'd5, 2'd1);
      1: return make_req(id, line, 6'($urandom_range(63)), 8'd0, 3'd5, 2'd1);
      default: return make_req(id, line, 6'($urandom_range(1) * 32), 8'd1, 3'd5, 2'd2);
    endcase
  endfunction

  // RESETS AND WAITS
  task automatic clear_models();
    ar_todo.delete();
    aw_todo.delete();
    w_todo.delete();
    maint_todo.delete();
    maint_accepted.delete();
    reads_expected.delete();
    writes_expected.delete();
    b_expected.delete();
    flight.delete();
    releases.delete();
    manual_held.delete();
    wbq_frees.delete();
    mshr_holds.delete();
    wdb_jobs.delete();
    foreach (pending_tb[id]) pending_tb[id] = 1'b0;
    foreach (park_next[id]) park_next[id] = 1'b0;
    foreach (wdb_in_use[entry]) wdb_in_use[entry] = 1'b0;
    mshr_used        = 0;
    wbq_used         = 0;
    opq_used         = 0;
    b_held           = 0;
    stream_active    = 1'b0;
    wdb_read_now     = 1'b0;
    wdb_entries_used = 0;
    w_in_burst       = 1'b0;
    long_valid       = 1'b0;
  endtask

  task automatic apply_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    clear_models();
    rst_n = 1'b1;
  endtask

  function automatic bit all_done();
    return ar_todo.size() == 0 && aw_todo.size() == 0 && w_todo.size() == 0
        && maint_todo.size() == 0 && maint_accepted.size() == 0 && reads_expected.size() == 0
        && writes_expected.size() == 0 && b_expected.size() == 0 && flight.size() == 0
        && wdb_jobs.size() == 0 && releases.size() == 0 && manual_held.size() == 0
        && !s_arvalid && !s_awvalid && !s_wvalid && !maint_valid && !wdb_read_now;
  endfunction

  task automatic wait_done(input string phase, input int unsigned limit);
    int unsigned start;
    start = cycle;
    while (!all_done()) begin
      @(negedge clk);
      if (manual_release && manual_held.size() > 0 && chance(10)) begin
        releases.push_back('{manual_held.pop_front(), cycle + 1});
      end
      if (cycle - start > limit) begin
        foreach (reads_expected[index]) begin
          $display("stuck read ID %0d pending %0d", reads_expected[index].id,
                   pending_tb[reads_expected[index].id]);
        end
        $display("releases %0d manual %0d mshr %0d wbq %0d opq %0d stream %0d", releases.size(),
                 manual_held.size(), mshr_used, wbq_used, opq_used, stream_active);
        fail($sformatf(
             "%s did not drain: AR %0d AW %0d W %0d maint %0d/%0d reads %0d writes %0d B %0d in flight %0d WDB jobs %0d",
             phase,
             ar_todo.size(),
             aw_todo.size(),
             w_todo.size(),
             maint_todo.size(),
             maint_accepted.size(),
             reads_expected.size(),
             writes_expected.size(),
             b_expected.size(),
             flight.size(),
             wdb_jobs.size()
             ));
      end
    end
  endtask

  task automatic release_id(input axi_id_t id);
    foreach (manual_held[index]) begin
      if (manual_held[index] == id) begin
        manual_held.delete(index);
        releases.push_back('{id, cycle + 1});
        return;
      end
    end
    fail($sformatf("release of ID %0d that holds no miss", id));
  endtask

  function automatic int passes_with_id(input axi_id_t id, input int unsigned since);
    int count;
    count = 0;
    foreach (pass_log[index]) begin
      if (pass_log[index].cycle >= since && pass_log[index].pass.id == id
          && pass_log[index].pass.kind inside {PASS_READ, PASS_READ_ERR}) begin
        count++;
      end
    end
    return count;
  endfunction

  task automatic wait_passes_with_id(input axi_id_t id, input int unsigned since, input int count,
                                     input string what);
    int unsigned start;
    start = cycle;
    while (passes_with_id(
        id, since
    ) < count) begin
      @(negedge clk);
      if (cycle - start > 2000) fail($sformatf("%s: read ID %0d never issued", what, id));
    end
  endtask

  // MSHR CHECK ANSWERS
  always_comb begin
    mshr_merge_full = 1'b0;
    mshr_set_full   = 1'b0;
    if (full_answers) begin
      foreach (full_lines[index]) if (full_lines[index] == mshr_check_line) mshr_merge_full = 1'b1;
      foreach (full_sets[index])
      if (full_sets[index] == line_set(mshr_check_line)) mshr_set_full = 1'b1;
    end
  end

  function automatic bit line_merge_full(input line_addr_t line);
    foreach (full_lines[index]) if (full_lines[index] == line) return full_answers;
    return 1'b0;
  endfunction

  function automatic bit set_is_full(input set_t set);
    foreach (full_sets[index]) if (full_sets[index] == set) return full_answers;
    return 1'b0;
  endfunction

  // PASS CHECKS
  task automatic check_pass();
    pass_t       got;
    int unsigned busy;
    set_t        set;
    flight_t     entry;
    bit          slot_taken[BUSY_SLOTS];
    got = pass;
    set = line_set(got.line);
    passes_seen++;
    pass_log.push_back('{got, cycle});
    if (!slot_free) fail("pass without a free slot");

    // holds
    busy = 0;
    for (int slot = 0; slot < BUSY_SLOTS; slot++) begin
      if (busy_valid[slot]) begin
        busy++;
        if (busy_set[slot] == set)
          fail($sformatf("pass on set %0h while a pass on it is busy", set));
      end
    end
    if (stream_valid && stream_set == set) fail($sformatf("pass on streaming set %0h", set));
    if (got.kind inside {PASS_READ, PASS_WRITE}) begin
      if (line_merge_full(got.line)) fail("pass to a line whose MSHR is merge full");
      if (set_is_full(set)) fail("pass to a set with every way reserved");
    end

    // credits as the issue rules state them
    if ((got.kind == PASS_READ || (got.kind == PASS_WRITE && !got.full_line))
        && int'(mshr_free) < int'(busy) + 1)
      fail("MSHR credit overdrawn at issue");
    if (got.kind inside {PASS_READ, PASS_WRITE, PASS_CLEAN, PASS_CLEAN_INV}
        && int'(wbq_free) < int'(busy) + 1)
      fail("WBQ credit overdrawn at issue");
    if (int'(opq_free) < 2 * int'(busy) + 3) fail("op queue credit overdrawn at issue");
    if ((got.kind == PASS_READ || (got.kind == PASS_WRITE && !got.full_line))
        && int'(mshr_free) == int'(busy) + 1)
      last_mshr_credit++;
    if (got.kind inside {PASS_READ, PASS_WRITE, PASS_CLEAN, PASS_CLEAN_INV}
        && int'(wbq_free) == int'(busy) + 1)
      last_wbq_credit++;
    if (int'(opq_free) == 2 * int'(busy) + 3) last_opq_credit++;

    // source order
    entry.pass   = got;
    entry.miss   = 1'b0;
    entry.parked = 1'b0;
    entry.write  = '{default: '0};
    case (got.kind)
      PASS_READ, PASS_READ_ERR: begin
        int found;
        found = -1;
        if (pending_tb[got.id])
          fail($sformatf("read ID %0d issued while its miss is pending", got.id));
        foreach (reads_expected[index]) begin
          if (found < 0 && reads_expected[index].id == got.id) found = index;
        end
        if (found < 0) fail($sformatf("read pass ID %0d with no outstanding AR", got.id));
        if (read_pass(reads_expected[found]) != got) begin
          fail($sformatf(
               "read pass %p, expected %p (oldest AR of ID %0d)",
               got,
               read_pass(
                   reads_expected[found]
               ),
               got.id
               ));
        end
        if (got.kind == PASS_READ_ERR) error_passes++;
        reads_expected.delete(found);
        if (park_next[got.id] && got.kind == PASS_READ) begin
          park_next[got.id] = 1'b0;
          entry.miss        = 1'b1;
          entry.parked      = 1'b1;
        end else begin
          entry.miss = manual_release ? (got.kind == PASS_READ) : chance(miss_rate);
        end
      end
      PASS_WRITE, PASS_WRITE_ERR: begin
        write_t write;
        pass_t  expected;
        if (writes_expected.size() == 0) fail("write pass with no outstanding AW");
        write                     = writes_expected.pop_front();
        expected                  = '0;
        expected.kind             = supported(write.req) ? PASS_WRITE : PASS_WRITE_ERR;
        expected.line             = write.req.addr[ADDR_W-1:6];
        expected.id               = write.req.id;
        expected.burst.first_beat = write.req.addr[5];
        expected.burst.two_beats  = write.req.len == 8'd1;
        expected.burst.len        = write.req.len;
        expected.wdb              = got.wdb;
        expected.full_line        = (expected.kind == PASS_WRITE) ? &write.mask : got.full_line;
        if (expected != got) fail($sformatf("write pass %p, expected %p", got, expected));
        if (b_held + count_writes_in_flight() + int'(b_valid) >= BQ_DEPTH) begin
          fail("B queue credit overdrawn");
        end
        if (b_held + count_writes_in_flight() + int'(b_valid) == BQ_DEPTH - 1) last_b_credit++;
        if (got.kind == PASS_WRITE) begin
          if (wdb_in_use[got.wdb]) fail($sformatf("WDB entry %0d issued twice", got.wdb));
          wdb_in_use[got.wdb] = 1'b1;
        end else begin
          error_passes++;
          wdb_entries_used--;
        end
        entry.write = write;
        entry.miss  = chance(miss_rate);
      end
      PASS_CLEAN, PASS_CLEAN_INV: begin
        pass_t      expected;
        maint_req_t step;
        if (maint_accepted.size() == 0) fail("maintenance pass with no step accepted before it");
        step          = maint_accepted.pop_front();
        expected      = '0;
        expected.kind = step.invalidate ? PASS_CLEAN_INV : PASS_CLEAN;
        expected.line = make_line('0, step.set);
        expected.way  = step.way;
        if (expected != got) fail($sformatf("maintenance pass %p, expected %p", got, expected));
      end
      default: fail($sformatf("pass of unknown kind %0d", got.kind));
    endcase

    // enter the pipeline model
    entry.issue   = cycle;
    entry.w_cycle = cycle + 3;
    if ((got.kind inside {PASS_CLEAN, PASS_CLEAN_INV} && maint_long) || chance(long_rate)) begin
      entry.w_cycle   = cycle + 5;
      long_valid      = 1'b1;
      last_long_issue = cycle;
    end
    foreach (slot_taken[slot]) slot_taken[slot] = 1'b0;
    foreach (flight[index])
      if (flight[index].w_cycle > cycle) slot_taken[flight[index].slot] = 1'b1;
    entry.slot = BUSY_SLOTS;
    for (int slot = BUSY_SLOTS - 1; slot >= 0; slot--) if (!slot_taken[slot]) entry.slot = slot;
    if (entry.slot == BUSY_SLOTS) fail("more passes in flight than busy slots");
    flight.push_back(entry);
  endtask

  function automatic int unsigned count_writes_in_flight();
    int unsigned count;
    count = 0;
    foreach (flight[index])
    if (flight[index].pass.kind inside {PASS_WRITE, PASS_WRITE_ERR}) count++;
    return count;
  endfunction

  // W STAGE OF THE PIPELINE MODEL
  task automatic w_stage(input flight_t entry, input int unsigned now);
    int unsigned ops;
    ops = 0;
    case (entry.pass.kind)
      PASS_READ: begin
        ops = chance(30) ? 2 : 1;
        if (entry.miss) begin
          if (manual_release || entry.parked) manual_held.push_back(entry.pass.id);
          else releases.push_back('{entry.pass.id, now + 1 + $urandom_range(release_max)});
          if (chance(70)) take_mshr(line_set(entry.pass.line));
        end
        if (chance(30)) take_wbq();
      end
      PASS_READ_ERR:  ops = 1;
      PASS_WRITE: begin
        wdb_job_t job;
        ops = chance(30) ? 2 : 1;
        job.idx = entry.pass.wdb;
        job.image = entry.write.image;
        job.mask = entry.write.mask;
        job.due = now + 1 + $urandom_range(6);
        if (!entry.pass.full_line && entry.miss) begin
          take_mshr(line_set(entry.pass.line));
          job.due = now + 10 + $urandom_range(mshr_hold_max);
        end
        if (chance(30)) take_wbq();
        wdb_jobs.push_back(job);
        b_expected.push_back({entry.pass.id, RESP_OKAY});
      end
      PASS_WRITE_ERR: b_expected.push_back({entry.pass.id, RESP_SLVERR});
      default: begin
        if (chance(50)) begin
          take_wbq();
          ops = 1;
        end
      end
    endcase
    opq_used += ops;
    if (opq_used > OPQ_DEPTH) fail("data op queue overdrawn at W");
    if (opq_used > max_opq_used) max_opq_used = opq_used;
  endtask

  task automatic take_mshr(input set_t set);
    mshr_used++;
    if (mshr_used > MSHRS) fail("MSHRs overdrawn");
    if (mshr_used > max_mshr_used) max_mshr_used = mshr_used;
    mshr_holds.push_back('{set, 1 + $urandom_range(2), cycle + 10 + $urandom_range(mshr_hold_max)});
  endtask

  task automatic take_wbq();
    wbq_used++;
    if (wbq_used > WBQ_ENTRIES) fail("WBQ entries overdrawn");
    if (wbq_used > max_wbq_used) max_wbq_used = wbq_used;
    wbq_frees.push_back(cycle + 5 + $urandom_range(wbq_hold_max));
  endtask

  // CYCLE MODEL
  always @(posedge clk) begin
    if (!rst_n) begin
      even_r    <= start_phase;
      init_done <= 1'b0;
      init_count = 0;
      slot_free         <= 1'b0;
      busy_valid        <= '0;
      busy_set          <= '0;
      stream_valid      <= 1'b0;
      stream_set        <= '0;
      rd_miss_valid     <= 1'b0;
      rd_miss_id        <= '0;
      id_release_valid  <= 1'b0;
      id_release_id     <= '0;
      mshr_free         <= (MSHR_W + 1)'(MSHRS);
      wbq_free          <= (WBQ_W + 1)'(WBQ_ENTRIES);
      opq_free          <= (OPQ_W + 1)'(OPQ_DEPTH);
      b_valid           <= 1'b0;
      b_id              <= '0;
      b_resp            <= '0;
      wdb_rd_idx        <= '0;
      wdb_release_valid <= 1'b0;
      wdb_release_idx   <= '0;
      maint_valid       <= 1'b0;
      s_arvalid         <= 1'b0;
      s_awvalid         <= 1'b0;
      s_wvalid          <= 1'b0;
      s_bready          <= 1'b0;
      if (s_arready || s_awready || s_wready) fail("ready while in reset");
    end else begin
      sample_cycle();
      drive_cycle();
    end
    cycle++;
  end

  // Everything sampled here belongs to the cycle that this clock edge ends.
  task automatic sample_cycle();
    if (!init_done && (s_arready || s_awready || s_wready)) fail("ready before init done");

    // AXI handshakes
    if (s_arvalid && s_arready) reads_expected.push_back(ar_current);
    if (s_arvalid && !s_arready && init_done) cycles_ar_blocked++;

    // statistics only, taken from inside the design
    if (u_dut.u_issue.wait_full) wait_full_cycles++;
    if (u_dut.u_issue.check_cycle && u_dut.u_issue.held) held_candidates++;
    if (s_wvalid && s_wready) begin
      if (!w_in_burst) begin
        if (wdb_entries_used >= WDB_ENTRIES) fail("W burst accepted with every WDB entry in use");
        wdb_entries_used++;
      end
      w_in_burst = !s_wlast;
    end else if (s_wvalid && init_done && (w_in_burst || wdb_entries_used < WDB_ENTRIES)) begin
      fail("W beat refused with room in the WDB");
    end
    if (s_bvalid && s_bready) begin
      logic [ID_W+1:0] expected;
      if (b_expected.size() == 0) fail("B with no write answered");
      expected = b_expected.pop_front();
      if ({s_bid, s_bresp} != expected) begin
        fail($sformatf(
             "B ID %0d resp %0d, expected ID %0d resp %0d",
             s_bid,
             s_bresp,
             expected[ID_W+1:2],
             expected[1:0]
             ));
      end
      b_held--;
      b_checks++;
    end

    // pass issue
    if (pass_valid) check_pass();

    // A step accepted in this cycle is counted after the pass check, so a pass of that same
    // step in its accept cycle is caught as a pass with no step accepted before it.
    if (maint_accept) begin
      if (!maint_valid) fail("o_maint_accept with no step offered");
      maint_accepted.push_back(maint_current);
      if (maint_accepted.size() > 1) fail("maintenance step accepted while another one waits");
    end

    // data unit read of the WDB
    if (wdb_read_now) begin
      for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
        if (wdb_read_job.mask[byte_index]
            && wdb_rd_data[byte_index*8+:8] != wdb_read_job.image[byte_index*8+:8]) begin
          fail($sformatf(
               "WDB entry %0d byte %0d data %h, expected %h",
               wdb_read_job.idx,
               byte_index,
               wdb_rd_data[byte_index*8+:8],
               wdb_read_job.image[byte_index*8+:8]
               ));
        end
      end
      if (wdb_rd_mask != wdb_read_job.mask) begin
        fail($sformatf(
             "WDB entry %0d mask %h, expected %h", wdb_read_job.idx, wdb_rd_mask, wdb_read_job.mask
             ));
      end
      wdb_in_use[wdb_read_job.idx] = 1'b0;
      wdb_entries_used--;
      wdb_checks++;
      wdb_read_now = 1'b0;
    end

    // ID hold inputs
    if (rd_miss_valid) begin
      if (pending_tb[rd_miss_id]) fail($sformatf("second miss pending for ID %0d", rd_miss_id));
      pending_tb[rd_miss_id] = 1'b1;
    end
    if (id_release_valid) pending_tb[id_release_id] = 1'b0;
    if (b_valid) b_held++;
    if (b_held > BQ_DEPTH) fail("B queue overflow");
  endtask

  // Inputs for the next cycle. Free counts are computed before the W stage of that cycle
  // takes anything, so they reflect only what was taken in earlier cycles.
  task automatic drive_cycle();
    int unsigned next;
    int unsigned busy;
    logic [BUSY_SLOTS-1:0] next_busy_valid;
    set_t [BUSY_SLOTS-1:0] next_busy_set;
    bit next_b_valid;
    next = cycle + 1;

    // initialization and slots
    even_r <= !even_r;
    if (init_count < init_cycles) init_count++;
    init_done <= init_count >= init_cycles;
    slot_free <= init_count >= init_cycles && !even_r
              && !(long_valid && next == last_long_issue + 2);

    // resources returned
    for (int index = wbq_frees.size() - 1; index >= 0; index--) begin
      if (wbq_frees[index] <= next) begin
        wbq_frees.delete(index);
        wbq_used--;
      end
    end
    if (opq_used > 0 && chance(opq_drain_rate)) opq_used--;
    mshr_free <= (MSHR_W + 1)'(MSHRS - mshr_used);
    wbq_free  <= (WBQ_W + 1)'(WBQ_ENTRIES - wbq_used);
    opq_free  <= (OPQ_W + 1)'(OPQ_DEPTH - opq_used);

    // busy slots and T1
    next_busy_valid = '0;
    next_busy_set   = '0;
    busy            = 0;
    rd_miss_valid <= 1'b0;
    foreach (flight[index]) begin
      if (flight[index].issue < next && flight[index].w_cycle >= next) begin
        next_busy_valid[flight[index].slot] = 1'b1;
        next_busy_set[flight[index].slot]   = line_set(flight[index].pass.line);
        busy++;
      end
      if (flight[index].issue + 1 == next && flight[index].pass.kind == PASS_READ
          && flight[index].miss) begin
        rd_miss_valid <= 1'b1;
        rd_miss_id    <= flight[index].pass.id;
      end
    end
    busy_valid <= next_busy_valid;
    busy_set   <= next_busy_set;

    // MSHR completion streams, one op per cycle within the op queue rule
    if (!stream_active) begin
      stream_valid <= 1'b0;
      for (int index = 0; index < mshr_holds.size(); index++) begin
        if (mshr_holds[index].due <= next && chance(stream_rate)) begin
          stream_now    = mshr_holds[index];
          stream_active = 1'b1;
          mshr_holds.delete(index);
          break;
        end
      end
    end else begin
      stream_valid <= 1'b1;
      stream_set   <= stream_now.set;
      if (OPQ_DEPTH - opq_used >= 2 * busy + 1) begin
        opq_used++;
        if (opq_used > OPQ_DEPTH) fail("data op queue overdrawn by a stream op");
        stream_now.ops--;
        if (stream_now.ops == 0) begin
          stream_active = 1'b0;
          mshr_used--;
        end
      end
    end

    // W stage
    next_b_valid = 1'b0;
    for (int index = 0; index < flight.size(); index++) begin
      if (flight[index].w_cycle == next) begin
        if (flight[index].pass.kind inside {PASS_WRITE, PASS_WRITE_ERR}) begin
          if (next_b_valid) fail("two B in one cycle from the pipeline model");
          next_b_valid = 1'b1;
          b_id   <= flight[index].pass.id;
          b_resp <= (flight[index].pass.kind == PASS_WRITE) ? RESP_OKAY : RESP_SLVERR;
        end
        w_stage(flight[index], next);
      end
    end
    b_valid <= next_b_valid;
    for (int index = flight.size() - 1; index >= 0; index--) begin
      if (flight[index].w_cycle == next) flight.delete(index);
    end

    // read ID releases, one per cycle
    id_release_valid <= 1'b0;
    for (int index = 0; index < releases.size(); index++) begin
      if (releases[index].due <= next) begin
        id_release_valid <= 1'b1;
        id_release_id    <= releases[index].id;
        releases.delete(index);
        break;
      end
    end

    // data unit reads and releases one WDB entry per cycle at most
    wdb_release_valid <= 1'b0;
    for (int index = 0; index < wdb_jobs.size(); index++) begin
      if (wdb_jobs[index].due <= next) begin
        wdb_read_job = wdb_jobs[index];
        wdb_read_now = 1'b1;
        wdb_rd_idx        <= wdb_jobs[index].idx;
        wdb_release_valid <= 1'b1;
        wdb_release_idx   <= wdb_jobs[index].idx;
        wdb_jobs.delete(index);
        break;
      end
    end

    // MSHR check answers move now and then
    if (rotate_answers && next % 97 == 0) begin
      foreach (full_lines[index]) full_lines[index] = pool[$urandom_range(POOL_LINES-1)];
      foreach (full_sets[index]) full_sets[index] = line_set(pool[$urandom_range(POOL_LINES-1)]);
    end

    drive_axi();
  endtask

  task automatic drive_axi();
    // AR
    if (!s_arvalid || s_arready) begin
      if (ar_todo.size() > 0 && chance(ar_rate)) begin
        ar_current = ar_todo.pop_front();
        s_arvalid <= 1'b1;
        s_arid    <= ar_current.id;
        s_araddr  <= ar_current.addr;
        s_arlen   <= ar_current.len;
        s_arsize  <= ar_current.size;
        s_arburst <= ar_current.burst;
      end else begin
        s_arvalid <= 1'b0;
      end
    end

    // AW
    if (!s_awvalid || s_awready) begin
      if (aw_todo.size() > 0 && chance(aw_rate)) begin
        aw_current = aw_todo.pop_front();
        s_awvalid <= 1'b1;
        s_awid    <= aw_current.id;
        s_awaddr  <= aw_current.addr;
        s_awlen   <= aw_current.len;
        s_awsize  <= aw_current.size;
        s_awburst <= aw_current.burst;
      end else begin
        s_awvalid <= 1'b0;
      end
    end

    // W runs on its own and may lead AW by many bursts
    if (!s_wvalid || s_wready) begin
      if (w_todo.size() > 0 && chance(w_rate)) begin
        w_beat_t beat;
        beat = w_todo.pop_front();
        s_wvalid <= 1'b1;
        s_wdata  <= beat.data;
        s_wstrb  <= beat.strb;
        s_wlast  <= beat.last;
      end else begin
        s_wvalid <= 1'b0;
      end
    end

    // maintenance steps, held until accepted
    if (!maint_valid || maint_accept) begin
      if (maint_todo.size() > 0 && chance(maint_rate)) begin
        maint_current = maint_todo.pop_front();
        maint_valid <= 1'b1;
        maint       <= maint_current;
      end else begin
        maint_valid <= 1'b0;
      end
    end

    s_bready <= chance(b_rate);
  endtask

  // TEST SEQUENCE
  task automatic default_knobs();
    ar_rate        = 100;
    aw_rate        = 100;
    w_rate         = 100;
    b_rate         = 100;
    maint_rate     = 100;
    maint_long     = 1'b1;
    long_rate      = 0;
    miss_rate      = 0;
    manual_release = 1'b0;
    release_max    = 40;
    opq_drain_rate = 100;
    mshr_hold_max  = 40;
    wbq_hold_max   = 20;
    stream_rate    = 100;
    full_answers   = 1'b0;
    rotate_answers = 1'b0;
  endtask

  // Idle slice: a read accepted in cycle 0 must issue by cycle 4. The candidate spends one
  // cycle in its register before the registered tracker answer for its line is known.
  task automatic test_latency();
    for (int trial = 0; trial < 4; trial++) begin
      axi_req_t    request;
      int unsigned accepted;
      int unsigned start;
      repeat (trial + 3) @(negedge clk);
      request = make_req(axi_id_t'(trial), pool[trial], 6'd0, 8'd1, 3'd5, 2'd1);
      start   = pass_log.size();
      send_read(request);
      while (!(s_arvalid && s_arready)) @(negedge clk);
      accepted = cycle;
      while (pass_log.size() == start) begin
        @(negedge clk);
        if (cycle - accepted > 10) fail("idle read never issued");
      end
      if (pass_log[start].cycle - accepted > 4) begin
        fail($sformatf("idle read issued %0d cycles after AR", pass_log[start].cycle - accepted));
      end
      wait_done("latency", 200);
    end
  endtask

  // Reads of held IDs go to the wait buffer and the AR queue keeps moving, until the buffer
  // is full, when the AR head waits.
  task automatic test_id_hold();
    int unsigned mark;
    int unsigned release_cycle;
    manual_release = 1'b1;
    for (int id = 1; id <= 4; id++)
      send_read(make_req(axi_id_t'(id), pool[id], 6'd0, 8'd1, 3'd5, 2'd1));
    mark = cycle;
    for (int id = 1; id <= 4; id++) wait_passes_with_id(axi_id_t'(id), mark, 1, "first misses");
    repeat (6) @(negedge clk);

    // fill the wait buffer, then a free ID must pass them
    mark = cycle;
    for (int id = 1; id <= 4; id++) begin
      send_read(make_req(axi_id_t'(id), pool[id+4], 6'd32, 8'd0, 3'd5, 2'd1));
    end
    send_read(make_req(axi_id_t'(5), pool[9], 6'd0, 8'd1, 3'd5, 2'd2));
    wait_passes_with_id(axi_id_t'(5), mark, 1, "read behind held IDs");
    for (int id = 1; id <= 4; id++) begin
      if (passes_with_id(axi_id_t'(id), mark) != 0) fail($sformatf("held ID %0d issued", id));
    end

    // a held read with the buffer full blocks the free read behind it
    mark = cycle;
    send_read(make_req(axi_id_t'(1), pool[10], 6'd0, 8'd1, 3'd5, 2'd1));
    send_read(make_req(axi_id_t'(6), pool[11], 6'd0, 8'd1, 3'd5, 2'd1));
    repeat (60) @(negedge clk);
    if (passes_with_id(axi_id_t'(6), mark) != 0) fail("read passed a full ID wait buffer");
    if (passes_with_id(axi_id_t'(1), mark) != 0) fail("held ID 1 issued");

    // freeing ID 2 lets its buffered read go, the AR head moves in and ID 6 follows
    release_cycle = cycle;
    release_id(axi_id_t'(2));
    wait_passes_with_id(axi_id_t'(2), mark, 1, "released ID");
    wait_passes_with_id(axi_id_t'(6), mark, 1, "read behind the full buffer");
    foreach (pass_log[index]) begin
      if (pass_log[index].cycle >= mark && pass_log[index].pass.id == 6
          && pass_log[index].cycle <= release_cycle) begin
        fail("ID 6 issued before the buffer had room");
      end
    end
    wait_done("ID hold", 5000);
    manual_release = 1'b0;
  endtask

  // W bursts ahead of their AW fill the WDB and no further.
  task automatic test_w_before_aw();
    axi_req_t requests[$];
    int unsigned start;
    aw_rate = 0;
    requests.push_back(make_req(8'd20, pool[0], 6'd0, 8'd1, 3'd5, 2'd1));
    requests.push_back(make_req(8'd21, pool[1], 6'd32, 8'd0, 3'd5, 2'd1));
    requests.push_back(make_req(8'd22, pool[2], 6'd32, 8'd1, 3'd5, 2'd2));
    requests.push_back(make_req(8'd23, pool[3], 6'd0, 8'd5, 3'd5, 2'd1));
    requests.push_back(make_req(8'd24, pool[4], 6'd8, 8'd0, 3'd5, 2'd1));
    requests.push_back(make_req(8'd25, pool[5], 6'd0, 8'd1, 3'd5, 2'd2));
    requests.push_back(make_req(8'd26, pool[6], 6'd0, 8'd1, 3'd4, 2'd1));
    requests.push_back(make_req(8'd27, pool[7], 6'd0, 8'd1, 3'd5, 2'd1));
    requests.push_back(make_req(8'd28, pool[8], 6'd0, 8'd1, 3'd5, 2'd1));
    foreach (requests[index]) send_write(requests[index], index % 3);
    start = cycle;
    while (wdb_entries_used < WDB_ENTRIES) begin
      @(negedge clk);
      if (cycle - start > 200) fail("W bursts without AW were not taken");
    end
    repeat (20) @(negedge clk);
    if (w_todo.size() != 1 || !s_wvalid || s_wready) fail("W taken beyond the WDB entries");
    aw_rate = 100;
    wait_done("W before AW", 3000);
  endtask

  // Every unsupported shape, with a held ID for one error read.
  task automatic test_unsupported();
    int unsigned mark;
    for (int shape = 0; shape < 7; shape++) begin
      axi_req_t request;
      request = make_req(axi_id_t'(40 + shape), pool[shape], 6'd0, 8'd1, 3'd5, 2'd1);
      case (shape)
        0: request.size = 3'd4;
        1: request.len = 8'd3;
        2: request.burst = 2'd0;
        3: begin
          request.burst = 2'd2;
          request.len   = 8'd0;
        end
        4: begin
          request.burst = 2'd2;
          request.addr[4:0] = 5'd16;
        end
        5: request.addr[5] = 1'b1;
        default: request.burst = 2'd3;
      endcase
      if (supported(request)) fail("unsupported shape table");
      send_read(request);
      send_write(request, 2);
    end
    send_read(make_req(8'd50, pool[1], 6'd48, 8'd0, 3'd5, 2'd1));
    send_write(make_req(8'd50, pool[1], 6'd32, 8'd1, 3'd5, 2'd2), 1);
    wait_done("unsupported", 2000);

    // an error read waits behind a missed read of its ID
    manual_release = 1'b1;
    mark = cycle;
    send_read(make_req(8'd60, pool[2], 6'd0, 8'd1, 3'd5, 2'd1));
    send_read(make_req(8'd60, pool[3], 6'd0, 8'd7, 3'd5, 2'd1));
    wait_passes_with_id(8'd60, mark, 1, "miss ahead of an error read");
    repeat (30) @(negedge clk);
    if (passes_with_id(8'd60, mark) != 1) fail("error read passed a pending read of its ID");
    release_id(8'd60);
    wait_done("held error read", 2000);
    manual_release = 1'b0;
  endtask

  // All-hit reads with no backpressure must take every free slot, with one ID and with many.
  task automatic test_throughput();
    for (int same_id = 0; same_id < 2; same_id++) begin
      int unsigned first;
      int unsigned slots;
      int unsigned mark;
      mark = pass_log.size();
      for (int index = 0; index < 200; index++) begin
        send_read(make_req(
                  same_id ? 8'd9 : axi_id_t'(index), pool[index%POOL_LINES], 6'd0, 8'd1, 3'd5, 2'd1
                  ));
      end
      while (pass_log.size() == mark) @(negedge clk);
      first = pass_log[mark].cycle;
      slots = 0;
      while (pass_log.size() < mark + 200) begin
        @(negedge clk);
        if (slot_free) slots++;
        if (cycle - first > 2000) fail("all-hit reads stalled");
      end
      if (slots > 200) fail($sformatf("200 all-hit reads took %0d free slots", slots));
      $display("200 all-hit reads, %0s, took %0d free slots", same_id ? "one ID" : "many IDs",
               slots);
      wait_done("throughput", 500);
    end
  endtask

  // ISSUE RATE
  task automatic wait_pass_count(input int unsigned count, input string what);
    int unsigned start;
    start = cycle;
    while (pass_log.size() < count) begin
      @(negedge clk);
      if (cycle - start > 2000)
        fail($sformatf("%s: %0d passes missing", what, count - pass_log.size()));
    end
  endtask

  // An MSHR completion stream holds its set, so rate checks start without one.
  task automatic wait_streams_done();
    int unsigned start;
    start = cycle;
    while (mshr_holds.size() > 0 || stream_active) begin
      @(negedge clk);
      if (cycle - start > 5000) fail("MSHR completion streams did not finish");
    end
  endtask

  task automatic check_spacing(input string what, input int unsigned first,
                               input int unsigned count);
    int unsigned gap;
    int unsigned shortest;
    int unsigned longest;
    int unsigned late;
    shortest = '1;
    longest  = 0;
    late     = 0;
    for (int unsigned index = first + 1; index < first + count; index++) begin
      gap = pass_log[index].cycle - pass_log[index-1].cycle;
      if (gap < shortest) shortest = gap;
      if (gap > longest) longest = gap;
      if (gap != PASS_SPACING) late++;
    end
    $display("rate %s: %0d passes in %0d cycles, spacing %0d to %0d", what, count,
             pass_log[first+count-1].cycle - pass_log[first].cycle, shortest, longest);
    if (late != 0) begin
      fail($sformatf(
           "%s: %0d of %0d passes not %0d cycles after the one before",
           what,
           late,
           count - 1,
           PASS_SPACING
           ));
    end
  endtask

  // Writes alone, with AW and W never idle.
  task automatic test_write_rate();
    localparam int unsigned WRITES = 24;
    for (int style = 0; style < 2; style++) begin
      int unsigned mark;
      wait_streams_done();
      mark = pass_log.size();
      for (int index = 0; index < WRITES; index++) begin
        axi_req_t request;
        request = make_req(
            axi_id_t'(100 + index % 5),
            pool[index%POOL_LINES],
            6'd0,
            8'd1,
            3'd5,
            (index % 2 == 0) ? 2'd1 : 2'd2
        );
        if (style == 1 && index % 3 == 0) begin
          request.addr[5] = 1'($urandom);
          request.len     = 8'd0;
        end
        send_write(request, style);
      end
      wait_pass_count(mark + WRITES, "write stream");
      check_spacing(style == 0 ? "full-line writes" : "partial writes", mark, WRITES);
      wait_done("write rate", 500);
    end
  endtask

  // Reads of one ID parked behind a miss of that ID, enough to fill the ID wait buffer and the
  // AR queue behind it.
  task automatic test_parked_rate();
    localparam axi_id_t ID = 8'd80;
    localparam int unsigned PARKED = ID_WAIT_DEPTH + ARQ_DEPTH;
    int unsigned mark;
    int unsigned first;
    wait_streams_done();
    park_next[ID] = 1'b1;
    mark = cycle;
    send_read(make_req(ID, pool[0], 6'd0, 8'd1, 3'd5, 2'd1));
    wait_passes_with_id(ID, mark, 1, "miss ahead of parked reads");
    for (int index = 1; index <= PARKED; index++) begin
      send_read(make_req(ID, pool[index], 6'(32 * (index % 2)), 8'(1 - index % 2), 3'd5, 2'd1));
    end
    repeat (40) @(negedge clk);
    if (passes_with_id(ID, mark) != 1) fail("parked read issued before its ID was released");
    wait_streams_done();
    first = pass_log.size();
    release_id(ID);
    wait_pass_count(first + PARKED, "parked reads");
    check_spacing("parked reads of one ID", first, PARKED);
    wait_done("parked reads", 500);
  endtask

  task automatic expect_reads(input axi_id_t id, input int unsigned since, input int count,
                              input string what);
    if (passes_with_id(id, since) != count) begin
      fail($sformatf(
           "%s: ID %0d issued %0d reads, expected %0d", what, id, passes_with_id(id, since), count
           ));
    end
  endtask

  // Several IDs in the ID wait buffer. A released entry that issues is followed by an older
  // entry of an ID released later, or by an entry of its own ID further up with held entries
  // between them.
  task automatic test_mixed_wait();
    localparam axi_id_t A = 8'd90;
    localparam axi_id_t B = 8'd91;
    localparam axi_id_t C = 8'd92;
    int unsigned mark;
    int unsigned first;

    // buffer A B A B, release B then A
    wait_streams_done();
    park_next[A] = 1'b1;
    park_next[B] = 1'b1;
    mark = cycle;
    send_read(make_req(A, pool[6], 6'd0, 8'd1, 3'd5, 2'd1));
    send_read(make_req(B, pool[7], 6'd0, 8'd1, 3'd5, 2'd2));
    wait_passes_with_id(A, mark, 1, "miss of ID A");
    wait_passes_with_id(B, mark, 1, "miss of ID B");
    send_read(make_req(A, pool[8], 6'd32, 8'd0, 3'd5, 2'd1));
    send_read(make_req(B, pool[9], 6'd0, 8'd1, 3'd5, 2'd1));
    send_read(make_req(A, pool[10], 6'd0, 8'd1, 3'd5, 2'd2));
    send_read(make_req(B, pool[11], 6'd16, 8'd0, 3'd5, 2'd1));
    repeat (40) @(negedge clk);
    expect_reads(A, mark, 1, "A held");
    expect_reads(B, mark, 1, "B held");
    wait_streams_done();
    first = pass_log.size();
    release_id(B);
    release_id(A);
    wait_pass_count(first + 4, "mixed IDs");
    check_spacing("wait buffer A B A B", first, 4);
    expect_reads(A, mark, 3, "A released");
    expect_reads(B, mark, 3, "B released");
    wait_done("mixed IDs", 500);

    // buffer C A B C, release C alone, then A and B
    wait_streams_done();
    park_next[A] = 1'b1;
    park_next[B] = 1'b1;
    park_next[C] = 1'b1;
    mark = cycle;
    send_read(make_req(A, pool[12], 6'd0, 8'd1, 3'd5, 2'd1));
    send_read(make_req(B, pool[13], 6'd0, 8'd1, 3'd5, 2'd1));
    send_read(make_req(C, pool[14], 6'd0, 8'd1, 3'd5, 2'd1));
    wait_passes_with_id(A, mark, 1, "miss of ID A");
    wait_passes_with_id(B, mark, 1, "miss of ID B");
    wait_passes_with_id(C, mark, 1, "miss of ID C");
    send_read(make_req(C, pool[15], 6'd0, 8'd1, 3'd5, 2'd2));
    send_read(make_req(A, pool[16], 6'd32, 8'd0, 3'd5, 2'd1));
    send_read(make_req(B, pool[17], 6'd0, 8'd1, 3'd5, 2'd1));
    send_read(make_req(C, pool[18], 6'd8, 8'd0, 3'd5, 2'd1));
    repeat (40) @(negedge clk);
    wait_streams_done();
    first = pass_log.size();
    release_id(C);
    wait_pass_count(first + 2, "ID C");
    check_spacing("wait buffer C A B C, C released", first, 2);
    repeat (30) @(negedge clk);
    expect_reads(A, mark, 1, "A held behind C");
    expect_reads(B, mark, 1, "B held behind C");
    expect_reads(C, mark, 3, "C released");
    wait_streams_done();
    first = pass_log.size();
    release_id(A);
    release_id(B);
    wait_pass_count(first + 2, "IDs A and B");
    check_spacing("wait buffer A B, both released", first, 2);
    wait_done("mixed IDs", 500);
  endtask

  // Steps offered again in the cycle after each accept. Maintenance passes are kept short here
  // so every even slot stays open.
  task automatic test_maint_rate();
    localparam int unsigned STEPS = 16;
    int unsigned mark;
    wait_streams_done();
    maint_long = 1'b0;
    mark       = pass_log.size();
    for (int index = 0; index < STEPS; index++) begin
      maint_todo.push_back('{1'(index % 2), set_t'(index), way_t'(index)});
    end
    wait_pass_count(mark + STEPS, "maintenance steps");
    check_spacing("back-to-back maintenance steps", mark, STEPS);
    wait_done("maintenance rate", 500);
    maint_long = 1'b1;
  endtask

  // A candidate held on merge full gives way, so a write behind it still issues.
  task automatic test_held_source();
    int unsigned mark;
    bit          write_seen;
    bit          maint_seen;
    full_answers = 1'b1;
    foreach (full_lines[index]) full_lines[index] = pool[12];
    foreach (full_sets[index]) full_sets[index] = set_t'(POOL_SETS + 1);
    mark = pass_log.size();
    send_read(make_req(8'd70, pool[12], 6'd0, 8'd1, 3'd5, 2'd1));
    repeat (10) @(negedge clk);
    send_write(make_req(8'd71, pool[13], 6'd0, 8'd1, 3'd5, 2'd1), 0);
    maint_todo.push_back('{1'b0, line_set(pool[14]), way_t'(3)});
    repeat (100) @(negedge clk);
    write_seen = 1'b0;
    maint_seen = 1'b0;
    for (int index = mark; index < pass_log.size(); index++) begin
      if (pass_log[index].pass.kind == PASS_READ) fail("read issued to a merge full line");
      if (pass_log[index].pass.kind == PASS_WRITE) write_seen = 1'b1;
      if (pass_log[index].pass.kind == PASS_CLEAN) maint_seen = 1'b1;
    end
    if (!write_seen || !maint_seen) begin
      fail("a held read blocked the sources behind it");
    end
    full_answers = 1'b0;
    wait_done("held source", 1000);
  endtask

  task automatic test_random(input int unsigned transactions, input bit wide_ids,
                             input bit with_reset);
    for (int index = 0; index < transactions; index++) begin
      if (chance(55)) send_read(random_req(wide_ids, 6));
      else send_write(random_req(wide_ids, 6), $urandom_range(2));
      if (chance(4)) maint_todo.push_back('{1'($urandom), set_t'($urandom), way_t'($urandom)});
      if (with_reset && index == transactions / 2) begin
        repeat ($urandom_range(300)) @(negedge clk);
        apply_reset(2 + $urandom_range(5));
        first_access_after_reset();
      end
    end
    wait_done("random", 200000);
  endtask

  // Valid from the first cycle out of reset, taken once initialization is done.
  task automatic first_access_after_reset();
    int unsigned start;
    send_read(make_req(8'd7, pool[0], 6'd0, 8'd1, 3'd5, 2'd1));
    send_write(make_req(8'd7, pool[0], 6'd0, 8'd1, 3'd5, 2'd1), 0);
    start = cycle;
    while (!init_done) begin
      @(negedge clk);
      if (cycle - start > init_cycles + 10) fail("initialization did not finish");
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("cml_req_in_tb seed %0d", seed);
    cycle       = 0;
    rst_n       = 1'b0;
    init_cycles = 20 + $urandom_range(40);
    start_phase = 1'($urandom);
    foreach (pool[index]) begin
      pool[index] = make_line(tag_t'({$urandom, $urandom}), set_t'(index % POOL_SETS));
    end
    foreach (full_lines[index]) full_lines[index] = pool[index];
    foreach (full_sets[index]) full_sets[index] = line_set(pool[index+FULL_LINES]);
    default_knobs();
    clear_models();
    apply_reset(4);

    test_latency();
    test_throughput();
    test_write_rate();
    test_parked_rate();
    test_mixed_wait();
    test_maint_rate();
    test_id_hold();
    test_w_before_aw();
    test_unsupported();
    test_held_source();

    // random traffic with backpressure, long passes, misses and tight credits
    ar_rate        = 60;
    aw_rate        = 50;
    w_rate         = 70;
    b_rate         = 60;
    maint_rate     = 50;
    long_rate      = 25;
    miss_rate      = 40;
    release_max    = 120;
    opq_drain_rate = 35;
    mshr_hold_max  = 250;
    wbq_hold_max   = 120;
    stream_rate    = 50;
    full_answers   = 1'b1;
    rotate_answers = 1'b1;
    test_random(3000, 1'b0, 1'b0);
    test_random(2000, 1'b1, 1'b0);

    // slow B and fast requests
    b_rate         = 15;
    opq_drain_rate = 80;
    test_random(1000, 1'b0, 1'b0);

    // resources held long, so every credit runs out
    b_rate         = 20;
    miss_rate      = 90;
    opq_drain_rate = 25;
    mshr_hold_max  = 3000;
    wbq_hold_max   = 1500;
    test_random(1500, 1'b1, 1'b0);
    miss_rate     = 40;
    mshr_hold_max = 250;
    wbq_hold_max  = 120;

    // reset in mid-traffic
    b_rate        = 60;
    test_random(1500, 1'b0, 1'b1);

    $display("passes %0d, error passes %0d, WDB images %0d, B %0d", passes_seen, error_passes,
             wdb_checks, b_checks);
    $display("peak use: op queue %0d of %0d, MSHR %0d of %0d, WBQ %0d of %0d", max_opq_used,
             OPQ_DEPTH, max_mshr_used, MSHRS, max_wbq_used, WBQ_ENTRIES);
    $display("passes on the last credit: MSHR %0d, WBQ %0d, op queue %0d, B %0d", last_mshr_credit,
             last_wbq_credit, last_opq_credit, last_b_credit);
    $display("cycles: AR refused %0d, ID wait buffer full %0d, candidate held %0d",
             cycles_ar_blocked, wait_full_cycles, held_candidates);
    $display("PASS cml_req_in_tb");
    $finish(0);
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
  end

endmodule
