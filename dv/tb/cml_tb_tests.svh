// Shared tasks and tests, as class methods so that each is compiled once rather than inlined.
class cml_tb_runner;

  // STROBE PATTERNS
  localparam int STRB_FULL = 0;
  localparam int STRB_RANDOM = 1;
  localparam int STRB_NONE = 2;
  localparam int STRB_WORDS = 3;

  // ADDRESSES
  function line_addr_t line_at(input int unsigned set, input int unsigned k);
    return tb_line_of((tag_high << 12) | 64'(k), set % SETS);
  endfunction

  function int unsigned set_at(input int unsigned i);
    return (set_base + i * 37) % SETS;
  endfunction

  function axi_id_t rand_id();
    return axi_id_t'($urandom());
  endfunction

  // TRANSACTIONS
  function cml_axi_txn read_txn(input line_addr_t line, input int half, input int len,
                                input logic [1:0] burst, input axi_id_t id);
    cml_axi_txn t;
    t = new();
    t.is_write = 0;
    t.id = id;
    t.addr = tb_addr_of(line) | (ADDR_W'(half) << 5);
    t.len = LEN_W'(len);
    t.burst = burst;
    return t;
  endfunction

  function logic [STRB_W-1:0] strobe(input int kind);
    logic [STRB_W-1:0] mask;
    case (kind)
      STRB_FULL: mask = '1;
      STRB_NONE: mask = '0;
      STRB_WORDS: begin
        mask = '0;
        for (int w = 0; w < WORDS_PER_BEAT; w++) if ($urandom_range(1) == 1) mask[8*w+:8] = 8'hFF;
      end
      default:   mask = STRB_W'($urandom());
    endcase
    return mask;
  endfunction

  function void fill_beats(input cml_axi_txn t, input int kind);
    logic [STRB_W-1:0] mask;
    t.wdata.delete();
    t.wstrb.delete();
    for (int i = 0; i <= int'(t.len); i++) begin
      mask = strobe(kind);
      // Bytes below an unaligned start address are not strobed, as AXI requires.
      if (i == 0 && t.burst == BURST_INCR) mask &= ~((STRB_W'(1) << t.addr[4:0]) - 1);
      t.wdata.push_back(rand_beat());
      t.wstrb.push_back(mask);
    end
  endfunction

  function cml_axi_txn write_txn(input line_addr_t line, input int half, input int len,
                                 input logic [1:0] burst, input axi_id_t id, input int kind);
    cml_axi_txn t;
    t = read_txn(line, half, len, burst, id);
    t.is_write = 1;
    fill_beats(t, kind);
    return t;
  endfunction

  localparam int UNSUPPORTED_KINDS = 13;

  function void make_unsupported(input cml_axi_txn t, input int kind);
    t.addr[5:0] = '0;
    t.size = AXI_SIZE_32B;
    t.burst = BURST_INCR;
    case (kind)
      0: begin
        t.size = 3'd4;
        t.len  = 0;
      end
      1: begin
        t.size = 3'd3;
        t.len  = 1;
      end
      2: begin
        t.size = 3'd6;
        t.len  = 0;
      end
      3: begin
        t.burst = BURST_FIXED;
        t.len   = 0;
      end
      4: begin
        t.burst = 2'd3;
        t.len   = 0;
      end
      5: t.len = 2;
      6: t.len = 3;
      7: t.len = 7;
      8: begin
        t.burst = BURST_WRAP;
        t.len   = 0;
      end
      9: begin
        t.burst = BURST_WRAP;
        t.len = 1;
        t.addr[4:0] = 5'd8;
      end
      10: begin
        t.burst = BURST_WRAP;
        t.len   = 3;
      end
      11: begin
        t.len = 1;
        t.addr[5] = 1'b1;
      end
      default: t.len = 15;
    endcase
  endfunction

  // Random request of a supported shape, or of an unsupported one.
  function cml_axi_txn random_txn(input line_addr_t line, input bit write, input bit unsupported,
                                  input axi_id_t id);
    cml_axi_txn t;
    int pick;
    t = read_txn(line, 0, 1, BURST_INCR, id);
    t.is_write = write;
    t.lock = ($urandom_range(9) == 0);
    t.cache = 4'($urandom());
    t.prot = 3'($urandom());
    if (unsupported) begin
      make_unsupported(t, $urandom_range(UNSUPPORTED_KINDS - 1));
    end else begin
      case ($urandom_range(
          2
      ))
        0: begin
          t.burst = BURST_INCR;
          t.len = 1;
          t.addr[4:0] = ($urandom_range(3) == 0) ? 5'($urandom()) : 5'd0;
        end
        1: begin
          t.burst = BURST_WRAP;
          t.len = 1;
          t.addr[5] = 1'($urandom());
        end
        default: begin
          t.burst = BURST_INCR;
          t.len = 0;
          t.addr[5] = 1'($urandom());
          t.addr[4:0] = ($urandom_range(3) == 0) ? 5'($urandom()) : 5'd0;
        end
      endcase
    end
    if (write) begin
      pick = $urandom_range(99);
      fill_beats(t,
                 (pick < 40) ? STRB_FULL : (pick < 80) ? STRB_RANDOM : (pick < 95) ? STRB_WORDS :
                                                                                 STRB_NONE);
    end
    return t;
  endfunction

  // ISSUE AND WAIT
  task issue(input cml_axi_txn t);
    line_addr_t line;
    line = t.line();
    if (!model.known(line)) model.touch(line, u_mem.peek_data(line), u_mem.peek_poison(line));
    u_axi.push(t);
  endtask

  task wait_txn(input cml_axi_txn t);
    while (!(t.checked || t.aborted)) @(posedge clk);
  endtask

  task wait_all(input cml_axi_txn list[$]);
    foreach (list[i]) wait_txn(list[i]);
  endtask

  task throttle(input int unsigned limit);
    while (u_axi.pending() >= limit) @(posedge clk);
  endtask

  // Waits until no fill is outstanding and the trackers have had time to finish.
  task settle();
    repeat (4) @(posedge clk);
    while (u_mem.rd_list.size() > 0) @(posedge clk);
    repeat (24) @(posedge clk);
    @(negedge clk);
  endtask

  task drain(input longint limit = 400000);
    longint start;
    int quiet;
    start = cycle_count;
    quiet = 0;
    while (quiet < 64) begin
      @(posedge clk);
      if (u_axi.pending() == 0 && u_mem.idle()) quiet++;
      else quiet = 0;
      if (cycle_count - start > limit) begin
        tb_fail($sformatf(
                "traffic did not drain in %0d cycles (%0d slave requests, memory idle %0d)",
                limit,
                u_axi.pending(),
                u_mem.idle()
                ));
      end
    end
    @(negedge clk);
    if (model.seq_mode && model.exp_wb.size() > 0) begin
      tb_fail($sformatf(
              "predicted write-back of line %010h never arrived (%0d missing)",
              model.exp_wb[0].line,
              model.exp_wb.size()
              ));
    end
  endtask

  // One request at a time, with the victim, the write-back and the AR predicted.
  task seq(input cml_axi_txn t);
    seq_prediction_t p;
    line_addr_t line;
    int ar_base;
    int ar_seen;
    int need;
    line = t.line();
    if (!model.known(line)) model.touch(line, u_mem.peek_data(line), u_mem.peek_poison(line));
    p = model.seq_access(t);
    ar_base = u_mem.ar_log.size();
    u_axi.push(t);
    wait_txn(t);
    settle();
    ar_seen = u_mem.ar_log.size() - ar_base;
    for (int i = ar_base; i < u_mem.ar_log.size(); i++) begin
      if (u_mem.ar_log[i].line != line) begin
        tb_fail($sformatf("%s: unexpected AR for line %010h", t.describe(), u_mem.ar_log[i].line));
      end
    end
    if (p.in_wbq) need = (model.wbq_pending.exists(line) && model.wbq_pending[line] > 0) ? 0 : -1;
    else need = int'(p.expect_ar);
    if (ar_seen > 1 || (need >= 0 && ar_seen != need)) begin
      tb_fail($sformatf(
              "%s: %0d ARs on the master port, predicted %0d (%s, line in WBQ %0d)",
              t.describe(),
              ar_seen,
              need,
              pick(
                  p.miss, "miss", "hit"
              ),
              p.in_wbq
              ));
    end
  endtask

  // REGISTERS
  task reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    u_apb.access(1, addr, data, rdata, err);
    if (err) tb_fail($sformatf("APB write of %08h to %03h got PSLVERR", data, addr));
  endtask

  task reg_read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    u_apb.access(0, addr, '0, data, err);
    if (err) tb_fail($sformatf("APB read of %03h got PSLVERR", addr));
  endtask

  task reg_expect(input logic [11:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== expected) begin
      tb_fail($sformatf("%s: register %03h reads %08h, expected %08h", what, addr, data, expected));
    end
  endtask

  // Search off and sweep off, so victims follow plain RRIP and can be predicted exactly.
  task predictable();
    reg_write(REG_CTRL, 32'h1);
    reg_write(REG_SWEEP, 32'h0);
    model.search_enable = 0;
    model.seq_mode = 1;
  endtask

  task clean_all(input bit expect_fail = 0);
    logic [31:0] status;
    longint start;
    longint limit;
    if (model.seq_mode) model.seq_clean_all();
    start = cycle_count;
    reg_write(REG_CLEANALL_CTRL, 32'h1);
    limit = longint'(SETS) * (128 + memory_latency()) + 64;
    forever begin
      reg_read(REG_CLEANALL_STATUS, status);
      if (!status[0] && status[1]) break;
      if (cycle_count - start > limit) begin
        tb_fail($sformatf("clean-all not done after %0d cycles (status %08h)", limit, status));
      end
    end
    if (status[2] != expect_fail) tb_fail($sformatf("clean-all FAIL bit %0d", status[2]));
  endtask

  task setway_start(input int unsigned set, input int unsigned way, input bit invalidate);
    logic [31:0] command;
    if (model.seq_mode) model.seq_maintain(set, way, invalidate, 0);
    command = '0;
    command[10:0] = 11'(set);
    command[19:16] = 4'(way);
    command[24] = invalidate;
    command[31] = 1'b1;
    reg_write(REG_SETWAY_CTRL, command);
  endtask

  task setway_wait(input int unsigned set, input int unsigned way);
    logic [31:0] status;
    longint start;
    start = cycle_count;
    forever begin
      reg_read(REG_SETWAY_STATUS, status);
      if (!status[0]) break;
      if (cycle_count - start > 256 + 3 * memory_latency() + 64) begin
        tb_fail($sformatf("set/way operation on set %0d way %0d still busy", set, way));
      end
    end
  endtask

  task setway(input int unsigned set, input int unsigned way, input bit invalidate);
    setway_start(set, way, invalidate);
    setway_wait(set, way);
  endtask

  // RESET
  task reset_slice(input int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    process_events();
    model.reset();
    hint_pending.delete();
    rst_n <= 1'b1;
    release_cycle = cycle_count + 1;
    u_axi.last_progress = cycle_count;
    u_mem.last_progress = cycle_count;
    // AXI lets a master raise valid only after the first edge with reset high.
    @(posedge clk);
  endtask

  task wait_init();
    while (init_cycle() < int'(SETS) + 8) @(posedge clk);
  endtask

  // END OF TEST
  task final_check(input bit flush);
    line_addr_t keys [$];
    cml_axi_txn reads[$];
    cml_axi_txn t;
    drain();
    foreach (model.lines[line]) keys.push_back(line);
    foreach (keys[i]) begin
      t = read_txn(keys[i], 0, 1, BURST_INCR, rand_id());
      if (model.seq_mode) begin
        seq(t);
      end else begin
        throttle(16);
        issue(t);
        reads.push_back(t);
      end
    end
    wait_all(reads);
    drain();
    if (flush) begin
      clean_all();
      drain();
      foreach (keys[i]) begin
        model.check_memory(keys[i], u_mem.peek_data(keys[i]), u_mem.peek_poison(keys[i]));
      end
    end
    if (hint_check) begin
      if (!model.seq_mode && hint_pending.size() > 0) begin
        tb_fail($sformatf("%0d outgoing hints with no write-back", hint_pending.size()));
      end
      if (model.seq_mode && model.exp_hint.size() > 0) begin
        tb_fail($sformatf("%0d predicted hints never seen", model.exp_hint.size()));
      end
    end
    tb_note($sformatf(
            "final check: %0d lines read back%s",
            keys.size(),
            pick(
                flush, " and compared in memory after clean-all", ""
            )
            ));
  endtask

  // RANDOM TRAFFIC
  typedef struct {
    int unsigned requests;
    int unsigned write_pct;
    int unsigned unsupported_pct;
    int unsigned outstanding;
    int unsigned sets;
    int unsigned lines_per_set;
    int unsigned id_pool;
  } traffic_t;

  bit traffic_stop = 0;
  bit traffic_done = 0;
  bit traffic_pause = 0;  // no new request while set
  int fenced_set = -1;  // set that gets no new request

  task random_traffic(input traffic_t cfg);
    axi_id_t pool[$];
    cml_axi_txn t;
    line_addr_t line;
    for (int i = 0; i < cfg.id_pool; i++) pool.push_back(rand_id());
    for (int n = 0; n < cfg.requests && !traffic_stop; n++) begin
      throttle(cfg.outstanding);
      while (traffic_pause && !traffic_stop) @(posedge clk);
      if (traffic_stop) break;
      do begin
        if ($urandom_range(19) == 0) line = line_at($urandom(), $urandom_range(4095));
        else
          line = line_at(
              set_at($urandom_range(cfg.sets - 1)), $urandom_range(cfg.lines_per_set - 1)
          );
      end while (fenced_set >= 0 && tb_set_of(
          line
      ) == fenced_set);
      t = random_txn(
          line,
          $urandom_range(
              99
          ) < cfg.write_pct,
          $urandom_range(
              99
          ) < cfg.unsupported_pct,
          ($urandom_range(
              9
          ) < 7) ? pool[$urandom_range(
              pool.size()-1)] : rand_id()
      );
      issue(t);
      if ($urandom_range(3) == 0) repeat ($urandom_range(6)) @(posedge clk);
    end
  endtask

  task random_knobs(input bit heavy);
    u_axi.r_ready_pct = heavy ? $urandom_range(25, 70) : $urandom_range(60, 100);
    u_axi.b_ready_pct = heavy ? $urandom_range(25, 70) : $urandom_range(60, 100);
    u_axi.ar_gap_pct = $urandom_range(0, 30);
    u_axi.aw_gap_pct = $urandom_range(0, 30);
    u_axi.w_gap_pct = $urandom_range(0, 30);
    u_axi.w_early = ($urandom_range(1) == 1);
    u_mem.rd_latency = $urandom_range(0, heavy ? 120 : 60);
    u_mem.rd_jitter = $urandom_range(0, 20);
    u_mem.b_latency = $urandom_range(0, heavy ? 120 : 40);
    u_mem.b_jitter = $urandom_range(0, 20);
    u_mem.ar_ready_pct = heavy ? $urandom_range(30, 80) : $urandom_range(70, 100);
    u_mem.aw_ready_pct = heavy ? $urandom_range(30, 80) : $urandom_range(70, 100);
    u_mem.w_ready_pct = heavy ? $urandom_range(30, 80) : $urandom_range(70, 100);
    u_mem.r_gap_pct = $urandom_range(0, heavy ? 40 : 15);
    u_mem.b_gap_pct = $urandom_range(0, heavy ? 40 : 15);
    u_mem.r_interleave = $urandom_range(3) != 0;
    tb_note($sformatf(
            "knobs: R ready %0d%% B ready %0d%% W early %0d, memory latency %0d+%0d B %0d+%0d ready %0d/%0d/%0d%%",
            u_axi.r_ready_pct,
            u_axi.b_ready_pct,
            u_axi.w_early,
            u_mem.rd_latency,
            u_mem.rd_jitter,
            u_mem.b_latency,
            u_mem.b_jitter,
            u_mem.ar_ready_pct,
            u_mem.aw_ready_pct,
            u_mem.w_ready_pct
            ));
  endtask

  task quiet_knobs();
    u_axi.r_ready_pct = 100;
    u_axi.b_ready_pct = 100;
    u_axi.ar_gap_pct = 0;
    u_axi.aw_gap_pct = 0;
    u_axi.w_gap_pct = 0;
    u_axi.r_stall = 0;
    u_axi.b_stall = 0;
    u_mem.ar_ready_pct = 100;
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct = 100;
    u_mem.r_gap_pct = 0;
    u_mem.b_gap_pct = 0;
    u_mem.ar_stall = 0;
    u_mem.aw_stall = 0;
    u_mem.w_stall = 0;
  endtask

  // Reads count new lines into a set, one at a time
  task fill_set(input int unsigned set, input int unsigned first, input int unsigned count);
    for (int k = first; k < first + count; k++) begin
      seq(read_txn(line_at(set, k), 0, 1, BURST_INCR, rand_id()));
    end
  endtask

  // TESTS
  task test_smoke();
    line_addr_t a;
    line_addr_t b;
    line_addr_t c;
    predictable();
    bound_on = 1;
    a = line_at(set_at(0), 0);
    b = line_at(set_at(0), 1);
    c = line_at(set_at(1), 0);
    seq(read_txn(a, 0, 1, BURST_INCR, 8'h01));
    seq(read_txn(a, 1, 1, BURST_WRAP, 8'h01));
    seq(write_txn(b, 0, 1, BURST_INCR, 8'h02, STRB_FULL));
    seq(read_txn(b, 0, 1, BURST_INCR, 8'h03));
    seq(write_txn(a, 0, 0, BURST_INCR, 8'h02, STRB_RANDOM));
    seq(read_txn(a, 0, 1, BURST_WRAP, 8'h01));
    seq(write_txn(c, 1, 0, BURST_INCR, 8'h04, STRB_RANDOM));
    seq(read_txn(c, 1, 0, BURST_INCR, 8'h05));
    seq(read_txn(c, 0, 0, BURST_INCR, 8'h05));
    final_check(1);
  endtask

  task test_rd_hit_latency();
    line_addr_t a;
    cml_axi_txn t;
    longint worst;
    longint latency;
    predictable();
    bound_on = 1;
    a = line_at(set_at(0), 0);
    seq(read_txn(a, 0, 1, BURST_INCR, 8'h11));
    worst = 0;
    for (int i = 0; i < 8; i++) begin
      repeat (20) @(posedge clk);
      t = (i % 2 == 1) ? read_txn(a, 1, 1, BURST_WRAP, rand_id()) :
          read_txn(a, 0, 1, BURST_INCR, rand_id());
      seq(t);
      latency = t.t_first - t.t_addr;
      if (latency > worst) worst = latency;
      if (t.t_addr != t.t_offer) begin
        tb_fail($sformatf("idle slice took an AR offered at %0d only at %0d", t.t_offer, t.t_addr));
      end
    end
    $display("figure rd_hit_latency_cycles %0d", worst);
    if (worst > 14) tb_fail($sformatf("read-hit latency %0d cycles, target 14", worst));
    final_check(0);
  endtask

  // Warms lines in distinct sets, then streams hits and returns the R busy percentage.
  task hit_stream(input bit same_id, input bit alternate, input int count, output real busy);
    line_addr_t lines[$];
    cml_axi_txn warm[$];
    cml_axi_txn stream[$];
    cml_axi_txn t;
    int ar_base;
    longint first;
    longint last;
    int beats;
    quiet_knobs();
    bound_on = 1;
    for (int i = 0; i < 128; i++) lines.push_back(line_at(set_at(i), 0));
    foreach (lines[i]) begin
      t = read_txn(lines[i], 0, 1, BURST_INCR, rand_id());
      throttle(16);
      issue(t);
      warm.push_back(t);
    end
    wait_all(warm);
    drain();
    ar_base = u_mem.ar_log.size();
    for (int i = 0; i < count; i++) begin
      if (alternate && i % 2 == 0)
        t = read_txn(lines[$urandom_range(127)], 1, 1, BURST_WRAP, 8'h00);
      else begin
        // Two-beat shapes that read beat 0 first
        t = read_txn(
            lines[$urandom_range(
                127
            )],
            0,
            1,
            ($urandom_range(
                1
            ) == 1) ? BURST_WRAP : BURST_INCR,
            8'h00
        );
        if (t.burst == BURST_INCR) t.addr[4:0] = 5'($urandom());
      end
      t.id = same_id ? 8'h5A : rand_id();
      issue(t);
      stream.push_back(t);
    end
    wait_all(stream);
    first = stream[0].t_first;
    last  = 0;
    beats = 0;
    foreach (stream[i]) begin
      if (stream[i].t_first < first) first = stream[i].t_first;
      if (stream[i].t_last > last) last = stream[i].t_last;
      beats += stream[i].rdata.size();
    end
    busy = 100.0 * beats / real'(last - first + 1);
    if (u_mem.ar_log.size() != ar_base) begin
      tb_fail($sformatf("%0d fills during an all-hit stream", u_mem.ar_log.size() - ar_base));
    end
  endtask

  task test_rd_hit_stream_busy();
    real busy;
    hit_stream(0, 0, 1000, busy);
    $display("figure rd_busy_percent %0.1f", busy);
    if (busy < 90.0) tb_fail($sformatf("R busy %0.1f%%, target 90%%", busy));
    final_check(0);
  endtask

  task test_same_id_hit_stream();
    real busy;
    hit_stream(1, 0, 600, busy);
    $display("figure rd_busy_same_id_percent %0.1f", busy);
    if (busy < 90.0) tb_fail($sformatf("R busy %0.1f%% with one ARID, target 90%%", busy));
    final_check(0);
  endtask

  task test_wrap_incr_alternate();
    real busy;
    hit_stream(0, 1, 600, busy);
    $display("figure rd_busy_wrap_incr_percent %0.1f", busy);
    final_check(0);
  endtask

  task test_unsupported_requests();
    line_addr_t a;
    line_addr_t fresh;
    cml_axi_txn t;
    cml_axi_txn group[$];
    int aw_base;
    predictable();
    bound_on = 1;
    a = line_at(set_at(0), 0);
    fresh = line_at(set_at(1), 0);
    seq(write_txn(a, 0, 1, BURST_INCR, 8'h21, STRB_FULL));
    aw_base = u_mem.aw_count;
    for (int kind = 0; kind < UNSUPPORTED_KINDS; kind++) begin
      for (int write = 0; write < 2; write++) begin
        t = read_txn((kind % 2 == 1) ? a : fresh, 0, 1, BURST_INCR, rand_id());
        t.is_write = (write == 1);
        make_unsupported(t, kind);
        if (t.is_write) fill_beats(t, STRB_RANDOM);
        seq(t);
      end
    end
    t = read_txn(a, 0, 0, BURST_INCR, 8'h22);
    t.len = 8'd255;
    seq(t);

    // Responses keep their place in the ID order
    group.push_back(read_txn(a, 0, 1, BURST_INCR, 8'h33));
    t = read_txn(a, 0, 1, BURST_INCR, 8'h33);
    make_unsupported(t, 6);
    group.push_back(t);
    group.push_back(read_txn(a, 1, 1, BURST_WRAP, 8'h33));
    t = write_txn(a, 0, 0, BURST_INCR, 8'h33, STRB_RANDOM);
    make_unsupported(t, 3);
    fill_beats(t, STRB_RANDOM);
    group.push_back(t);
    group.push_back(write_txn(a, 1, 0, BURST_INCR, 8'h33, STRB_RANDOM));
    t = read_txn(a, 0, 0, BURST_INCR, 8'h33);
    make_unsupported(t, 0);
    group.push_back(t);
    foreach (group[i]) begin
      void'(model.seq_access(group[i]));
      issue(group[i]);
    end
    wait_all(group);
    settle();

    // Exclusive accesses are normal accesses
    t = read_txn(a, 0, 1, BURST_INCR, 8'h44);
    t.lock = 1;
    seq(t);
    t = write_txn(a, 1, 0, BURST_INCR, 8'h44, STRB_RANDOM);
    t.lock = 1;
    seq(t);
    seq(read_txn(a, 0, 1, BURST_INCR, 8'h45));

    if (u_mem.aw_count != aw_base) tb_fail("write-back after unsupported requests");
    reg_expect(REG_ERR_INFO, 32'h0, "no error log entry for unsupported requests");
    reg_expect(REG_ERR_COUNT, 32'h0, "no error count for unsupported requests");
    reg_expect(REG_IRQ_STATUS, 32'h0, "no interrupt for unsupported requests");
    final_check(1);
  endtask

  task test_victim_fence_r_stall();
    int unsigned set;
    cml_axi_txn t;
    cml_axi_txn group[$];
    seq_prediction_t p;
    int ar_base;
    int way;
    line_addr_t line;
    predictable();
    u_mem.rd_latency = 0;
    set = set_at(0);
    fill_set(set, 0, 16);
    fill_set(set, 0, 16);

    // Queued hits on the way that the next miss takes
    u_axi.r_stall = 1;
    ar_base = u_mem.ar_log.size();
    for (int j = 0; j < 3; j++) begin
      t = read_txn(line_at(set, 0), j % 2, 1, (j % 2 == 1) ? BURST_WRAP : BURST_INCR, rand_id());
      void'(model.seq_access(t));
      issue(t);
      group.push_back(t);
    end
    t = read_txn(line_at(set, 16), 0, 1, BURST_INCR, rand_id());
    p = model.seq_access(t);
    if (p.victim_way != 0) tb_fail($sformatf("test setup: predicted victim way %0d", p.victim_way));
    issue(t);
    group.push_back(t);
    repeat (150) @(posedge clk);
    u_axi.r_stall = 0;
    wait_all(group);
    settle();
    if (u_mem.ar_log.size() != ar_base + 1 || u_mem.ar_log[ar_base].line != line_at(set, 16)) begin
      tb_fail("expected exactly one fill, for the missing line");
    end
    seq(read_txn(line_at(set, 0), 0, 1, BURST_INCR, rand_id()));

    // Same with a clean-and-invalidate victim read
    line = line_at(set, 5);
    way  = model.find_way(set, line);
    seq(write_txn(line, 0, 1, BURST_INCR, rand_id(), STRB_FULL));
    group.delete();
    u_axi.r_stall = 1;
    for (int j = 0; j < 2; j++) begin
      t = read_txn(line, 0, 1, BURST_INCR, rand_id());
      void'(model.seq_access(t));
      issue(t);
      group.push_back(t);
    end
    repeat (20) @(posedge clk);
    // The victim read queues behind the stalled reads, so BUSY can only fall after R moves.
    setway_start(set, way, 1);
    ar_base = u_mem.ar_log.size();
    t = read_txn(line_at(set, 17), 0, 1, BURST_INCR, rand_id());
    p = model.seq_access(t);
    if (p.victim_way != way) tb_fail("test setup: invalidated way not predicted as victim");
    issue(t);
    group.push_back(t);
    repeat (150) @(posedge clk);
    u_axi.r_stall = 0;
    setway_wait(set, way);
    wait_all(group);
    settle();
    foreach (u_mem.ar_log[i]) begin
      if (i >= ar_base && u_mem.ar_log[i].line != line_at(set, 17)) begin
        tb_fail($sformatf("unexpected fill of line %010h", u_mem.ar_log[i].line));
      end
    end
    final_check(1);
  endtask

  task test_wbq_forward();
    int unsigned set;
    line_addr_t d;
    line_addr_t f;
    seq_prediction_t p;
    cml_axi_txn t;
    predictable();
    u_mem.aw_stall = 1;
    set = set_at(0);
    d = line_at(set, 0);
    f = line_at(set, 1);
    seq(write_txn(d, 0, 1, BURST_INCR, 8'h10, STRB_FULL));
    seq(write_txn(f, 1, 0, BURST_INCR, 8'h10, STRB_RANDOM));
    fill_set(set, 2, 14);

    // Evict D, then read it back while its write-back is stalled
    t = read_txn(line_at(set, 16), 0, 1, BURST_INCR, rand_id());
    seq(t);
    if (model.find_way(set, d) >= 0) tb_fail("test setup: D was not evicted");
    seq(read_txn(d, 1, 1, BURST_WRAP, rand_id()));

    // Evict F, then write part of it while its write-back is stalled
    for (int k = 17; k < 60 && model.find_way(set, f) >= 0; k++) begin
      seq(read_txn(line_at(set, k), 0, 1, BURST_INCR, rand_id()));
    end
    if (model.find_way(set, f) >= 0) tb_fail("test setup: F was not evicted");
    seq(write_txn(f, 0, 0, BURST_INCR, rand_id(), STRB_RANDOM));
    seq(read_txn(f, 0, 1, BURST_INCR, rand_id()));
    if (u_mem.aw_count != 0) tb_fail("write-back passed a stalled AW channel");
    u_mem.aw_stall = 0;
    final_check(1);
  endtask

  task test_evict_refill_reevict();
    int unsigned set;
    line_addr_t x;
    int k;
    predictable();
    for (int point = 0; point < 6; point++) begin
      set = set_at(point);
      x = line_at(set, 0);
      u_mem.aw_stall = 1;
      seq(write_txn(x, 0, 1, BURST_INCR, rand_id(), STRB_FULL));
      fill_set(set, 1, 15);
      seq(read_txn(line_at(set, 16), 0, 1, BURST_INCR, rand_id()));
      if (model.find_way(set, x) >= 0) tb_fail("test setup: X was not evicted");
      if (point == 0) u_mem.aw_stall = 0;
      seq(read_txn(x, 0, 1, BURST_INCR, rand_id()));
      if (point == 1) u_mem.aw_stall = 0;
      seq(write_txn(x, 1, 0, BURST_INCR, rand_id(), STRB_RANDOM));
      if (point == 2) u_mem.aw_stall = 0;
      k = 17;
      while (model.find_way(
          set, x
      ) >= 0) begin
        seq(read_txn(line_at(set, k), 0, 1, BURST_INCR, rand_id()));
        k++;
        if (k > 80) tb_fail("test setup: X was not evicted a second time");
      end
      if (point == 3) u_mem.aw_stall = 0;
      seq(read_txn(x, 1, 1, BURST_WRAP, rand_id()));
      if (point == 4) u_mem.aw_stall = 0;
      seq(read_txn(x, 0, 0, BURST_INCR, rand_id()));
      u_mem.aw_stall = 0;
      drain();
      tb_note($sformatf("release point %0d: %0d write-backs so far", point, u_mem.wb_count));
    end
    final_check(1);
  endtask

  task test_wbq_pin_b_race();
    int unsigned set;
    int unsigned busy_set;
    int busy_k;
    line_addr_t x;
    cml_axi_txn tr;
    cml_axi_txn tw;
    cml_axi_txn group[$];
    seq_prediction_t p;
    longint base;
    int ar_base;
    int ar_seen;
    longint b_time;
    string source;
    predictable();
    busy_set = set_at(200);
    for (int k = 0; k < 16; k++)
      seq(write_txn(line_at(busy_set, k), 0, 1, BURST_INCR, rand_id(), STRB_FULL));
    busy_k = 16;
    for (int offset = -6; offset <= 14; offset++) begin
      set = set_at(offset + 10);
      x   = line_at(set, 0);
      seq(write_txn(x, 0, 1, BURST_INCR, rand_id(), STRB_FULL));
      fill_set(set, 1, 15);
      u_mem.b_hold[x] = 1;
      seq(read_txn(line_at(set, 16), 0, 1, BURST_INCR, rand_id()));
      if (model.find_way(set, x) >= 0) tb_fail("test setup: X was not evicted");
      base = cycle_count;
      while (model.lines[x].wb_last == 0) begin
        @(posedge clk);
        if (cycle_count - base > 4000) tb_fail("write-back of X never reached memory");
      end

      // Race the held B against the lookup of a miss to X, with evictions behind it
      group.delete();
      tr = read_txn(x, 0, 1, BURST_INCR, rand_id());
      p = model.seq_access(tr);
      ar_base = u_mem.ar_log.size();
      base = cycle_count + 10;
      fork
        begin
          while (cycle_count < base) @(posedge clk);
          issue(tr);
          @(posedge clk);
          for (int j = 0; j < 4; j++) begin
            tw = write_txn(line_at(busy_set, busy_k), 0, 1, BURST_INCR, rand_id(), STRB_FULL);
            busy_k++;
            void'(model.seq_access(tw));
            issue(tw);
            group.push_back(tw);
          end
        end
        begin
          while (cycle_count < base + 2 + longint'(offset)) @(posedge clk);
          u_mem.b_hold[x] = 0;
        end
      join
      group.push_back(tr);
      wait_all(group);
      settle();
      b_time  = model.wbq_last_b.exists(x) ? model.wbq_last_b[x] : -1;
      ar_seen = 0;
      for (int i = ar_base; i < u_mem.ar_log.size(); i++) if (u_mem.ar_log[i].line == x) ar_seen++;
      if (ar_seen > 1 || (ar_seen == 1 && (b_time < 0 || b_time > tr.t_last))) begin
        tb_fail($sformatf("miss to X sent %0d ARs with its write-back B at %0d", ar_seen, b_time));
      end
      if (ar_seen > 0) source = "filled from memory";
      else source = "filled from the write-back buffer";
      tb_note($sformatf(
              "B offset %0d: B at AR handshake plus %0d, %s", offset, b_time - tr.t_addr, source));
    end
    final_check(1);
  endtask

  task test_id_wait_buffer_full();
    line_addr_t hits[$];
    cml_axi_txn warm[$];
    cml_axi_txn misses[$];
    cml_axi_txn fresh[$];
    cml_axi_txn all[$];
    cml_axi_txn t;
    axi_id_t ids[$];
    longint first_fill;
    traffic_t cfg;
    quiet_knobs();
    bound_on = 1;
    u_mem.rd_latency = 120;
    for (int i = 0; i < 32; i++) hits.push_back(line_at(set_at(i), 0));
    foreach (hits[i]) begin
      t = read_txn(hits[i], 0, 1, BURST_INCR, rand_id());
      issue(t);
      warm.push_back(t);
    end
    wait_all(warm);
    drain();
    for (int i = 0; i < 24; i++) ids.push_back(axi_id_t'(128 + i));

    for (int round = 0; round < 2; round++) begin
      int held;
      held = 4 + round;
      misses.delete();
      fresh.delete();
      all.delete();
      for (int i = 0; i < held; i++) begin
        t = read_txn(line_at(set_at(40 + i + 8 * round), 1), 0, 1, BURST_INCR, ids[i]);
        issue(t);
        misses.push_back(t);
        all.push_back(t);
      end
      for (int i = 0; i < held; i++) begin
        t = read_txn(hits[i], 1, 1, BURST_WRAP, ids[i]);
        issue(t);
        all.push_back(t);
      end
      for (int i = 0; i < 8; i++) begin
        t = read_txn(hits[8+i], 0, 1, BURST_INCR, ids[8+i]);
        issue(t);
        fresh.push_back(t);
        all.push_back(t);
      end
      wait_all(all);
      first_fill = misses[0].t_first;
      foreach (misses[i]) if (misses[i].t_first < first_fill) first_fill = misses[i].t_first;
      foreach (fresh[i]) begin
        if (held <= ID_WAIT_DEPTH && fresh[i].t_last > first_fill) begin
          tb_fail($sformatf(
                  "%s behind %0d ID-held reads waited for a fill (done %0d, first fill %0d)",
                  fresh[i].describe(),
                  held,
                  fresh[i].t_last,
                  first_fill
                  ));
        end
      end
      tb_note($sformatf(
              "%0d held reads: last fresh-ID hit done at %0d, first fill at %0d",
              held,
              fresh[fresh.size()-1].t_last,
              first_fill
              ));
      drain();
    end

    // Miss-heavy random reads with few IDs
    u_mem.rd_latency = 52;
    cfg.requests = 600;
    cfg.write_pct = 0;
    cfg.unsupported_pct = 0;
    cfg.outstanding = 40;
    cfg.sets = 64;
    cfg.lines_per_set = 40;
    cfg.id_pool = 6;
    random_traffic(cfg);
    final_check(0);
  endtask

  task test_miss_stream_bandwidth();
    cml_axi_txn stream[$];
    cml_axi_txn t;
    int ar_base;
    longint first;
    longint last;
    real bytes_per_cycle;
    quiet_knobs();
    bound_on = 1;
    u_mem.rd_latency = 52;
    u_mem.rd_jitter = 0;
    ar_base = u_mem.ar_log.size();
    for (int i = 0; i < 1024; i++) begin
      t = read_txn(line_at(set_at(i), i / SETS), 0, 1, BURST_INCR, rand_id());
      issue(t);
      stream.push_back(t);
    end
    wait_all(stream);
    first = u_mem.ar_log[ar_base].t_ar;
    last = u_mem.last_r;
    bytes_per_cycle = 64.0 * (u_mem.ar_log.size() - ar_base) / real'(last - first + 1);
    $display("figure fill_bytes_per_cycle %0.2f", bytes_per_cycle);
    $display("figure fill_gbytes_per_s %0.2f", bytes_per_cycle * 0.4);
    if (u_mem.ar_log.size() - ar_base != 1024) begin
      tb_fail($sformatf("%0d fills for 1024 distinct misses", u_mem.ar_log.size() - ar_base));
    end
    final_check(0);
  endtask

  // Slave R beats over the window between the skip-th and the last but skip-th RLAST
  function real r_busy_steady(input cml_axi_txn stream[$], input int skip, output longint start,
                              output longint stop);
    longint done[$];
    int beats;
    foreach (stream[i]) done.push_back(stream[i].t_last);
    done.sort();
    start = done[skip];
    stop  = done[done.size()-1-skip];
    beats = 0;
    foreach (stream[i]) begin
      if (stream[i].t_first > start && stream[i].t_first <= stop) beats++;
      if (stream[i].len > 0 && stream[i].t_last > start && stream[i].t_last <= stop) beats++;
    end
    return 100.0 * real'(beats) / real'(stop - start);
  endfunction

  // Cycles with no free tracker while a read is open at the slave port, counted while set
  bit tracker_counting = 0;
  longint tracker_wait = 0;

  task count_tracker_wait();
    tracker_wait = 0;
    tracker_counting = 1;
    fork
      while (tracker_counting) begin
        @(posedge clk);
        if (u_axi.rd_out.size() > 0 && u_dut.u_mshr.o_free_count == 0) tracker_wait++;
      end
    join_none
  endtask

  task test_miss_stream_bandwidth_ids();
    cml_axi_txn stream[$];
    cml_axi_txn t;
    longint done[$];
    longint start;
    longint stop;
    int ar_base;
    int skip;
    real bytes_per_cycle;
    real busy;
    quiet_knobs();
    bound_on = 1;
    u_mem.rd_latency = 52;
    u_mem.rd_jitter = 0;

    // Idle miss
    t = read_txn(line_at(set_at(0), 8), 0, 1, BURST_INCR, 8'h00);
    issue(t);
    wait_txn(t);
    drain();
    $display("figure idle_miss_latency_ns %0.1f", 2.5 * real'(t.t_last - t.t_addr + 1));
    $display("figure idle_miss_first_beat_cycles %0d", t.t_first - t.t_addr);
    $display("figure idle_miss_last_beat_cycles %0d", t.t_last - t.t_addr);

    count_tracker_wait();

    // An ARID comes back only every 256 reads, long after its previous read has finished
    ar_base = u_mem.ar_log.size();
    for (int i = 0; i < 1024; i++) begin
      t = read_txn(line_at(set_at(i), i / SETS), 0, 1, BURST_INCR, axi_id_t'(i));
      issue(t);
      stream.push_back(t);
    end
    wait_all(stream);
    tracker_counting = 0;
    if (u_mem.ar_log.size() - ar_base != 1024) begin
      tb_fail($sformatf("%0d fills for 1024 distinct misses", u_mem.ar_log.size() - ar_base));
    end
    for (int i = 256; i < stream.size(); i++) begin
      if (stream[i].t_addr <= stream[i-256].t_last) tb_fail("test setup: ARID reused while open");
    end

    // Steady state, without the first and last 128 reads
    skip = 128;
    for (int i = ar_base; i < u_mem.ar_log.size(); i++) done.push_back(u_mem.ar_log[i].t_done);
    done.sort();
    bytes_per_cycle = 64.0 * real'(done.size() - 1 - 2 * skip) /
        real'(done[done.size()-1-skip] - done[skip]);
    $display("figure fill_ids_bytes_per_cycle %0.2f", bytes_per_cycle);
    $display("figure fill_ids_gbytes_per_s %0.2f", bytes_per_cycle * 0.4);
    busy = r_busy_steady(stream, skip, start, stop);
    $display("figure miss_ids_r_busy_percent %0.1f", busy);
    $display("figure miss_ids_r_bytes_per_cycle %0.2f", busy * 0.32);
    $display("figure miss_ids_tracker_wait_cycles %0d", tracker_wait);
    tb_note($sformatf(
            "steady window %0d to %0d (%0d cycles), whole stream %0d to %0d",
            start,
            stop,
            stop - start,
            stream[0].t_addr,
            stream[stream.size()-1].t_last
            ));
    // Data is checked before the limit, so a missed figure still reports wrong data first
    final_check(0);
    if (busy < 90.0) begin
      tb_fail($sformatf(
              "slave R busy %0.1f%% (%0.2f bytes a cycle) with distinct IDs, target 90%% (28.8)",
              busy,
              busy * 0.32
              ));
    end
  endtask

  task test_eviction_heavy();
    cml_axi_txn t;
    cml_axi_txn group[$];
    int unsigned sets[8];
    int next_k[8];
    int wb_base;
    longint start;
    longint finish;
    real bytes_per_cycle;
    int s;
    line_addr_t line;
    line_addr_t recent;
    cml_axi_txn reads[$];
    bit queued_in_wbq[$];  // the read was queued while its line waited in the WBQ
    bit forwarded[line_addr_t];
    int ars;
    quiet_knobs();
    bound_on = 1;
    u_mem.rd_latency = 20;
    u_mem.b_latency = 8;
    for (int i = 0; i < 8; i++) begin
      sets[i]   = set_at(i);
      next_k[i] = 16;
      for (int k = 0; k < 16; k++) begin
        t = write_txn(line_at(sets[i], k), 0, 1, BURST_INCR, rand_id(), STRB_FULL);
        throttle(16);
        issue(t);
        group.push_back(t);
      end
    end
    wait_all(group);
    drain();
    group.delete();
    wb_base = u_mem.wb_count;
    start   = cycle_count;
    for (int n = 0; n < 512; n++) begin
      s = $urandom_range(7);
      throttle(32);
      if ($urandom_range(9) == 0) begin
        // Prefer a recent victim whose write-back the model still holds in the WBQ
        line = line_at(sets[s], next_k[s] - 16 - $urandom_range(3));
        for (int k = next_k[s] - 1; k >= 0 && k >= next_k[s] - 40; k--) begin
          recent = line_at(sets[s], k);
          if (model.wbq_pending.exists(recent) && model.wbq_pending[recent] > 0) begin
            line = recent;
            break;
          end
        end
        t = read_txn(line, 0, 1, BURST_INCR, rand_id());
        reads.push_back(t);
        queued_in_wbq.push_back(model.wbq_pending.exists(line) && model.wbq_pending[line] > 0);
      end else begin
        t = write_txn(line_at(sets[s], next_k[s]), 0, 1, BURST_INCR, rand_id(), STRB_FULL);
        next_k[s]++;
      end
      issue(t);
      group.push_back(t);
    end
    wait_all(group);
    drain();
    finish = u_mem.last_w;
    bytes_per_cycle = 64.0 * (u_mem.wb_count - wb_base) / real'(finish - start + 1);
    $display("figure wb_bytes_per_cycle %0.2f", bytes_per_cycle);
    $display("figure wb_gbytes_per_s %0.2f", bytes_per_cycle * 0.4);
    tb_note($sformatf("%0d write-backs in %0d cycles", u_mem.wb_count - wb_base, finish - start + 1
            ));

    // Forwards: a line waiting in the WBQ when its read was queued, and no AR for it until the
    // read finished
    foreach (reads[i]) begin
      if (!queued_in_wbq[i]) continue;
      ars = 0;
      foreach (u_mem.ar_log[j]) begin
        if (u_mem.ar_log[j].line == reads[i].line() && u_mem.ar_log[j].t_ar >= reads[i].t_queue &&
            u_mem.ar_log[j].t_ar <= reads[i].t_last) begin
          ars++;
        end
      end
      if (ars == 0) forwarded[reads[i].line()] = 1;
    end
    $display("figure wbq_forwards %0d", forwarded.num());
    tb_note($sformatf(
            "%0d reads, %0d queued while their line was in the WBQ",
            reads.size(),
            queued_in_wbq.sum() with (int'(item))
            ));
    if (forwarded.num() == 0) tb_fail("no read was served from the write-back buffer");
    final_check(1);
  endtask

  task test_random_mix(input bit heavy);
    traffic_t   cfg;
    cml_axi_txn t;
    random_knobs(heavy);
    u_hint.peer_pct = 4;
    u_hint.clear_pct = 4;
    cfg.requests = heavy ? 1200 : 2000;
    cfg.write_pct = 45;
    cfg.unsupported_pct = 3;
    cfg.outstanding = $urandom_range(4, 32);
    cfg.sets = 4;
    cfg.lines_per_set = 24;
    cfg.id_pool = 6;
    fork
      random_traffic(cfg);
      begin
        // Search mode changes and full stalls while traffic runs
        while (u_axi.pending() == 0) @(posedge clk);
        for (int i = 0; i < 6; i++) begin
          repeat ($urandom_range(300, 1500)) @(posedge clk);
          reg_write(REG_CTRL, 32'($urandom_range(1)));
          if (heavy) begin
            case ($urandom_range(
                3
            ))
              0: u_axi.r_stall = 1;
              1: u_axi.b_stall = 1;
              2: u_mem.aw_stall = 1;
              default: u_mem.ar_stall = 1;
            endcase
            repeat ($urandom_range(20, 400)) @(posedge clk);
            u_axi.r_stall  = 0;
            u_axi.b_stall  = 0;
            u_mem.aw_stall = 0;
            u_mem.ar_stall = 0;
          end
        end
      end
    join
    u_hint.peer_pct  = 0;
    u_hint.clear_pct = 0;
    final_check(1);
  endtask

  task first_access_after_reset(input bit write, input bit first);
    cml_axi_txn t;
    seq_prediction_t p;
    int unsigned set;
    int ar_base;
    int accept_cycle;
    set = set_at($urandom_range(SETS - 1));
    if (write) t = write_txn(line_at(set, 7), 0, 1, BURST_INCR, rand_id(), STRB_FULL);
    else t = read_txn(line_at(set, 7), 0, 1, BURST_INCR, rand_id());
    model.seq_mode = 1;
    ar_base = u_mem.ar_log.size();
    if (!model.known(t.line()))
      model.touch(t.line(), u_mem.peek_data(t.line()), u_mem.peek_poison(t.line()));
    p = model.seq_access(t);
    u_axi.push(t);
    wait_txn(t);
    accept_cycle = int'(t.t_addr - release_cycle + 1);
    tb_note($sformatf(
            "first %s after reset accepted in cycle %0d", pick(write, "write", "read"), accept_cycle
            ));
    if (first && accept_cycle > int'(SETS) + 8) begin
      tb_fail($sformatf(
              "access offered from cycle 2 accepted in cycle %0d, bound %0d", accept_cycle, SETS + 8
              ));
    end
    settle();
    if (!p.miss || p.victim_way != 0) tb_fail("test setup: first access not predicted into way 0");
    if (!write && (u_mem.ar_log.size() != ar_base + 1 || u_mem.ar_log[ar_base].line != t.line())) begin
      tb_fail("first read after reset did not send exactly one AR for its line");
    end
    // Way 0 holds the oldest insertion, so it is the victim after fifteen more lines.
    for (int k = 8; k < 8 + 15; k++) seq(read_txn(line_at(set, k), 0, 1, BURST_INCR, rand_id()));
    seq(read_txn(line_at(set, 30), 0, 1, BURST_INCR, rand_id()));
    if (model.find_way(set, t.line()) >= 0) tb_fail("test setup: way 0 not predicted as victim");
    seq(read_txn(t.line(), 1, 1, BURST_WRAP, rand_id()));
  endtask

  task test_reset_mid_traffic();
    traffic_t cfg;
    cfg.requests = 100000;
    cfg.write_pct = 50;
    cfg.unsupported_pct = 2;
    cfg.outstanding = 24;
    cfg.sets = 6;
    cfg.lines_per_set = 20;
    cfg.id_pool = 8;
    for (int round = 0; round < 3; round++) begin
      model.seq_mode = 0;
      random_knobs(0);
      traffic_stop = 0;
      traffic_done = 0;
      fork
        begin
          random_traffic(cfg);
          traffic_done = 1;
        end
      join_none
      repeat ($urandom_range(400, 3000)) @(posedge clk);
      traffic_stop = 1;
      tb_note($sformatf(
              "reset with %0d slave requests and %0d fills in flight",
              u_axi.pending(),
              u_mem.rd_list.size()
              ));
      reset_slice($urandom_range(1, 5));
      while (!traffic_done) @(posedge clk);
      quiet_knobs();
      first_access_after_reset(round % 2 == 1, 1);
      drain();
    end

    // Hint inputs busy through the reset, then an access in the first cycle after the bound
    model.seq_mode = 0;
    random_knobs(0);
    traffic_stop = 0;
    traffic_done = 0;
    fork
      begin
        random_traffic(cfg);
        traffic_done = 1;
      end
    join_none
    repeat ($urandom_range(400, 3000)) @(posedge clk);
    traffic_stop = 1;
    reset_with_hints($urandom_range(1, 5), bank_t'($urandom()), 0);
    while (!traffic_done) @(posedge clk);
    access_at_init_end();
    drain();
    model.seq_mode = 0;
    final_check(1);
  endtask

  task test_reset_first_access();
    reset_slice(3);
    first_access_after_reset(0, 1);
    first_access_after_reset(1, 0);
    apb_reset_values();
    final_check(1);
  endtask

  task test_reset_during_init();
    cml_axi_txn r;
    cml_axi_txn w;
    int accept_cycle;
    int points[3];
    points[0] = 3;
    points[1] = int'(SETS) / 2;
    points[2] = int'(SETS) + 2;
    foreach (points[i]) begin
      while (init_cycle() < points[i]) @(posedge clk);
      reset_slice(1 + i);
    end
    r = read_txn(line_at(set_at(0), 0), 0, 1, BURST_INCR, rand_id());
    w = write_txn(line_at(set_at(1), 0), 0, 1, BURST_INCR, rand_id(), STRB_FULL);
    issue(r);
    issue(w);
    wait_txn(r);
    wait_txn(w);
    accept_cycle = int'(r.t_addr - release_cycle + 1);
    if (accept_cycle > int'(SETS) + 8) tb_fail($sformatf("AR accepted in cycle %0d", accept_cycle));
    accept_cycle = int'(w.t_addr - release_cycle + 1);
    if (accept_cycle > int'(SETS) + 8) tb_fail($sformatf("AW accepted in cycle %0d", accept_cycle));

    // Restart once more, then an access in the first cycle after the bound
    drain();
    reset_slice(2);
    while (init_cycle() < int'(SETS) / 3) @(posedge clk);
    reset_slice(1);
    access_at_init_end();
    final_check(1);
  endtask

  task test_no_accept_in_reset_init();
    cml_axi_txn r;
    cml_axi_txn w;
    logic [31:0] id_value;
    int accept_cycle;
    u_axi.offer_in_reset = 1;
    u_apb.hold_mode = 1;
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    process_events();
    model.reset();
    hint_pending.delete();
    r = read_txn(line_at(set_at(0), 3), 0, 1, BURST_INCR, 8'h61);
    w = write_txn(line_at(set_at(0), 4), 0, 1, BURST_INCR, 8'h62, STRB_RANDOM);
    issue(r);
    issue(w);
    u_apb.hold_setup(0, REG_ID, '0);
    @(posedge clk);
    u_apb.hold_enable();
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle_count + 1;
    u_axi.last_progress = cycle_count;
    @(posedge clk);
    u_axi.offer_in_reset = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      if (init_cycle() > int'(SETS) + 8) begin
        tb_fail($sformatf("PREADY still low in cycle %0d", init_cycle()));
      end
    end
    id_value = prdata;
    accept_cycle = init_cycle();
    u_apb.hold_release();
    u_apb.hold_mode = 0;
    tb_note($sformatf("APB access held through reset completed in cycle %0d", accept_cycle));
    if (id_value[31:16] != 16'h4C4C) tb_fail($sformatf("ID read %08h", id_value));
    wait_txn(r);
    wait_txn(w);
    accept_cycle = int'(r.t_addr - release_cycle + 1);
    tb_note($sformatf("AR held through reset accepted in cycle %0d", accept_cycle));
    if (accept_cycle > int'(SETS) + 8) tb_fail($sformatf("AR accepted in cycle %0d", accept_cycle));
    accept_cycle = int'(w.t_addr - release_cycle + 1);
    if (accept_cycle > int'(SETS) + 8) tb_fail($sformatf("AW accepted in cycle %0d", accept_cycle));
    final_check(0);
  endtask

  task apb_reset_values();
    logic [31:0] expected;
    expected = {16'h4C4C, 4'd1, 4'd0, 3'd0, 5'(SET_W)};
    reg_expect(REG_ID, expected, "ID");
    reg_expect(REG_ID | 12'h3, expected, "ID with address bits [1:0] set");
    reg_expect(REG_CTRL, 32'h0, "CTRL reset");
    reg_expect(REG_SWEEP, 32'd16, "SWEEP reset");
    reg_expect(REG_SETWAY_CTRL, 32'h0, "SETWAY_CTRL reset");
    reg_expect(REG_SETWAY_STATUS, 32'h0, "SETWAY_STATUS reset");
    reg_expect(REG_CLEANALL_CTRL, 32'h0, "CLEANALL_CTRL reset");
    reg_expect(REG_CLEANALL_STATUS, 32'h0, "CLEANALL_STATUS reset");
    reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS reset");
    reg_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE reset");
    reg_expect(REG_ERR_INFO, 32'h0, "ERR_INFO reset");
    reg_expect(REG_ERR_LINE_LO, 32'h0, "ERR_LINE_LO reset");
    reg_expect(REG_ERR_LINE_HI, 32'h0, "ERR_LINE_HI reset");
    reg_expect(REG_ERR_COUNT, 32'h0, "ERR_COUNT reset");
    for (int n = 0; n < 8; n++) begin
      reg_expect(REG_HASH_MASK_LO + 12'(8 * n), HASH_MASK_LO_RESET[n], "HASH_MASK_LO reset");
      reg_expect(REG_HASH_MASK_HI + 12'(8 * n), 32'h0, "HASH_MASK_HI reset");
    end
    if (irq !== 1'b0) tb_fail("o_irq high after reset");
  endtask

  task test_apb_basic(input bit full);
    logic [31:0] data;
    logic [31:0] expected;
    bit err;
    int done_cycle;
    logic [11:0] unmapped[7] = '{12'h00C, 12'h028, 12'h02C, 12'h080, 12'h0FC, 12'h800, 12'hFFC};
    if (full) begin
      // An access offered during initialization completes only once it is done
      reset_slice(2);
      u_apb.access(0, REG_ID, '0, data, err);
      done_cycle = init_cycle();
      tb_note($sformatf("APB access offered in cycle 2 completed in cycle %0d", done_cycle));
      if (done_cycle > int'(SETS) + 8 + 2)
        tb_fail($sformatf("PREADY rose in cycle %0d", done_cycle));
    end
    wait_init();
    reg_read(REG_ID, data);
    if (u_apb.last_wait != 0) tb_fail("first APB access after initialization waited");
    apb_reset_values();

    // Unmapped offsets
    foreach (unmapped[i]) begin
      u_apb.access(0, unmapped[i], '0, data, err);
      if (!err || data !== '0) begin
        tb_fail($sformatf("read of unmapped %03h: PSLVERR %0d data %08h", unmapped[i], err, data));
      end
      u_apb.access(1, unmapped[i], '1, data, err);
      if (!err) tb_fail($sformatf("write of unmapped %03h without PSLVERR", unmapped[i]));
      if (u_apb.last_wait != 0) tb_fail("APB access waited");
    end
    reg_expect(REG_CTRL, 32'h0, "CTRL after unmapped writes");
    reg_expect(REG_SWEEP, 32'd16, "SWEEP after unmapped writes");
    if (!full) return;

    // Read-write fields and reserved bits
    reg_write(REG_CTRL, '1);
    reg_expect(REG_CTRL, 32'h1, "CTRL reserved bits");
    reg_write(REG_CTRL, '0);
    reg_write(REG_SWEEP, '1);
    reg_expect(REG_SWEEP, 32'hFFFF, "SWEEP reserved bits");
    reg_write(REG_SWEEP, 32'd0);
    reg_expect(REG_SWEEP, 32'd0, "SWEEP interval 0");
    reg_write(REG_SWEEP, 32'd3);
    reg_expect(REG_SWEEP, 32'd3, "SWEEP interval 3");
    reg_write(REG_SWEEP, 32'd16);
    reg_write(REG_IRQ_ENABLE, '1);
    reg_expect(REG_IRQ_ENABLE, 32'hF, "IRQ_ENABLE reserved bits");
    reg_write(REG_IRQ_ENABLE, '0);
    reg_write(REG_SETWAY_CTRL, 32'h7FFF_FFFF);
    expected = 32'h010F_0000 | ((32'd1 << SET_W) - 1);
    reg_expect(REG_SETWAY_CTRL, expected, "SETWAY_CTRL fields without GO");
    reg_expect(REG_SETWAY_STATUS, 32'h0, "SETWAY_STATUS after a write without GO");
    reg_write(REG_SETWAY_CTRL, '0);
    for (int n = 0; n < 8; n++) begin
      data = 32'($urandom());
      reg_write(REG_HASH_MASK_LO + 12'(8 * n), data);
      reg_expect(REG_HASH_MASK_LO + 12'(8 * n), data, "HASH_MASK_LO");
      reg_write(REG_HASH_MASK_HI + 12'(8 * n), '1);
      reg_expect(REG_HASH_MASK_HI + 12'(8 * n), 32'h3, "HASH_MASK_HI reserved bits");
      reg_write(REG_HASH_MASK_LO + 12'(8 * n), HASH_MASK_LO_RESET[n]);
      reg_write(REG_HASH_MASK_HI + 12'(8 * n), '0);
    end

    // Read-only registers ignore writes without an error
    reg_write(REG_ID, '0);
    reg_expect(REG_ID, {16'h4C4C, 4'd1, 4'd0, 3'd0, 5'(SET_W)}, "ID after a write");
    reg_write(REG_SETWAY_STATUS, '1);
    reg_expect(REG_SETWAY_STATUS, 32'h0, "SETWAY_STATUS after a write");
    reg_write(REG_CLEANALL_STATUS, '1);
    reg_expect(REG_CLEANALL_STATUS, 32'h0, "CLEANALL_STATUS after a write");
    reg_write(REG_ERR_LINE_LO, '1);
    reg_expect(REG_ERR_LINE_LO, 32'h0, "ERR_LINE_LO after a write");
    reg_write(REG_ERR_COUNT, '1);
    reg_expect(REG_ERR_COUNT, 32'h0, "ERR_COUNT after a write");

    // Clean-all on an empty cache, interrupt and write-1-clear
    reg_write(REG_IRQ_ENABLE, 32'h4);
    clean_all();
    reg_expect(REG_CLEANALL_CTRL, 32'h0, "CLEANALL_CTRL GO reads 0");
    reg_expect(REG_IRQ_STATUS, 32'h4, "CLEANALL_DONE status");
    repeat (2) @(posedge clk);
    if (irq !== 1'b1) tb_fail("o_irq low with CLEANALL_DONE enabled");
    reg_write(REG_IRQ_STATUS, 32'h4);
    reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after write-1-clear");
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) tb_fail("o_irq high after its status was cleared");
    reg_write(REG_IRQ_ENABLE, 32'h0);
    if (u_apb.last_wait != 0) tb_fail("APB access waited");
    if (u_mem.aw_count != 0 || u_mem.ar_count != 0)
      tb_fail("master port active in a register test");
  endtask

  task test_poison_roundtrip();
    line_addr_t p;
    line_addr_t q;
    int unsigned set;
    logic [31:0] info;
    cml_axi_txn t;
    predictable();
    bound_on = 1;
    set = set_at(0);
    p = line_at(set, 0);
    q = line_at(set, 1);
    u_mem.rresp_error[p] = 2'b01;
    u_mem.inject_poison(q, 8'b0010_0000);

    // Response error on beat 0
    seq(read_txn(p, 0, 1, BURST_INCR, 8'h71));
    reg_read(REG_ERR_INFO, info);
    if (!info[0] || info[7:4] != 4'd5)
      tb_fail($sformatf("ERR_INFO %08h after a fill SLVERR", info));
    reg_expect(REG_ERR_LINE_LO, 32'(p), "logged line of the fill error");
    reg_expect(REG_IRQ_STATUS, 32'h2, "UE status after a fill error");
    reg_write(REG_ERR_INFO, 32'h1);
    reg_write(REG_IRQ_STATUS, 32'hF);
    reg_expect(REG_ERR_INFO, 32'h0, "ERR_INFO after clear");

    // RUSER poison on one word
    seq(read_txn(q, 1, 0, BURST_INCR, 8'h72));
    reg_read(REG_ERR_INFO, info);
    if (!info[0] || info[7:4] != 4'd6) tb_fail($sformatf("ERR_INFO %08h after fill poison", info));
    reg_write(REG_ERR_INFO, 32'h1);
    seq(read_txn(q, 0, 1, BURST_WRAP, 8'h72));

    // Whole-word writes clear poison, partial ones keep it
    t = write_txn(q, 1, 0, BURST_INCR, 8'h73, STRB_NONE);
    t.wstrb[0][15:8] = 8'hFF;
    seq(t);
    seq(read_txn(q, 1, 0, BURST_INCR, 8'h74));
    t = write_txn(p, 0, 0, BURST_INCR, 8'h75, STRB_NONE);
    t.wstrb[0][3:0] = 4'hF;
    seq(t);
    seq(read_txn(p, 0, 1, BURST_INCR, 8'h76));

    // Poisoned words travel to memory on WUSER and come back as SLVERR
    fill_set(set, 2, 15);
    for (int k = 17; k < 60 && model.find_way(set, p) >= 0; k++) begin
      seq(read_txn(line_at(set, k), 0, 1, BURST_INCR, rand_id()));
    end
    seq(read_txn(p, 0, 1, BURST_INCR, 8'h77));

    final_check(1);
  endtask

  // MORE SHARED TASKS
  task warm(input line_addr_t lines[$]);
    cml_axi_txn group[$];
    cml_axi_txn t;
    foreach (lines[i]) begin
      t = read_txn(lines[i], 0, 1, BURST_INCR, rand_id());
      throttle(16);
      issue(t);
      group.push_back(t);
    end
    wait_all(group);
    drain();
  endtask

  // Issues a request whose effect on the tag state is known, without waiting for it.
  task issue_predicted(input cml_axi_txn t);
    line_addr_t line;
    line = t.line();
    if (!model.known(line)) model.touch(line, u_mem.peek_data(line), u_mem.peek_poison(line));
    void'(model.seq_access(t));
    u_axi.push(t);
  endtask

  function int count_ars(input int from, input line_addr_t line);
    int count;
    count = 0;
    for (int i = from; i < u_mem.ar_log.size(); i++) if (u_mem.ar_log[i].line == line) count++;
    return count;
  endfunction

  function longint first_fill_done(input int from);
    longint first;
    first = -1;
    for (int i = from; i < u_mem.ar_log.size(); i++) begin
      if (u_mem.ar_log[i].beat == BEATS && (first < 0 || u_mem.ar_log[i].t_done < first)) begin
        first = u_mem.ar_log[i].t_done;
      end
    end
    return first;
  endfunction

  task clean_all_checked(input bit expect_fail = 0);
    line_addr_t keys[$];
    longint t_go;
    t_go = cycle_count;
    clean_all(expect_fail);
    foreach (model.lines[line]) keys.push_back(line);
    foreach (keys[i]) begin
      model.check_memory_floor(keys[i], t_go, u_mem.peek_data(keys[i]), u_mem.peek_poison(keys[i]));
    end
  endtask

  // REQUEST SHAPES
  task test_burst_shapes();
    line_addr_t a;
    line_addr_t b;
    cml_axi_txn t;
    predictable();
    bound_on = 1;
    a = line_at(set_at(0), 0);
    b = line_at(set_at(1), 0);
    seq(read_txn(a, 0, 0, BURST_INCR, rand_id()));
    seq(read_txn(a, 1, 0, BURST_INCR, rand_id()));
    seq(read_txn(a, 0, 1, BURST_INCR, rand_id()));
    seq(read_txn(a, 0, 1, BURST_WRAP, rand_id()));
    seq(read_txn(a, 1, 1, BURST_WRAP, rand_id()));
    for (int offset = 1; offset < 32; offset += 5) begin
      t = read_txn(a, offset % 2, 0, BURST_INCR, rand_id());
      t.addr[4:0] = 5'(offset);
      seq(t);
      t = read_txn(a, 0, 1, BURST_INCR, rand_id());
      t.addr[4:0] = 5'(offset);
      seq(t);
    end
    for (int kind = STRB_FULL; kind <= STRB_WORDS; kind++) begin
      seq(write_txn(a, 0, 0, BURST_INCR, rand_id(), kind));
      seq(write_txn(a, 1, 0, BURST_INCR, rand_id(), kind));
      seq(write_txn(b, 0, 1, BURST_INCR, rand_id(), kind));
      seq(write_txn(b, 1, 1, BURST_WRAP, rand_id(), kind));
      seq(write_txn(a, 0, 1, BURST_WRAP, rand_id(), kind));
      seq(read_txn(a, 1, 1, BURST_WRAP, rand_id()));
      seq(read_txn(b, 0, 1, BURST_INCR, rand_id()));
    end
    for (int offset = 3; offset < 32; offset += 7) begin
      t = read_txn(b, offset % 2, 0, BURST_INCR, rand_id());
      t.addr[4:0] = 5'(offset);
      t.is_write = 1;
      fill_beats(t, STRB_FULL);
      seq(t);
      t = read_txn(a, 0, 1, BURST_INCR, rand_id());
      t.addr[4:0] = 5'(offset);
      t.is_write = 1;
      fill_beats(t, STRB_RANDOM);
      seq(t);
      seq(read_txn(a, 0, 1, BURST_INCR, rand_id()));
      seq(read_txn(b, 0, 1, BURST_INCR, rand_id()));
    end
    final_check(1);
  endtask

  task test_exclusive_and_attributes();
    cml_axi_txn t;
    line_addr_t lines[4];
    predictable();
    bound_on = 1;
    for (int i = 0; i < 4; i++) lines[i] = line_at(set_at(i), 0);
    for (int combo = 0; combo < 256; combo++) begin
      if (combo % 3 == 0)
        t = write_txn(lines[combo%4], combo % 2, 0, BURST_INCR, rand_id(), STRB_RANDOM);
      else t = read_txn(lines[combo%4], 0, 1, BURST_INCR, rand_id());
      t.lock  = combo[0];
      t.cache = combo[4:1];
      t.prot  = combo[7:5];
      seq(t);
    end
    final_check(1);
  endtask

  // ORDERING
  task test_per_id_order();
    traffic_t cfg;
    quiet_knobs();
    bound_on = 1;
    u_mem.rd_latency = 10;
    u_mem.rd_jitter = 80;
    u_mem.b_jitter = 30;
    u_mem.r_interleave = 1;
    cfg.requests = 1000;
    cfg.write_pct = 30;
    cfg.unsupported_pct = 2;
    cfg.outstanding = 32;
    cfg.sets = 40;
    cfg.lines_per_set = 20;
    cfg.id_pool = 4;
    random_traffic(cfg);
    final_check(1);
  endtask

  task test_rd_wr_same_line();
    traffic_t cfg;
    random_knobs(0);
    cfg.requests = 800;
    cfg.write_pct = 50;
    cfg.unsupported_pct = 0;
    cfg.outstanding = 16;
    cfg.sets = 1;
    cfg.lines_per_set = 2;
    cfg.id_pool = 4;
    random_traffic(cfg);
    final_check(1);
  endtask

  task test_write_order_same_line();
    cml_axi_txn t;
    line_addr_t line;
    quiet_knobs();
    u_axi.w_early = 1;
    line = line_at(set_at(0), 0);
    for (int n = 0; n < 300; n++) begin
      throttle(12);
      if (n % 7 == 6) t = read_txn(line, n % 2, 1, BURST_WRAP, rand_id());
      else t = write_txn(line, n % 2, $urandom_range(1), BURST_WRAP, rand_id(), STRB_RANDOM);
      if (t.is_write && t.len == 0) t.burst = BURST_INCR;
      if (t.is_write && t.len == 1) t.addr[5] = 1'b0;
      issue(t);
    end
    final_check(1);
  endtask

  task test_random_id_miss_mix();
    line_addr_t hits[$];
    cml_axi_txn stream[$];
    cml_axi_txn t;
    longint first;
    longint last;
    int fresh;
    int ar_base;
    real rate;
    real in_flight;
    quiet_knobs();
    bound_on = 1;
    u_mem.rd_latency = 52;
    for (int i = 0; i < 64; i++) hits.push_back(line_at(set_at(i), 0));
    warm(hits);
    ar_base = u_mem.ar_log.size();
    fresh   = 0;
    for (int n = 0; n < 1500; n++) begin
      if ($urandom_range(99) < 70) begin
        t = read_txn(line_at(set_at(64 + fresh), 1 + fresh / SETS), 0, 1, BURST_INCR, rand_id());
        fresh++;
      end else begin
        t = read_txn(hits[$urandom_range(63)], 0, 1, BURST_INCR, rand_id());
      end
      issue(t);
      stream.push_back(t);
    end
    wait_all(stream);
    first = stream[0].t_addr;
    last  = 0;
    foreach (stream[i]) if (stream[i].t_addr > last) last = stream[i].t_addr;
    rate = real'(stream.size()) / real'(last - first + 1);

    // Mean fills outstanding at the master port over the stream
    in_flight = 0.0;
    for (int i = ar_base; i < u_mem.ar_log.size(); i++) begin
      in_flight += real'(u_mem.ar_log[i].t_done - u_mem.ar_log[i].t_ar + 1);
    end
    in_flight = in_flight / real'(u_mem.last_r - u_mem.ar_log[ar_base].t_ar + 1);
    $display("figure read_issue_per_cycle %0.3f", rate);
    $display("figure fills_in_flight %0.1f", in_flight);
    if (rate <= 0.23) begin
      tb_fail($sformatf(
              "%0.3f reads a cycle, no better than the 0.23 of a blocked AR queue head", rate));
    end
    final_check(0);
  endtask

  // MISS TRACKERS
  // A miss and up to extra requests to the same line, issued back to back.
  task merge_group(input int extra, output cml_axi_txn group[$], output int ar_base);
    line_addr_t line;
    cml_axi_txn t;
    line = line_at(set_at(0), 0);
    group.delete();
    ar_base = u_mem.ar_log.size();
    group.push_back(read_txn(line, 0, 1, BURST_INCR, 8'h10));
    for (int i = 0; i < extra; i++) begin
      case (i % 4)
        0: t = read_txn(line, 1, 1, BURST_WRAP, 8'h11);
        1: t = write_txn(line, 0, 0, BURST_INCR, 8'h12, STRB_RANDOM);
        2: t = read_txn(line, 0, 0, BURST_INCR, 8'h13);
        default: t = write_txn(line, 0, 1, BURST_INCR, 8'h14, STRB_WORDS);
      endcase
      group.push_back(t);
    end
    foreach (group[i]) issue_predicted(group[i]);
    wait_all(group);
    settle();
    if (count_ars(ar_base, line) != 1) begin
      tb_fail($sformatf(
              "%0d ARs for a line with %0d merged requests", count_ars(ar_base, line), extra));
    end
  endtask

  task test_mshr_merge();
    cml_axi_txn group[$];
    int ar_base;
    predictable();
    bound_on = 1;
    u_mem.rd_latency = 100;
    merge_group(4, group, ar_base);
    foreach (group[i]) begin
      if (group[i].is_write && group[i].t_last > u_mem.ar_log[ar_base].t_first) begin
        tb_fail($sformatf(
                "%s answered at %0d, after its fill started at %0d",
                group[i].describe(),
                group[i].t_last,
                u_mem.ar_log[ar_base].t_first
                ));
      end
    end
    final_check(1);
  endtask

  task test_merge_full();
    cml_axi_txn group[$];
    int ar_base;
    predictable();
    bound_on = 1;
    u_mem.rd_latency = 100;
    merge_group(5, group, ar_base);
    if (group[5].t_last < u_mem.ar_log[ar_base].t_done) begin
      tb_fail("sixth request to a line completed before the fill");
    end
    final_check(1);
  endtask

  task test_set_full();
    cml_axi_txn group[$];
    cml_axi_txn t;
    int ar_base;
    int set;
    longint fill_done;
    quiet_knobs();
    bound_on = 1;
    u_mem.rd_latency = 200;
    set = set_at(0);
    ar_base = u_mem.ar_log.size();
    // Distinct IDs, so that no miss waits behind another of its ID
    for (int k = 0; k < 16; k++) begin
      t = read_txn(line_at(set, k), 0, 1, BURST_INCR, axi_id_t'(64 + k));
      issue(t);
      group.push_back(t);
    end
    t = read_txn(line_at(set, 16), 0, 1, BURST_INCR, axi_id_t'(80));
    issue(t);
    group.push_back(t);
    t = write_txn(line_at(set, 17), 0, 1, BURST_INCR, rand_id(), STRB_FULL);
    issue(t);
    group.push_back(t);
    wait_all(group);
    settle();
    fill_done = first_fill_done(ar_base);
    foreach (u_mem.ar_log[i]) begin
      if (i >= ar_base && u_mem.ar_log[i].line == line_at(
              set, 16
          ) && u_mem.ar_log[i].t_ar < fill_done) begin
        tb_fail("seventeenth miss to a full set sent its AR before any fill of the set finished");
      end
    end
    if (group[17].t_last < fill_done) tb_fail("write to a full set finished before any fill");
    final_check(1);
  endtask

  task test_mshr_full();
    line_addr_t hot;
    cml_axi_txn group[$];
    cml_axi_txn t;
    cml_axi_txn full_write;
    int ar_base;
    longint fill_done;
    quiet_knobs();
    bound_on = 1;
    hot = line_at(set_at(100), 0);
    warm('{hot});
    u_mem.rd_latency = 300;
    ar_base = u_mem.ar_log.size();
    for (int i = 0; i < MSHRS + 2; i++) begin
      t = read_txn(line_at(set_at(i), 1), 0, 1, BURST_INCR, rand_id());
      issue(t);
      group.push_back(t);
    end
    t = read_txn(hot, 0, 1, BURST_INCR, rand_id());
    issue(t);
    group.push_back(t);
    // The full-line write sits at the AW queue head, ahead of a partial write that must wait
    full_write = write_txn(line_at(set_at(201), 1), 0, 1, BURST_INCR, rand_id(), STRB_FULL);
    issue(full_write);
    group.push_back(full_write);
    t = write_txn(line_at(set_at(200), 1), 0, 0, BURST_INCR, rand_id(), STRB_RANDOM);
    issue(t);
    group.push_back(t);
    wait_all(group);
    fill_done = first_fill_done(ar_base);
    if (full_write.t_last > fill_done) begin
      tb_fail($sformatf(
              "full-line write with every MSHR busy answered at %0d, first fill done %0d",
              full_write.t_last,
              fill_done
              ));
    end
    final_check(1);
  endtask

  task test_fill_interleave();
    traffic_t cfg;
    quiet_knobs();
    u_mem.rd_latency = 0;
    u_mem.rd_jitter = 30;
    u_mem.r_interleave = 1;
    u_mem.r_gap_pct = 30;
    u_axi.r_ready_pct = 50;
    for (int i = 0; i < 12; i++) begin
      u_mem.inject_poison(line_at(set_at($urandom_range(63)), $urandom_range(7)),
                          line_poison_t'(1 << $urandom_range(7)));
      u_mem.rresp_error[line_at(set_at($urandom_range(63)), $urandom_range(7))] =
          2'($urandom_range(1, 3));
    end
    cfg.requests = 800;
    cfg.write_pct = 20;
    cfg.unsupported_pct = 0;
    cfg.outstanding = 40;
    cfg.sets = 64;
    cfg.lines_per_set = 8;
    cfg.id_pool = 16;
    random_traffic(cfg);
    final_check(1);
  endtask

  task test_hit_on_victim();
    int unsigned set;
    line_addr_t victim;
    cml_axi_txn miss;
    cml_axi_txn again;
    int ar_base;
    predictable();
    for (int dirty = 0; dirty < 2; dirty++) begin
      set = set_at(dirty);
      victim = line_at(set, 0);
      if (dirty == 1) seq(write_txn(victim, 0, 1, BURST_INCR, rand_id(), STRB_FULL));
      else seq(read_txn(victim, 0, 1, BURST_INCR, rand_id()));
      fill_set(set, 1, 15);
      u_mem.aw_stall = 1;
      ar_base = u_mem.ar_log.size();
      miss = read_txn(line_at(set, 16), 0, 1, BURST_INCR, rand_id());
      again = read_txn(victim, 1, 1, BURST_WRAP, rand_id());
      issue_predicted(miss);
      if (model.find_way(set, victim) >= 0) tb_fail("test setup: victim not predicted");
      issue_predicted(again);
      wait_txn(miss);
      wait_txn(again);
      settle();
      if (count_ars(ar_base, victim) != 1 - dirty) begin
        tb_fail($sformatf(
                "read right behind the eviction of a %s line sent %0d ARs",
                pick(
                    dirty == 1, "DIRTY", "CLEAN"
                ),
                count_ars(
                    ar_base, victim
                )
                ));
      end
      u_mem.aw_stall = 0;
      drain();
    end
    final_check(1);
  endtask

  task seq_random(input int requests, input int sets, input int lines_per_set, input int write_pct);
    cml_axi_txn t;
    for (int n = 0; n < requests; n++) begin
      t = random_txn(
          line_at(
              set_at($urandom_range(sets - 1)), $urandom_range(lines_per_set - 1)
          ),
          $urandom_range(
              99
          ) < write_pct,
          $urandom_range(
              99
          ) < 2,
          rand_id()
      );
      seq(t);
    end
  endtask

  task test_srrip_victims();
    predictable();
    bound_on = 1;
    seq_random(700, 3, 24, 40);
    final_check(1);
  endtask

  task test_search_victim_rule();
    reg_write(REG_SWEEP, 32'h0);
    model.search_enable = 1;
    model.seq_mode = 1;
    seq_random(700, 3, 24, 60);
    final_check(1);
  endtask

  // HINTS
  task test_hint_sideband();
    traffic_t cfg;
    bank_t bank;
    predictable();
    for (int n = 0; n < 8; n++) begin
      model.masks[n] = {2'($urandom()), 32'($urandom())};
      reg_write(REG_HASH_MASK_LO + 12'(8 * n), model.masks[n][31:0]);
      reg_write(REG_HASH_MASK_HI + 12'(8 * n), 32'(model.masks[n][33:32]));
    end
    seq_random(300, 3, 20, 60);
    setway(set_at(0), 3, 0);
    setway(set_at(1), 5, 1);
    drain();

    // Set and clear of one bank in one cycle, then storms, with data checked throughout
    model.seq_mode = 0;
    for (int i = 0; i < 64; i++) begin
      bank = bank_t'($urandom());
      u_hint.peer_pulse[i%PEERS].push_back(bank);
      u_hint.clear_pulse[bank[7:6]].push_back(bank[5:0]);
      @(posedge clk);
    end
    reg_write(REG_CTRL, 32'h0);
    reg_write(REG_SWEEP, 32'd1);
    u_hint.peer_pct  = 60;
    u_hint.clear_pct = 60;
    random_knobs(0);
    cfg.requests = 800;
    cfg.write_pct = 60;
    cfg.unsupported_pct = 0;
    cfg.outstanding = 16;
    cfg.sets = 4;
    cfg.lines_per_set = 24;
    cfg.id_pool = 8;
    random_traffic(cfg);
    u_hint.peer_pct  = 0;
    u_hint.clear_pct = 0;
    final_check(1);
  endtask

  // MAINTENANCE
  task test_setway_ops();
    int unsigned set;
    int way;
    logic [31:0] value;
    line_addr_t line;
    cml_axi_txn t;
    predictable();
    reg_write(REG_IRQ_ENABLE, 32'h8);
    set = set_at(0);
    fill_set(set, 0, 15);
    for (int k = 0; k < 6; k++)
      seq(write_txn(line_at(set, k), 0, 1, BURST_INCR, rand_id(), STRB_RANDOM));

    // INVALID, CLEAN and DIRTY ways, clean and clean-and-invalidate
    setway(set, 15, 0);
    setway(set, 15, 1);
    setway(set, 10, 0);
    setway(set, 11, 1);
    setway(set, 0, 0);
    setway(set, 1, 1);
    seq(read_txn(line_at(set, 0), 0, 1, BURST_INCR, rand_id()));
    seq(read_txn(line_at(set, 1), 0, 1, BURST_INCR, rand_id()));
    seq(read_txn(line_at(set, 11), 0, 1, BURST_INCR, rand_id()));
    reg_expect(REG_IRQ_STATUS, 32'h8, "SETWAY_DONE status");
    repeat (2) @(posedge clk);
    if (irq !== 1'b1) tb_fail("o_irq low with SETWAY_DONE enabled");
    reg_write(REG_IRQ_STATUS, 32'h8);

    // A GO while busy is ignored, fields included
    way = model.find_way(set, line_at(set, 2));
    u_mem.aw_stall = 1;
    setway_start(set, way, 0);
    reg_write(REG_SETWAY_CTRL, 32'h8100_0000 | 32'(set_at(5)));
    reg_read(REG_SETWAY_CTRL, value);
    if (value[10:0] != 11'(set) || value[19:16] != 4'(way) || value[24]) begin
      tb_fail($sformatf("SETWAY_CTRL %08h after a write while busy", value));
    end
    reg_expect(REG_SETWAY_STATUS, 32'h1, "BUSY with the write-back stalled");
    u_mem.aw_stall = 0;
    setway_wait(set, way);
    drain();

    // Reserved way: the step waits for the fill and acts on the new line
    u_mem.rd_latency = 150;
    line = line_at(set, 30);
    t = read_txn(line, 0, 1, BURST_INCR, rand_id());
    issue_predicted(t);
    way = model.find_way(set, line);
    repeat (20) @(posedge clk);
    setway(set, way, 1);
    wait_txn(t);
    settle();
    seq(read_txn(line, 0, 1, BURST_INCR, rand_id()));
    u_mem.rd_latency = 20;
    final_check(1);
  endtask

  task test_setway_busy_until_b();
    int unsigned set;
    line_addr_t d;
    line_addr_t others[2];
    logic [31:0] status;
    predictable();
    set = set_at(0);
    d   = line_at(set, 0);
    seq(write_txn(d, 0, 1, BURST_INCR, rand_id(), STRB_FULL));
    // Two evictions whose B is held keep other entries occupied
    for (int i = 0; i < 2; i++) begin
      others[i] = line_at(set_at(1 + i), 0);
      seq(write_txn(others[i], 0, 1, BURST_INCR, rand_id(), STRB_FULL));
      fill_set(set_at(1 + i), 1, 15);
      u_mem.b_hold[others[i]] = 1;
      seq(read_txn(line_at(set_at(1 + i), 16), 0, 1, BURST_INCR, rand_id()));
      if (model.find_way(set_at(1 + i), others[i]) >= 0) tb_fail("test setup: line not evicted");
    end
    u_mem.b_hold[d] = 1;
    setway_start(set, model.find_way(set, d), 0);
    repeat (200) @(posedge clk);
    reg_expect(REG_SETWAY_STATUS, 32'h1, "BUSY with the step's B held");
    u_mem.b_hold[d] = 0;
    repeat (100) @(posedge clk);
    reg_expect(REG_SETWAY_STATUS, 32'h1, "BUSY with older write-backs still waiting for B");
    u_mem.b_hold.delete();
    setway_wait(set, 0);
    model.check_memory(d, u_mem.peek_data(d), u_mem.peek_poison(d));
    setway_busy_stalls();
    final_check(1);
  endtask

  task test_clean_all_basic();
    predictable();
    bound_on = 1;
    reg_write(REG_IRQ_ENABLE, 32'h4);
    seq_random(300, 6, 20, 70);
    drain();
    clean_all_checked();
    if (model.dirty_lines() != 0) tb_fail("model still holds DIRTY lines after clean-all");
    reg_expect(REG_IRQ_STATUS, 32'h4, "CLEANALL_DONE status");
    repeat (2) @(posedge clk);
    if (irq !== 1'b1) tb_fail("o_irq low with CLEANALL_DONE enabled");
    final_check(1);
  endtask

  task test_clean_all_aw_stall();
    int unsigned set;
    line_addr_t d;
    line_addr_t early[4];
    logic [31:0] status;
    longint t_go;
    longint t_walk;
    longint t_release;
    longint limit;
    int steps;
    line_addr_t keys[$];
    cml_axi_txn t;
    predictable();
    quiet_knobs();

    // D is DIRTY in the last set, which the walk reaches last. Set 3 holds the walk's own
    // write-backs, taken early.
    set = SETS - 1;
    d   = line_at(set, 0);
    seq(write_txn(d, 0, 1, BURST_INCR, rand_id(), STRB_FULL));
    if (model.find_way(set, d) != 0) tb_fail("test setup: D not predicted in way 0");
    fill_set(set, 1, 15);
    for (int k = 0; k < 4; k++) begin
      early[k] = line_at(3, k);
      seq(write_txn(early[k], 0, 1, BURST_INCR, rand_id(), STRB_FULL));
    end
    drain();
    model.seq_mode = 0;

    // Walk write-backs of set 3 answered
    steps = u_victim.vm.maint_checked;
    t_go = cycle_count;
    limit = longint'(SETS) * (128 + memory_latency());
    reg_write(REG_CLEANALL_CTRL, 32'h1);
    foreach (early[k]) begin
      while (!model.wbq_last_b.exists(
          early[k]
      ) || model.wbq_last_b[early[k]] <= t_go) begin
        @(posedge clk);
        if (cycle_count - t_go > limit) tb_fail("walk write-backs of set 3 never answered");
      end
    end

    // Traffic evicts D ahead of the walk, with AW stalled. Every write-back after it would
    // queue behind its AW, so no other line may be DIRTY from here on.
    u_mem.aw_stall = 1;
    t = read_txn(line_at(set, 16), 0, 1, BURST_INCR, rand_id());
    issue(t);
    wait_txn(t);
    if (!(model.wbq_pending.exists(d) && model.wbq_pending[d] > 0)) begin
      tb_fail("test setup: D was not evicted");
    end
    if (u_victim.vm.maint_checked - steps >= int'(set) * WAYS) begin
      tb_fail("test setup: the walk reached the set of D before its eviction");
    end

    // Walk ends with D still in the WBQ
    while (u_victim.vm.maint_checked - steps < int'(SETS * WAYS)) begin
      @(posedge clk);
      if (cycle_count - t_go > limit) tb_fail("clean-all walk did not end with AW stalled");
    end
    t_walk = cycle_count;
    repeat (256) @(posedge clk);
    if (u_victim.vm.maint_checked - steps != int'(SETS * WAYS)) begin
      tb_fail($sformatf(
              "%0d maintenance steps, %0d expected with no way reserved",
              u_victim.vm.maint_checked - steps,
              SETS * WAYS
              ));
    end
    reg_read(REG_CLEANALL_STATUS, status);
    if (status[1] || !status[0]) begin
      tb_fail($sformatf("clean-all status %08h after the walk, with the AW of D stalled", status));
    end
    tb_note($sformatf(
            "walk ended %0d cycles after GO, still busy %0d cycles later with the AW of D held",
            t_walk - t_go,
            cycle_count - t_walk
            ));

    // DONE only after the B of D, and memory holds every write answered before GO
    u_mem.aw_stall = 0;
    t_release = cycle_count;
    forever begin
      reg_read(REG_CLEANALL_STATUS, status);
      if (!status[0] && status[1]) break;
      if (cycle_count - t_release > 256 + 3 * memory_latency()) begin
        tb_fail("clean-all not done after the AW stall ended");
      end
    end
    if (!(model.wbq_last_b.exists(d) && model.wbq_last_b[d] > t_release)) begin
      tb_fail("clean-all DONE before the B of D");
    end
    foreach (model.lines[line]) keys.push_back(line);
    foreach (keys[i]) begin
      model.check_memory_floor(keys[i], t_go, u_mem.peek_data(keys[i]), u_mem.peek_poison(keys[i]));
    end
    final_check(1);
  endtask

  // Write-back buffer full: with AW stalled, every entry holds a write-back and the next
  // request must wait for an entry instead of issuing.
  task test_wbq_full_credit_hold();
    int unsigned set;
    int finished;
    cml_axi_txn group[$];
    cml_axi_txn t;
    model.seq_mode = 0;
    quiet_knobs();
    set = set_at(2);
    for (int k = 0; k < WAYS; k++) do_write_full(line_at(set, k));
    drain();
    u_mem.aw_stall = 1;
    for (int k = WAYS; k < WAYS + 20; k++) begin
      t = write_txn(line_at(set, k), 0, 1, BURST_INCR, rand_id(), STRB_FULL);
      issue(t);
      group.push_back(t);
    end
    repeat (2000) @(posedge clk);
    finished = 0;
    foreach (group[i]) if (group[i].done) finished++;
    if (finished > int'(WBQ_ENTRIES)) begin
      tb_fail($sformatf(
              "%0d evicting writes finished with AW stalled and %0d write-back entries",
              finished,
              WBQ_ENTRIES
              ));
    end
    u_mem.aw_stall = 0;
    wait_all(group);
    final_check(1);
  endtask

  task do_write_full(input line_addr_t line);
    cml_axi_txn t;
    t = write_txn(line, 0, 1, BURST_INCR, rand_id(), STRB_FULL);
    issue(t);
    wait_txn(t);
  endtask

  task test_clean_all_misses_in_flight();
    traffic_t cfg;
    model.seq_mode = 0;
    quiet_knobs();
    u_mem.rd_latency = 80;
    u_mem.rd_jitter = 40;
    cfg.requests = 300;
    cfg.write_pct = 50;
    cfg.unsupported_pct = 0;
    cfg.outstanding = 24;
    cfg.sets = 8;
    cfg.lines_per_set = 24;
    cfg.id_pool = 8;
    random_traffic(cfg);
    for (int round = 0; round < 3; round++) begin
      fork
        random_traffic(cfg);
        begin
          longint start;
          start = cycle_count;
          while (u_mem.rd_list.size() < 4 && cycle_count - start < 400) @(posedge clk);
          tb_note($sformatf("clean-all started with %0d fills in flight", u_mem.rd_list.size()));
          clean_all_checked();
        end
      join
    end
    final_check(1);
  endtask

  task test_wb_bresp_error();
    int unsigned set;
    line_addr_t lines[3];
    logic [31:0] info;
    predictable();
    set = set_at(0);
    for (int i = 0; i < 3; i++) lines[i] = line_at(set_at(i), 0);
    u_mem.bresp_error[lines[0]] = RESP_SLVERR;
    u_mem.bresp_error[lines[1]] = RESP_DECERR;
    u_mem.bresp_error[lines[2]] = RESP_SLVERR;

    // Eviction
    seq(write_txn(lines[0], 0, 1, BURST_INCR, 8'h81, STRB_FULL));
    fill_set(set, 1, 15);
    seq(read_txn(line_at(set, 16), 0, 1, BURST_INCR, 8'h82));
    drain();
    reg_read(REG_ERR_INFO, info);
    if (!info[0] || info[7:4] != 4'd9)
      tb_fail($sformatf("ERR_INFO %08h after an eviction B error", info));
    if (info[11:8] != 0) tb_fail($sformatf("ERR_INFO %08h: write-back events log way 0", info));
    reg_expect(REG_ERR_LINE_LO, 32'(lines[0]), "line of the write-back error");
    reg_expect(REG_ERR_LINE_HI, 32'(lines[0][39:32]), "line of the write-back error");
    reg_expect(REG_IRQ_STATUS, 32'h2, "UE status after a write-back error");
    reg_write(REG_ERR_INFO, 32'h1);
    reg_write(REG_IRQ_STATUS, 32'hF);

    // Set/way operation
    seq(write_txn(lines[1], 0, 1, BURST_INCR, 8'h83, STRB_FULL));
    setway(set_at(1), model.find_way(set_at(1), lines[1]), 0);
    reg_expect(REG_SETWAY_STATUS, 32'h2, "set/way FAIL after DECERR");
    reg_read(REG_ERR_INFO, info);
    if (!info[0] || info[7:4] != 4'd9)
      tb_fail($sformatf("ERR_INFO %08h after a set/way B error", info));
    reg_write(REG_ERR_INFO, 32'h1);

    // Clean-all
    seq(write_txn(lines[2], 1, 0, BURST_INCR, 8'h84, STRB_RANDOM));
    drain();
    clean_all(1);
    reg_read(REG_ERR_INFO, info);
    if (!info[0] || info[7:4] != 4'd9)
      tb_fail($sformatf("ERR_INFO %08h after a clean-all B error", info));
    reg_write(REG_ERR_INFO, 32'h1);
    u_mem.bresp_error.delete();
    final_check(1);
  endtask

  task test_random_maintenance();
    traffic_t cfg;
    random_knobs(0);
    cfg.requests = 1500;
    cfg.write_pct = 50;
    cfg.unsupported_pct = 2;
    cfg.outstanding = 20;
    cfg.sets = 6;
    cfg.lines_per_set = 24;
    cfg.id_pool = 8;
    fork
      random_traffic(cfg);
      begin
        while (u_axi.pending() == 0) @(posedge clk);
        for (int i = 0; i < 12; i++) begin
          repeat ($urandom_range(200, 800)) @(posedge clk);
          if (i % 4 == 3) clean_all_checked();
          else setway(set_at($urandom_range(5)), $urandom_range(WAYS - 1), $urandom_range(1) == 1);
        end
      end
    join
    final_check(1);
  endtask

  // BANK SPREAD
  typedef struct {
    line_addr_t line;
    bit write;
  } spread_request_t;

  // Runs one request list from sixteen requesters and returns the mean distinct banks per
  // drain start and the read hit rate in percent.
  task spread_run(input bit search_off, input spread_request_t requests[$], output real banks,
                  output real hit_rate);
    axi_id_t ids[16];
    cml_axi_txn t;
    int reads;
    int ar_base;
    int drain_base;
    longint bank_base;
    reset_slice(4);
    wait_init();
    reg_write(REG_CTRL, 32'(search_off));
    for (int n = 0; n < 8; n++) u_mem.controller_masks[n] = model.masks[n];
    u_mem.controller_on = 1;
    u_hint.peer_slices = 15;
    u_hint.slice_pct = 2;
    for (int i = 0; i < 16; i++) ids[i] = axi_id_t'(16 * i + 3);
    reads = 0;
    ar_base = u_mem.ar_log.size();
    drain_base = u_mem.drains;
    bank_base = u_mem.drain_bank_sum;
    foreach (requests[n]) begin
      throttle(32);
      if (requests[n].write) begin
        t = write_txn(requests[n].line, 0, 1, BURST_INCR, ids[n%16], STRB_FULL);
      end else begin
        t = read_txn(requests[n].line, 0, 1, BURST_INCR, ids[n%16]);
        reads++;
      end
      issue(t);
    end
    drain();
    u_hint.peer_slices = 0;
    if (u_mem.drains == drain_base) tb_fail("the controller model never started a drain");
    banks = real'(u_mem.drain_bank_sum - bank_base) / real'(u_mem.drains - drain_base);
    hit_rate = 100.0 * (1.0 - real'(u_mem.ar_log.size() - ar_base) / real'(reads));
    tb_note($sformatf(
            "search %s: %0d drains, %0.2f banks per drain start, read hit rate %0.2f%%",
            pick(
                search_off, "off", "on"
            ),
            u_mem.drains - drain_base,
            banks,
            hit_rate
            ));
  endtask

  task test_search_bank_spread();
    line_addr_t footprint[$];
    spread_request_t requests[$];
    spread_request_t request;
    real banks_on;
    real banks_off;
    real hits_on;
    real hits_off;
    logic [63:0] tag_mask;

    // Four times the capacity, with tags spread over every hashed address bit
    tag_mask = (64'd1 << (TAG_W < 28 ? TAG_W : 28)) - 1;
    for (int i = 0; i < 4 * SETS * WAYS; i++)
      footprint.push_back(tb_line_of(rand64() & tag_mask, i % SETS));
    for (int n = 0; n < 4 * SETS * WAYS; n++) begin
      request.line  = footprint[$urandom_range(footprint.size()-1)];
      request.write = ($urandom_range(99) < 70);
      requests.push_back(request);
    end
    spread_run(1, requests, banks_off, hits_off);
    spread_run(0, requests, banks_on, hits_on);
    $display("figure drain_banks_search_off %0.2f", banks_off);
    $display("figure drain_banks_search_on %0.2f", banks_on);
    $display("figure drain_banks_gain_percent %0.1f", 100.0 * (banks_on / banks_off - 1.0));
    $display("figure hit_rate_delta_points %0.2f", hits_on - hits_off);
    if (banks_on < 1.2 * banks_off) begin
      tb_fail($sformatf(
              "distinct banks per drain %0.2f with the search against %0.2f without, target +20%%",
              banks_on,
              banks_off
              ));
    end
    if (hits_on - hits_off > 1.0 || hits_off - hits_on > 1.0) begin
      tb_fail($sformatf(
              "hit rate %0.2f%% with the search against %0.2f%% without", hits_on, hits_off));
    end
    final_check(0);
  endtask

  // ERROR INJECTION
  localparam int WORD_ECC_W = WORD_W + WORD_CHECK_W;

  // Bits are flipped in the RAM models at a falling edge while the set is idle, so the next
  // read of the word sees them. Entry bits: tag, then state, then check bits. Word bits: 64
  // data bits, then 8 check bits.
  task flip_tag(input int unsigned set, input int unsigned way, input int bit_a,
                input int bit_b = -1);
    @(negedge clk);
    flip_tag_now(set, way, bit_a, bit_b);
  endtask

  function void flip_tag_now(input int unsigned set, input int unsigned way, input int bit_a,
                             input int bit_b = -1);
    logic [TAG_ROW_W-1:0] row;
    row = u_dut.u_tag_pipe.u_tag_ram.g_flops.memory[set];
    row[way*TAG_ENTRY_W+bit_a] = ~row[way*TAG_ENTRY_W+bit_a];
    if (bit_b >= 0) row[way*TAG_ENTRY_W+bit_b] = ~row[way*TAG_ENTRY_W+bit_b];
    u_dut.u_tag_pipe.u_tag_ram.g_flops.memory[set] = row;
    victim_tag_flip(set, way, bit_a, bit_b);
    tb_trace($sformatf("tag flip set %0d way %0d bits %0d %0d", set, way, bit_a, bit_b));
  endfunction

  function logic [BEAT_ECC_W-1:0] flip_word(input logic [BEAT_ECC_W-1:0] value, input int word,
                                            input int bit_a, input int bit_b);
    value[WORD_ECC_W*word+bit_a] = ~value[WORD_ECC_W*word+bit_a];
    if (bit_b >= 0) value[WORD_ECC_W*word+bit_b] = ~value[WORD_ECC_W*word+bit_b];
    return value;
  endfunction

  task flip_data(input int unsigned set, input int unsigned way, input int beat, input int word,
                 input int bit_a, input int bit_b = -1);
    int unsigned index;
    index = set * WAYS + way;
    @(negedge clk);
    if (beat == 0) begin
      u_dut.u_data.g_bank[0].u_sram.g_flops.memory[index] =
          flip_word(u_dut.u_data.g_bank[0].u_sram.g_flops.memory[index], word, bit_a, bit_b);
    end else begin
      u_dut.u_data.g_bank[1].u_sram.g_flops.memory[index] =
          flip_word(u_dut.u_data.g_bank[1].u_sram.g_flops.memory[index], word, bit_a, bit_b);
    end
  endtask

  task flip_wbq(input int entry, input int beat, input int word, input int bit_a,
                input int bit_b = -1);
    @(negedge clk);
    if (beat == 0) begin
      u_dut.u_wbq.g_bank[0].u_sram.g_flops.memory[entry] =
          flip_word(u_dut.u_wbq.g_bank[0].u_sram.g_flops.memory[entry], word, bit_a, bit_b);
    end else begin
      u_dut.u_wbq.g_bank[1].u_sram.g_flops.memory[entry] =
          flip_word(u_dut.u_wbq.g_bank[1].u_sram.g_flops.memory[entry], word, bit_a, bit_b);
    end
  endtask

  // The WBQ entry whose data words equal the given line, or -1.
  function int wbq_entry_of(input line_data_t data);
    logic [BEAT_ECC_W-1:0] beat[BEATS];
    int found;
    bit same;
    found = -1;
    for (int entry = 0; entry < WBQ_ENTRIES; entry++) begin
      beat[0] = u_dut.u_wbq.g_bank[0].u_sram.g_flops.memory[entry];
      beat[1] = u_dut.u_wbq.g_bank[1].u_sram.g_flops.memory[entry];
      same = 1;
      for (int w = 0; w < LINE_WORDS; w++) begin
        if (beat[w/WORDS_PER_BEAT][WORD_ECC_W*(w%WORDS_PER_BEAT)+:WORD_W] !== data[64*w+:64])
          same = 0;
      end
      if (same) begin
        if (found >= 0) return -2;
        found = entry;
      end
    end
    return found;
  endfunction

  // Tag and data events log the set alone.
  function line_addr_t set_line(input int unsigned set);
    return tb_line_of(64'd0, set);
  endfunction

  // ERROR LOG
  task clear_errors();
    reg_write(REG_ERR_INFO, 32'h1);
    reg_write(REG_ERR_COUNT, 32'h0);
    reg_write(REG_IRQ_STATUS, 32'hF);
  endtask

  task expect_error(input err_kind_e kind, input line_addr_t line, input int way,
                    input int overflow, input string what);
    logic [31:0] info;
    reg_read(REG_ERR_INFO, info);
    if (!info[0] || info[7:4] != kind || info[11:8] != 4'(way) ||
        (overflow >= 0 && info[1] != overflow[0])) begin
      tb_fail($sformatf(
              "%s: ERR_INFO %08h, expected valid, kind %0d, way %0d, overflow %0d",
              what,
              info,
              kind,
              way,
              overflow
              ));
    end
    reg_expect(REG_ERR_LINE_LO, 32'(line), {what, ", line bits [31:0]"});
    reg_expect(REG_ERR_LINE_HI, 32'(line[39:32]), {what, ", line bits [39:32]"});
  endtask

  task expect_counts(input int ce, input int ue, input string what);
    reg_expect(REG_ERR_COUNT, {16'(ue), 16'(ce)}, {what, ", ERR_COUNT"});
  endtask

  task read_counts(output int ce, output int ue);
    logic [31:0] value;
    reg_read(REG_ERR_COUNT, value);
    ce = int'(value[15:0]);
    ue = int'(value[31:16]);
  endtask

  task expect_resp(input cml_axi_txn t, input logic [1:0] first, input logic [1:0] second,
                   input string what);
    if (t.rresp[0] != first || (t.len == 1 && t.rresp[1] != second)) begin
      tb_fail($sformatf(
              "%s: %s RRESP %0d,%0d, expected %0d,%0d",
              what,
              t.describe(),
              t.rresp[0],
              (t.len == 1) ? t.rresp[1] : 2'd0,
              first,
              second
              ));
    end
  endtask

  // TAG ERRORS
  task test_ecc_tag_errors();
    int unsigned set;
    line_addr_t a;
    line_addr_t b;
    int aw_base;
    int ar_base;
    predictable();
    bound_on = 1;
    set = set_at(0);
    a = line_at(set, 0);
    b = line_at(set, 1);
    seq(read_txn(a, 0, 1, BURST_INCR, rand_id()));
    if (model.find_way(set, a) != 0) tb_fail("test setup: A not predicted in way 0");

    // Single-bit errors in tag, check and state bits of a valid entry
    flip_tag(set, 0, 5);
    seq(read_txn(a, 0, 1, BURST_INCR, rand_id()));
    expect_error(ERR_TAG_CE, set_line(set), 0, 0, "tag bit flipped in way 0");
    expect_counts(1, 0, "tag CE");
    reg_expect(REG_IRQ_STATUS, 32'h1, "CE status after a tag CE");
    seq(read_txn(a, 1, 1, BURST_WRAP, rand_id()));
    expect_counts(1, 0, "second hit after a tag CE (corrected entry written back)");
    clear_errors();
    flip_tag(set, 0, TAG_W + STATE_W + 2);
    seq(read_txn(a, 0, 0, BURST_INCR, rand_id()));
    expect_error(ERR_TAG_CE, set_line(set), 0, 0, "check bit flipped in way 0");
    clear_errors();
    flip_tag(set, 0, TAG_W);
    seq(read_txn(a, 0, 0, BURST_INCR, rand_id()));
    expect_error(ERR_TAG_CE, set_line(set), 0, 0, "state bit flipped in way 0");

    // INVALID entries: a flipped state bit must not make a way valid
    clear_errors();
    flip_tag(set, 9, TAG_W);
    seq(read_txn(a, 0, 1, BURST_INCR, rand_id()));
    expect_error(ERR_TAG_CE, set_line(set), 9, 0, "state bit flipped in INVALID way 9");
    seq(read_txn(a, 0, 1, BURST_INCR, rand_id()));
    expect_counts(1, 0, "tag CE in way 9 written back");

    // Two correctable entries in one pass are one event at the lowest way
    clear_errors();
    flip_tag(set, 6, 1);
    flip_tag(set, 3, 20);
    seq(read_txn(a, 0, 1, BURST_INCR, rand_id()));
    expect_error(ERR_TAG_CE, set_line(set), 3, 0, "tag CEs in ways 3 and 6");
    expect_counts(1, 0, "tag CEs in one pass");

    // Double-bit error in a DIRTY entry: the line is dropped without write-back
    clear_errors();
    seq(write_txn(b, 0, 1, BURST_INCR, rand_id(), STRB_FULL));
    if (model.find_way(set, b) != 1) tb_fail("test setup: B not predicted in way 1");
    flip_tag(set, 1, 2, TAG_W + 1);
    model.state[set][1] = LINE_INVALID;
    model.drop_line(b, u_mem.peek_data(b), u_mem.peek_poison(b));
    aw_base = u_mem.aw_count;
    ar_base = u_mem.ar_log.size();
    seq(read_txn(b, 0, 1, BURST_INCR, rand_id()));
    expect_error(ERR_TAG_UE, set_line(set), 1, 0, "double-bit error in DIRTY way 1");
    expect_counts(0, 1, "tag UE");
    reg_expect(REG_IRQ_STATUS, 32'h2, "UE status after a tag UE");
    if (count_ars(ar_base, b) != 1) tb_fail("line with a tag UE was not fetched again");
    if (u_mem.aw_count != aw_base) tb_fail("line with a tag UE was written back");
    seq(read_txn(b, 1, 1, BURST_WRAP, rand_id()));
    expect_counts(0, 1, "hit after the tag UE (entry rewritten)");

    // Double-bit error in a CLEAN entry: the line is fetched again
    clear_errors();
    flip_tag(set, 0, 7, 8);
    model.state[set][0] = LINE_INVALID;
    ar_base = u_mem.ar_log.size();
    seq(read_txn(a, 0, 1, BURST_INCR, rand_id()));
    expect_error(ERR_TAG_UE, set_line(set), 0, 0, "double-bit error in CLEAN way 0");
    if (count_ars(ar_base, a) != 1) tb_fail("CLEAN line with a tag UE was not fetched again");

    // UE ahead of CE in one pass, lowest UE way logged
    clear_errors();
    flip_tag(set, 4, 3);
    flip_tag(set, 12, 1, 30);
    flip_tag(set, 10, 0, TAG_W + STATE_W);
    seq(read_txn(a, 0, 1, BURST_INCR, rand_id()));
    expect_error(ERR_TAG_UE, set_line(set), 10, 0, "tag UE in ways 10 and 12 with a CE in way 4");
    expect_counts(0, 1, "one event for one pass");
    seq(read_txn(a, 0, 1, BURST_INCR, rand_id()));
    expect_counts(0, 1, "entries rewritten after mixed errors");

    // An event while the log is held sets OVERFLOW only
    flip_tag(set, 5, 9);
    seq(read_txn(a, 0, 1, BURST_INCR, rand_id()));
    expect_error(ERR_TAG_UE, set_line(set), 10, 1, "log held over a later CE");
    expect_counts(1, 1, "counts after a later CE");
    reg_expect(REG_IRQ_STATUS, 32'h3, "CE and UE status");
    reg_write(REG_ERR_INFO, 32'h0);
    reg_expect(REG_ERR_INFO, 32'h0000_0A23, "ERR_INFO after writing 0 to VALID");
    reg_write(REG_ERR_INFO, 32'h1);
    reg_expect(REG_ERR_INFO, 32'h0, "ERR_INFO after clearing VALID");
    reg_expect(REG_ERR_LINE_LO, 32'h0, "ERR_LINE_LO after clearing VALID");
    reg_expect(REG_ERR_LINE_HI, 32'h0, "ERR_LINE_HI after clearing VALID");

    // Maintenance passes correct and drop entries as requests do
    set = set_at(3);
    for (int k = 0; k < WAYS; k++) begin
      seq(write_txn(line_at(set, k), 0, 1, BURST_INCR, rand_id(), STRB_FULL));
    end
    clear_errors();
    flip_tag(set, 5, 4);
    setway(set, 5, 0);
    expect_error(ERR_TAG_CE, set_line(set), 5, 0, "tag CE under a set/way clean");
    clear_errors();
    aw_base = u_mem.aw_count;
    flip_tag(set, 6, 1, TAG_W + 2);
    model.state[set][6] = LINE_INVALID;
    model.drop_line(line_at(set, 6), u_mem.peek_data(line_at(set, 6)), u_mem.peek_poison(
                    line_at(set, 6)));
    setway(set, 6, 0);
    expect_error(ERR_TAG_UE, set_line(set), 6, 0, "tag UE under a set/way clean");
    if (u_mem.aw_count != aw_base) tb_fail("set/way clean wrote back a line with a tag UE");
    seq(read_txn(line_at(set, 6), 0, 1, BURST_INCR, rand_id()));

    // Tag CE in a DIRTY victim on a tag bit that enters the bank hash (PA[17]): the write-back
    // uses the corrected line address, and the hint carries the bank of the stored bits.
    clear_errors();
    flip_tag(set, 0, (11 >= INDEX_POS + SET_W) ? 11 - SET_W : 11);
    model.raw_bank_next = model.bank(line_at(set, 0) ^ (line_addr_t'(1) << 11));
    model.raw_bank_next_valid = 1;
    seq(read_txn(line_at(set, 16), 0, 1, BURST_INCR, rand_id()));
    drain();
    expect_error(ERR_TAG_CE, set_line(set), 0, 0, "tag CE in a DIRTY victim");
    final_check(1);
  endtask

  // DATA ERRORS
  task test_ecc_data_errors();
    int unsigned set;
    line_addr_t lines[4];
    cml_axi_txn t;
    int ce;
    int ue;
    predictable();
    bound_on = 1;
    set = set_at(1);
    for (int k = 0; k < 4; k++) begin
      lines[k] = line_at(set, k);
      seq(write_txn(lines[k], 0, 1, BURST_INCR, rand_id(), STRB_FULL));
      if (model.find_way(set, lines[k]) != k) tb_fail("test setup: line not in its way");
    end

    // Correctable word on a read hit, stored word left as it is
    clear_errors();
    flip_data(set, 0, 0, 1, 17);
    t = read_txn(lines[0], 0, 1, BURST_INCR, rand_id());
    seq(t);
    expect_resp(t, RESP_OKAY, RESP_OKAY, "data CE");
    expect_error(ERR_DATA_CE, set_line(set), 0, 0, "data CE on a read hit");
    expect_counts(1, 0, "data CE");
    seq(read_txn(lines[0], 1, 1, BURST_WRAP, rand_id()));
    expect_counts(2, 0, "second read of the same CE word");
    seq(read_txn(lines[0], 1, 0, BURST_INCR, rand_id()));
    expect_counts(2, 0, "read of the other beat");

    // Correctable word under a read-modify-write
    clear_errors();
    flip_data(set, 1, 1, 2, 40);
    t = write_txn(lines[1], 1, 0, BURST_INCR, rand_id(), STRB_NONE);
    t.wstrb[0][19:16] = 4'hF;
    seq(t);
    expect_error(ERR_DATA_CE, set_line(set), 1, 0, "data CE under a partial write");
    expect_counts(1, 0, "data CE under a partial write");
    seq(read_txn(lines[1], 0, 1, BURST_INCR, rand_id()));
    expect_counts(1, 0, "read after the merge (word rewritten)");

    // Uncorrectable word on a read hit: SLVERR on its beat only
    clear_errors();
    flip_data(set, 2, 1, 3, 5, 61);
    model.poison_word(lines[2], 7);
    t = read_txn(lines[2], 0, 1, BURST_INCR, rand_id());
    seq(t);
    expect_resp(t, RESP_OKAY, RESP_SLVERR, "data UE in beat 1");
    expect_error(ERR_DATA_UE, set_line(set), 2, 0, "data UE on a read hit");
    expect_counts(0, 1, "data UE");
    reg_expect(REG_IRQ_STATUS, 32'h2, "UE status after a data UE");
    t = read_txn(lines[2], 0, 0, BURST_INCR, rand_id());
    seq(t);
    expect_resp(t, RESP_OKAY, RESP_OKAY, "beat without the UE word");
    expect_counts(0, 1, "read of the other beat");

    // Partial write over an uncorrectable word stores it poisoned
    clear_errors();
    flip_data(set, 3, 0, 1, 0, 66);
    model.poison_word(lines[3], 1);
    t = write_txn(lines[3], 0, 0, BURST_INCR, rand_id(), STRB_NONE);
    t.wstrb[0][11:8] = 4'hF;
    seq(t);
    expect_error(ERR_DATA_UE, set_line(set), 3, 0, "partial write over a UE word");
    expect_counts(0, 1, "partial write over a UE word");
    t = read_txn(lines[3], 0, 1, BURST_INCR, rand_id());
    seq(t);
    expect_resp(t, RESP_SLVERR, RESP_OKAY, "word stored poisoned");
    expect_counts(0, 2, "read of the poisoned word");

    // A write of the whole word stores it clean again
    t = write_txn(lines[3], 0, 0, BURST_INCR, rand_id(), STRB_NONE);
    t.wstrb[0][15:8] = 8'hFF;
    seq(t);
    read_counts(ce, ue);
    tb_note($sformatf("counts after a full-word write over the poisoned word: CE %0d UE %0d", ce, ue
            ));
    t = read_txn(lines[3], 0, 1, BURST_INCR, rand_id());
    seq(t);
    expect_resp(t, RESP_OKAY, RESP_OKAY, "word rewritten in full");
    expect_counts(ce, ue, "read after the full-word write");
    final_check(1);
  endtask

  // WRITE-BACK ERRORS
  // D is written into way 0 of an empty set and evicted by the seventeenth line, with AW and W
  // held so that its write-back stays in the WBQ.
  task evict_held(input int unsigned set, input line_addr_t d, output int entry);
    seq(write_txn(d, 0, 1, BURST_INCR, rand_id(), STRB_FULL));
    if (model.find_way(set, d) != 0) tb_fail("test setup: D not predicted in way 0");
    fill_set(set, 1, 15);
    u_mem.aw_stall = 1;
    u_mem.w_stall  = 1;
    seq(read_txn(line_at(set, 16), 0, 1, BURST_INCR, rand_id()));
    if (model.find_way(set, d) >= 0) tb_fail("test setup: D not evicted");
    entry = wbq_entry_of(model.newest(d).data);
    if (entry < 0) tb_fail($sformatf("test setup: no single WBQ entry holds D (%0d)", entry));
  endtask

  task release_writebacks();
    u_mem.aw_stall = 0;
    u_mem.w_stall  = 0;
    drain();
  endtask

  task test_wb_single_bit_error();
    line_addr_t d;
    int unsigned set;
    int entry;
    int ce;
    int ue;
    logic [31:0] info;
    cml_axi_txn t;
    predictable();

    // Correctable word in a held write-back: corrected on W
    set = set_at(2);
    d   = line_at(set, 0);
    evict_held(set, d, entry);
    clear_errors();
    flip_wbq(entry, 1, 2, 13);
    release_writebacks();
    model.check_memory(d, u_mem.peek_data(d), u_mem.peek_poison(d));
    expect_error(ERR_WB_CE, d, 0, 0, "WBQ CE on W");
    expect_counts(1, 0, "WBQ CE on W");

    // Correctable word in the data array of a DIRTY victim
    set = set_at(3);
    d   = line_at(set, 0);
    seq(write_txn(d, 0, 1, BURST_INCR, rand_id(), STRB_FULL));
    fill_set(set, 1, 15);
    clear_errors();
    flip_data(set, 0, 0, 0, 33);
    seq(read_txn(line_at(set, 16), 0, 1, BURST_INCR, rand_id()));
    drain();
    model.check_memory(d, u_mem.peek_data(d), u_mem.peek_poison(d));
    reg_read(REG_ERR_INFO, info);
    read_counts(ce, ue);
    tb_note($sformatf("victim CE in the data array: ERR_INFO %08h, CE %0d UE %0d", info, ce, ue));
    if (info[7:4] == ERR_DATA_CE) begin
      expect_error(ERR_DATA_CE, set_line(set), 0, 0, "victim CE in the data array");
    end else begin
      expect_error(ERR_WB_CE, d, 0, 0, "victim CE in the data array");
    end
    if (ce < 1 || ce > 2 || ue != 0) tb_fail("victim CE counted as an uncorrectable event");

    // Uncorrectable word in the data array of a DIRTY victim: sent with its WUSER bit
    set = set_at(7);
    d   = line_at(set, 0);
    seq(write_txn(d, 0, 1, BURST_INCR, rand_id(), STRB_FULL));
    fill_set(set, 1, 15);
    clear_errors();
    flip_data(set, 0, 1, 3, 20, 21);
    model.poison_word(d, 7);
    seq(read_txn(line_at(set, 16), 0, 1, BURST_INCR, rand_id()));
    drain();
    if (u_mem.peek_poison(d) != 8'b1000_0000) begin
      tb_fail($sformatf("memory poison %b after a victim UE in word 7", u_mem.peek_poison(d)));
    end
    reg_read(REG_ERR_INFO, info);
    read_counts(ce, ue);
    tb_note($sformatf("victim UE in the data array: ERR_INFO %08h, CE %0d UE %0d", info, ce, ue));
    if (info[7:4] == ERR_DATA_UE) begin
      expect_error(ERR_DATA_UE, set_line(set), 0, 0, "victim UE in the data array");
    end else begin
      expect_error(ERR_WB_UE, d, 0, 0, "victim UE in the data array");
    end
    if (ue < 1 || ue > 2 || ce != 0) tb_fail("victim UE counted as a correctable event");

    // Uncorrectable word in a held write-back: WUSER, then SLVERR after a later miss
    set = set_at(4);
    d   = line_at(set, 0);
    evict_held(set, d, entry);
    clear_errors();
    flip_wbq(entry, 1, 1, 9, 50);
    model.poison_word(d, 5);
    release_writebacks();
    expect_error(ERR_WB_UE, d, 0, 0, "WBQ UE on W");
    expect_counts(0, 1, "WBQ UE on W");
    if (u_mem.peek_poison(d) != 8'b0010_0000) begin
      tb_fail($sformatf("memory poison %b after a WBQ UE in word 5", u_mem.peek_poison(d)));
    end
    clear_errors();
    t = read_txn(d, 0, 1, BURST_INCR, rand_id());
    seq(t);
    expect_resp(t, RESP_OKAY, RESP_SLVERR, "line read back after a poisoned write-back");
    expect_error(ERR_FILL_POISON, d, model.find_way(set, d), 0, "fill of the poisoned line");
    expect_counts(0, 1, "fill poison, the read served from the fill logs nothing");

    // Correctable word in an entry that a miss forwards from
    set = set_at(5);
    d   = line_at(set, 0);
    evict_held(set, d, entry);
    clear_errors();
    flip_wbq(entry, 1, 2, 44);
    t = read_txn(d, 0, 1, BURST_INCR, rand_id());
    seq(t);
    expect_resp(t, RESP_OKAY, RESP_OKAY, "forward with a CE");
    expect_error(ERR_WB_CE, d, 0, 0, "WBQ CE on a forward");
    expect_counts(1, 0, "WBQ CE on a forward");
    seq(read_txn(d, 1, 1, BURST_WRAP, rand_id()));
    expect_counts(1, 0, "hit after the forward (stored corrected)");
    release_writebacks();
    expect_counts(2, 0, "the same CE word read again by W");

    // Uncorrectable word in an entry that a miss forwards from
    set = set_at(6);
    d   = line_at(set, 0);
    evict_held(set, d, entry);
    clear_errors();
    flip_wbq(entry, 1, 0, 3, 4);
    model.poison_word(d, 4);
    t = read_txn(d, 0, 1, BURST_INCR, rand_id());
    seq(t);
    expect_resp(t, RESP_OKAY, RESP_SLVERR, "forward with a UE");
    expect_error(ERR_WB_UE, d, 0, 0, "WBQ UE on a forward");
    expect_counts(0, 1, "forward UE, the read served from the fill logs nothing");
    release_writebacks();
    expect_counts(0, 2, "the same UE word sent on W");
    final_check(1);
  endtask

  // FILL ERRORS
  // Requests issued one after another onto one miss, each write answered before the next one
  // is issued, so that every request waits on the MSHR in a known order.
  task merged_on_fill(input cml_axi_txn group[$], output cml_mem_rd fill);
    int ar_base;
    ar_base = u_mem.ar_log.size();
    foreach (group[i]) begin
      issue_predicted(group[i]);
      if (group[i].is_write) wait_txn(group[i]);
      else repeat (8) @(posedge clk);
    end
    wait_all(group);
    settle();
    if (count_ars(ar_base, group[0].line()) != 1 || u_mem.ar_log.size() != ar_base + 1) begin
      tb_fail("expected exactly one fill for the merged requests");
    end
    fill = u_mem.ar_log[ar_base];
    foreach (group[i]) begin
      if (group[i].t_addr >= fill.t_first) begin
        tb_fail($sformatf("test setup: %s issued after the fill began", group[i].describe()));
      end
      if (group[i].is_write && group[i].t_last >= fill.t_first) begin
        tb_fail($sformatf(
                "%s answered at %0d, after the fill began at %0d",
                group[i].describe(),
                group[i].t_last,
                fill.t_first
                ));
      end
    end
  endtask

  task test_fill_errors();
    line_addr_t line;
    cml_axi_txn group[$];
    cml_axi_txn t;
    cml_mem_rd fill;
    int ce;
    int ue;
    predictable();
    u_mem.rd_latency = 200;

    // Response error on beat 1 with reads and a partial write waiting
    line = line_at(set_at(7), 0);
    u_mem.rresp_error[line] = 2'b10;
    clear_errors();
    group.delete();
    group.push_back(read_txn(line, 0, 1, BURST_INCR, 8'h91));
    t = write_txn(line, 1, 0, BURST_INCR, 8'h92, STRB_NONE);
    t.wstrb[0][3:0] = 4'hF;
    group.push_back(t);
    group.push_back(read_txn(line, 1, 1, BURST_WRAP, 8'h93));
    group.push_back(read_txn(line, 0, 0, BURST_INCR, 8'h94));
    merged_on_fill(group, fill);
    expect_resp(group[0], RESP_OKAY, RESP_SLVERR, "primary read of a fill with beat 1 SLVERR");
    expect_resp(group[2], RESP_SLVERR, RESP_OKAY, "waiting read after a partial write");
    expect_resp(group[3], RESP_OKAY, RESP_OKAY, "waiting read of beat 0");
    expect_error(ERR_FILL_RESP, line, 0, 1, "fill with a response error");
    expect_counts(0, 3, "fill beat, the waiting read's SLVERR beat and the partial write");
    reg_expect(REG_IRQ_STATUS, 32'h2, "UE status after a fill error");

    // RUSER poison on one word with five requests waiting
    line = line_at(set_at(8), 0);
    u_mem.inject_poison(line, 8'b0000_0100);
    clear_errors();
    group.delete();
    group.push_back(read_txn(line, 1, 1, BURST_WRAP, 8'hA1));
    t = write_txn(line, 0, 0, BURST_INCR, 8'hA2, STRB_NONE);
    t.wstrb[0][19:16] = 4'hF;
    group.push_back(t);
    group.push_back(read_txn(line, 0, 0, BURST_INCR, 8'hA3));
    t = write_txn(line, 0, 0, BURST_INCR, 8'hA4, STRB_NONE);
    t.wstrb[0][23:16] = 8'hFF;
    t.wstrb[0][1:0] = 2'b11;
    group.push_back(t);
    group.push_back(read_txn(line, 0, 1, BURST_INCR, 8'hA5));
    merged_on_fill(group, fill);
    expect_resp(group[0], RESP_OKAY, RESP_SLVERR, "primary read of a fill with RUSER poison");
    expect_resp(group[2], RESP_SLVERR, RESP_OKAY, "waiting read after a partial write");
    expect_resp(group[4], RESP_OKAY, RESP_OKAY, "waiting read after a full-word write");
    expect_error(ERR_FILL_POISON, line, 0, 1, "fill with RUSER poison");
    read_counts(ce, ue);
    tb_note($sformatf("RUSER fill with five waiting requests: CE %0d UE %0d", ce, ue));
    if (ce != 0 || ue < 3 || ue > 4) begin
      tb_fail($sformatf(
              "RUSER fill: CE %0d UE %0d, expected UE 3 (fill, the waiting read's SLVERR beat, partial write) or 4 (full-word write also counted)",
              ce,
              ue
              ));
    end

    // Response error and RUSER bits on one beat: one ERR_FILL_RESP event
    u_mem.rd_latency = 20;
    line = line_at(set_at(9), 0);
    u_mem.rresp_error[line] = 2'b01;
    u_mem.inject_poison(line, 8'b0000_0010);
    clear_errors();
    t = read_txn(line, 0, 1, BURST_INCR, 8'hB1);
    seq(t);
    expect_resp(t, RESP_SLVERR, RESP_OKAY, "fill beat with a response error and RUSER");
    expect_error(ERR_FILL_RESP, line, 0, 0, "fill beat with a response error and RUSER");
    expect_counts(0, 1, "fill beat, the read served from it logs nothing");
    final_check(1);
  endtask

  // INTERRUPTS
  bit irq_low_watch = 0;

  task watch_irq_low();
    fork
      while (irq_low_watch) begin
        @(posedge clk);
        if (irq_low_watch && irq !== 1'b0) tb_fail("o_irq high with IRQ_ENABLE zero");
      end
    join_none
  endtask

  task expect_irq(input bit level, input string what);
    repeat (2) @(posedge clk);
    if (irq !== level) tb_fail($sformatf("%s: o_irq %b, expected %b", what, irq, level));
  endtask

  task test_irq_status_enable();
    int unsigned set;
    line_addr_t a;
    cml_axi_txn t;
    int count;
    predictable();
    set = set_at(10);
    a   = line_at(set, 0);
    seq(write_txn(a, 0, 1, BURST_INCR, rand_id(), STRB_FULL));

    // Every status bit is set by its event with the interrupt disabled
    irq_low_watch = 1;
    watch_irq_low();
    flip_tag(set, 5, 3);
    seq(read_txn(a, 0, 1, BURST_INCR, rand_id()));
    reg_expect(REG_IRQ_STATUS, 32'h1, "CE status");
    flip_tag(set, 6, 3, 9);
    seq(read_txn(a, 0, 1, BURST_INCR, rand_id()));
    reg_expect(REG_IRQ_STATUS, 32'h3, "UE status");
    setway(set, 0, 0);
    reg_expect(REG_IRQ_STATUS, 32'hB, "SETWAY_DONE status");
    clean_all();
    reg_expect(REG_IRQ_STATUS, 32'hF, "CLEANALL_DONE status");
    irq_low_watch = 0;
    @(posedge clk);

    // Each enable bit gates its own status bit
    for (int b = 0; b < 4; b++) begin
      reg_write(REG_IRQ_ENABLE, 32'h1 << b);
      expect_irq(1, $sformatf("enable bit %0d with its status set", b));
      reg_write(REG_IRQ_ENABLE, 32'h0);
      expect_irq(0, $sformatf("enable bit %0d cleared", b));
    end

    // Write-1-clear, one bit at a time
    reg_write(REG_IRQ_STATUS, 32'h0);
    reg_expect(REG_IRQ_STATUS, 32'hF, "IRQ_STATUS after writing 0");
    reg_write(REG_IRQ_STATUS, 32'hFFFF_FFF0);
    reg_expect(REG_IRQ_STATUS, 32'hF, "IRQ_STATUS after writing reserved bits");
    reg_write(REG_IRQ_ENABLE, 32'h1);
    expect_irq(1, "CE enabled");
    reg_write(REG_IRQ_STATUS, 32'h1);
    reg_expect(REG_IRQ_STATUS, 32'hE, "IRQ_STATUS after clearing CE");
    expect_irq(0, "CE cleared, other bits disabled");
    reg_write(REG_IRQ_ENABLE, 32'hF);
    expect_irq(1, "all enabled");
    for (int b = 1; b < 4; b++) begin
      reg_write(REG_IRQ_STATUS, 32'h1 << b);
      reg_expect(REG_IRQ_STATUS, 32'hF & ~((32'h2 << b) - 1), "IRQ_STATUS while clearing");
      expect_irq(b != 3, $sformatf("status bit %0d cleared", b));
    end

    // An enabled event raises o_irq, a disabled one does not
    reg_write(REG_IRQ_ENABLE, 32'h2);
    flip_tag(set, 7, 3);
    seq(read_txn(a, 0, 1, BURST_INCR, rand_id()));
    reg_expect(REG_IRQ_STATUS, 32'h1, "CE status with only UE enabled");
    expect_irq(0, "CE with only UE enabled");
    flip_tag(set, 8, 1, 2);
    seq(read_txn(a, 0, 1, BURST_INCR, rand_id()));
    expect_irq(1, "UE with UE enabled");
    reg_write(REG_IRQ_STATUS, 32'hF);
    expect_irq(0, "all status cleared");
    reg_write(REG_IRQ_ENABLE, 32'h0);

    // The log holds the first event, counts are cleared by any write
    reg_expect(REG_ERR_INFO, 32'h0000_0513, "ERR_INFO holds the first tag CE with overflow");
    reg_write(REG_ERR_COUNT, 32'h1234_5678);
    expect_counts(0, 0, "after a nonzero write to ERR_COUNT");
    reg_write(REG_ERR_INFO, 32'h1);

    // Saturation: every two-beat read of A gives one CE and one UE event
    seq(write_txn(a, 0, 1, BURST_INCR, rand_id(), STRB_FULL));
    flip_data(set, 0, 0, 2, 11);
    flip_data(set, 0, 1, 3, 2, 3);
    model.poison_word(a, 7);
    count = 70000;
    for (int i = 0; i < count; i++) begin
      throttle(16);
      issue(read_txn(a, 0, 1, BURST_INCR, 8'(i)));
    end
    drain();
    expect_counts(32'hFFFF, 32'hFFFF, $sformatf("after %0d reads with a CE and a UE word", count));
    seq(read_txn(a, 0, 1, BURST_INCR, rand_id()));
    expect_counts(32'hFFFF, 32'hFFFF, "one more event at saturation");
    reg_write(REG_ERR_COUNT, 32'h0);
    expect_counts(0, 0, "counts cleared after saturation");
    reg_expect(REG_ERR_INFO, 32'h0000_0033, "first data CE logged with overflow");
    final_check(1);
  endtask

  // RESET
  // An AR and an APB read offered in the first cycle after the initialization bound are both
  // taken in that cycle.
  task access_at_init_end();
    cml_axi_txn t;
    logic [31:0] data;
    bit err;
    if (cycle_count >= release_cycle + longint'(SETS) + 6)
      tb_fail("test setup: bound already past");
    quiet_knobs();
    t = read_txn(line_at(set_at($urandom_range(SETS - 1)), 40), 0, 1, BURST_INCR, rand_id());
    if (!model.known(t.line())) begin
      model.touch(t.line(), u_mem.peek_data(t.line()), u_mem.peek_poison(t.line()));
    end
    fork
      begin
        while (cycle_count < release_cycle + longint'(SETS) + 7) @(negedge clk);
        u_axi.push(t);
      end
      begin
        while (cycle_count < release_cycle + longint'(SETS) + 6) @(negedge clk);
        u_apb.access(0, REG_ID, '0, data, err);
        if (u_apb.last_wait != 0 || err || data[31:16] != 16'h4C4C) begin
          tb_fail($sformatf(
                  "APB read in cycle %0d: waits %0d PSLVERR %0d data %08h",
                  SETS + 9,
                  u_apb.last_wait,
                  err,
                  data
                  ));
        end
      end
    join
    wait_txn(t);
    if (t.t_addr != t.t_offer || t.t_addr - release_cycle + 1 != longint'(SETS) + 9) begin
      tb_fail($sformatf(
              "AR offered in cycle %0d taken in cycle %0d",
              t.t_offer - release_cycle + 1,
              t.t_addr - release_cycle + 1
              ));
    end
    tb_note($sformatf("AR and APB read offered in cycle %0d both taken at once", SETS + 9));
  endtask

  // Resets the slice with peer input 0 announcing one bank and every other hint input busy,
  // from before the reset until `after` cycles past its release.
  task reset_with_hints(input int cycles, input bank_t bank, input int after);
    u_hint.peer_hold_bank = bank;
    @(negedge clk);
    u_hint.peer_hold = 1;
    u_hint.peer_pct  = 100;
    u_hint.clear_pct = 100;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    u_hint.clear_pct = 0;
    if (after == 0) begin
      u_hint.peer_hold = 0;
      u_hint.peer_pct  = 0;
    end
    @(posedge clk);
    process_events();
    model.reset();
    hint_pending.delete();
    rst_n <= 1'b1;
    release_cycle = cycle_count + 1;
    u_axi.last_progress = cycle_count;
    u_mem.last_progress = cycle_count;
    @(posedge clk);
    if (after > 0) begin
      repeat (after - 1) @(posedge clk);
      @(negedge clk);
      u_hint.peer_hold = 0;
      u_hint.peer_pct  = 0;
    end
  endtask

  // Resets the slice in the setup phase (0) or the access phase (1) of an APB write, or one
  // cycle after it completed (2). The APB master drops PSEL in reset with the slice.
  task reset_during_apb(input int phase, input bit write, input logic [11:0] addr,
                        input logic [31:0] data, input int cycles);
    u_apb.hold_mode = 1;
    @(posedge clk);
    u_apb.hold_setup(write, addr, data);
    if (phase == 0) rst_n <= 1'b0;
    @(posedge clk);
    u_apb.hold_enable();
    if (phase == 1) rst_n <= 1'b0;
    @(posedge clk);
    if (phase == 2 && pready !== 1'b1) tb_fail("APB access not completed in its first cycle");
    u_apb.hold_release();
    if (phase == 2) rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    process_events();
    model.reset();
    hint_pending.delete();
    rst_n <= 1'b1;
    release_cycle = cycle_count + 1;
    u_axi.last_progress = cycle_count;
    u_mem.last_progress = cycle_count;
    u_apb.hold_mode = 0;
    @(posedge clk);
  endtask

  task test_reset_apb_mid_access();
    logic [11:0] addrs[9];
    logic [31:0] values[9];
    logic [31:0] command;
    int unsigned set;
    line_addr_t d;
    command = 32'h8000_0000 | (32'd3 << 16) | 32'(set_at(11));
    addrs = '{
        REG_SETWAY_CTRL,
        REG_CLEANALL_CTRL,
        REG_SWEEP,
        REG_CTRL,
        REG_IRQ_ENABLE,
        REG_IRQ_STATUS,
        REG_ERR_INFO,
        REG_ERR_COUNT,
        REG_HASH_MASK_LO + 12'h18
    };
    values = '{command, 32'h1, 32'h77, 32'h0, 32'h0, 32'hF, 32'h1, 32'h0, 32'h0BAD_CAFE};
    for (int round = 0; round < 9; round++) begin
      wait_init();

      // Registers away from their reset values, a logged error and a DIRTY line
      set = set_at(11 + round);
      d = line_at(set, 0);
      model.seq_mode = 0;
      do_write_full(d);
      flip_tag(set, 9, 4);
      do_write_full(d);
      reg_write(REG_CTRL, 32'h1);
      reg_write(REG_SWEEP, 32'h5);
      reg_write(REG_IRQ_ENABLE, 32'hF);
      reg_write(REG_HASH_MASK_LO + 12'h18, 32'h1234_5678);
      reg_write(REG_HASH_MASK_HI + 12'h28, 32'h3);
      reg_write(REG_SETWAY_CTRL, 32'h010A_0000 | 32'(set));
      repeat (2) @(posedge clk);
      if (irq !== 1'b1) tb_fail("test setup: o_irq low with a CE logged and enabled");

      reset_during_apb(round % 3, 1, addrs[round], values[round], 1 + round % 4);
      tb_note($sformatf(
              "reset in APB phase %0d of a write of %08h to %03h",
              round % 3,
              values[round],
              addrs[round]
              ));
      if (round == 8) access_at_init_end();
      else wait_init();
      apb_reset_values();
    end
    final_check(1);
  endtask

  // SEARCH PROBE
  // Builds a set with a CLEAN line in way 0, a DIRTY line in way 1 and CLEAN lines in ways 2
  // to 15, then misses once more. The RRIP victim is way 0, so with the search on the DIRTY
  // line is the only candidate: it is evicted when its bank is clear and stays when marked.
  task search_probe(input int unsigned set, input line_addr_t dirty, input bit marked,
                    input string what);
    int wb_base;
    tb_note($sformatf(
            "probe %s: bank %02h %s, so line %010h should %s",
            what,
            model.bank(
                dirty
            ),
            pick(
                marked, "marked", "clear"
            ),
            dirty,
            pick(
                marked, "stay", "be written back"
            )
            ));
    fill_set(set, 100, 1);
    seq(write_txn(dirty, 0, 1, BURST_INCR, rand_id(), STRB_FULL));
    if (model.find_way(set, dirty) != 1) tb_fail("test setup: probe line not in way 1");
    fill_set(set, 101, 14);
    model.tracker[model.bank(dirty)] = marked;
    wb_base = u_mem.wb_count;
    seq(read_txn(line_at(set, 120), 0, 1, BURST_INCR, rand_id()));
    drain();
    if ((model.find_way(set, dirty) < 0) == marked) tb_fail("test setup: model disagrees");
    if (marked && u_mem.wb_count != wb_base) tb_fail({what, ": marked line written back"});
    if (!marked && u_mem.wb_count != wb_base + 1) tb_fail({what, ": clear line not evicted"});
  endtask

  // A line of the set whose bank is the given one, outside the probe's own lines.
  function line_addr_t line_with_bank(input int unsigned set, input bank_t bank);
    for (int k = 128; k < 4096; k++) begin
      if (model.bank(line_at(set, k)) == bank) return line_at(set, k);
    end
    tb_fail($sformatf("no line of set %0d maps to bank %02h", set, bank));
    return '0;
  endfunction

  task test_reset_hints_ignored();
    bank_t bank;
    int unsigned set;
    for (int round = 0; round < 3; round++) begin
      bank = bank_t'(8'h80 | 8'($urandom_range(127)));
      set  = set_at(20 + round);
      reset_with_hints(1 + 4 * round, bank, (round == 2) ? 4 : 0);
      wait_init();
      reg_write(REG_SWEEP, 32'h0);
      model.seq_mode = 1;
      model.search_enable = 1;
      if (round < 2) begin
        search_probe(set, line_with_bank(set, bank), 0, "peer hints only in reset");
      end else begin
        search_probe(set, line_with_bank(set, bank), 1, "peer hints in cycles 1 to 4");
      end
    end
    final_check(1);
  endtask

  // SWEEP
  // Follows the sweep pointer from the specification's rule, to within the cycle or two by
  // which an APB write and this process can differ.
  int sweep_interval = SWEEP_RESET;
  int sweep_counter  = 0;
  int sweep_pointer  = 0;
  int sweep_waits    = 0;  // due sweeps held by a clear in the pointer's channel

  task sweep_follow();
    fork
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          sweep_counter  = 0;
          sweep_pointer  = 0;
          sweep_interval = SWEEP_RESET;
        end else if (sweep_interval == 0) begin
          sweep_counter = 0;
        end else if (sweep_counter >= sweep_interval - 1) begin
          if (clear_valid[sweep_pointer/(BANKS/CHANNELS)]) begin
            sweep_waits++;
          end else begin
            sweep_pointer = (sweep_pointer + 1) % BANKS;
            sweep_counter = 0;
          end
        end else begin
          sweep_counter++;
        end
      end
    join_none
  endtask

  task set_sweep(input int interval);
    reg_write(REG_SWEEP, 32'(interval));
    sweep_interval = interval;
  endtask

  task test_sweep_register();
    bank_t bank;
    int distance;
    int interval[3];
    int waits;
    longint start;
    sweep_follow();
    reset_slice(2);
    wait_init();
    set_sweep(0);
    model.seq_mode = 1;
    model.search_enable = 1;
    bank = bank_t'(sweep_pointer + 128);

    // SWEEP 0: a bank marked by an eviction stays marked
    search_probe(set_at(30), line_with_bank(set_at(30), bank), 0, "clear bank");
    repeat (256 * 24) @(posedge clk);
    search_probe(set_at(31), line_with_bank(set_at(31), bank), 1, "SWEEP 0 after 6144 cycles");

    // SWEEP 64: the bit stays until the pointer reaches it, then clears within a lap
    set_sweep(64);
    start = cycle_count;
    search_probe(set_at(32), line_with_bank(set_at(32), bank), 1, "SWEEP 64, pointer far away");
    distance = (int'(bank) - sweep_pointer + BANKS) % BANKS;
    tb_note($sformatf("sweep pointer %0d, bank %0d after the probe", sweep_pointer, bank));
    if (distance < 8) tb_fail("test setup: sweep pointer came too close to the probed bank");
    waits = sweep_waits;
    while (cycle_count < start + 256 * 64 + 64 + (sweep_waits - waits)) @(posedge clk);
    set_sweep(0);
    search_probe(set_at(33), line_with_bank(set_at(33), bank), 0, "SWEEP 64 after a full lap");

    // Small intervals clear the bit within 256 x SWEEP cycles plus the cycles it waited
    interval = '{1, 2, 5};
    foreach (interval[i]) begin
      set_sweep(interval[i]);
      start = cycle_count;
      waits = sweep_waits;
      while (cycle_count < start + 256 * interval[i] + 4 + (sweep_waits - waits)) @(posedge clk);
      set_sweep(0);
      search_probe(set_at(34 + i), line_with_bank(set_at(34 + i), bank), 0, $sformatf(
                   "SWEEP %0d after %0d cycles", interval[i], 256 * interval[i] + 4));
    end
    final_check(1);
  endtask

  // MAINTENANCE ON RESERVED WAYS
  task test_setway_clean_reserved();
    int unsigned set;
    line_addr_t line;
    cml_axi_txn t;
    int way;
    int ar_base;
    int aw_base;
    predictable();
    u_mem.rd_latency = 300;
    for (int inv = 0; inv < 2; inv++) begin
      // Partial write miss: the way is reserved and DIRTY until the fill merges the write
      set = set_at(40 + inv);
      line = line_at(set, 0);
      t = write_txn(line, 0, 0, BURST_INCR, rand_id(), STRB_RANDOM);
      ar_base = u_mem.ar_log.size();
      aw_base = u_mem.aw_count;
      issue_predicted(t);
      wait_txn(t);
      way = model.find_way(set, line);
      if (u_mem.ar_log.size() != ar_base + 1 || u_mem.ar_log[ar_base].t_first >= 0) begin
        tb_fail("test setup: fill not pending when the write was answered");
      end
      setway_start(set, way, inv == 1);
      repeat (100) @(posedge clk);
      reg_expect(REG_SETWAY_STATUS, 32'h1, "BUSY while the way waits for its fill");
      if (u_mem.aw_count != aw_base) tb_fail("write-back before the reserved way was filled");
      setway_wait(set, way);
      if (u_mem.ar_log[ar_base].beat < BEATS) tb_fail("set/way clean ended before the fill");
      model.check_memory(line, u_mem.peek_data(line), u_mem.peek_poison(line));
      seq(read_txn(line, 0, 1, BURST_INCR, rand_id()));

      // Read miss: the filled line is CLEAN, so nothing is written back
      line = line_at(set, 1);
      t = read_txn(line, 0, 1, BURST_INCR, rand_id());
      aw_base = u_mem.aw_count;
      issue_predicted(t);
      repeat (20) @(posedge clk);
      setway_start(set, model.find_way(set, line), inv == 1);
      repeat (100) @(posedge clk);
      reg_expect(REG_SETWAY_STATUS, 32'h1, "BUSY while a read miss fills the way");
      setway_wait(set, model.find_way(set, line));
      wait_txn(t);
      settle();
      if (u_mem.aw_count != aw_base) tb_fail("clean of a freshly filled CLEAN line wrote back");
      seq(read_txn(line, 1, 1, BURST_WRAP, rand_id()));
    end
    u_mem.rd_latency = 20;
    final_check(1);
  endtask

  // BUSY of a set/way clean with AWREADY held low and then B held back.
  task setway_busy_stalls();
    int unsigned set;
    line_addr_t d;
    logic [31:0] status;
    longint limit;
    set = set_at(3);
    d   = line_at(set, 0);
    seq(write_txn(d, 0, 1, BURST_INCR, rand_id(), STRB_FULL));
    u_mem.aw_stall = 1;
    setway_start(set, model.find_way(set, d), 0);
    reg_expect(REG_SETWAY_STATUS, 32'h1, "BUSY right after GO");
    repeat (300) @(posedge clk);
    reg_expect(REG_SETWAY_STATUS, 32'h1, "BUSY with AWREADY held low");
    u_mem.b_hold[d] = 1;
    u_mem.aw_stall = 0;
    limit = cycle_count + 2000;
    while (model.lines[d].wb_last == 0) begin
      @(posedge clk);
      if (cycle_count > limit) tb_fail("write-back not sent after AWREADY rose");
    end
    repeat (300) @(posedge clk);
    reg_expect(REG_SETWAY_STATUS, 32'h1, "BUSY with the write-back's B held");
    u_mem.b_hold.delete();
    forever begin
      reg_read(REG_SETWAY_STATUS, status);
      if (!status[0]) break;
      if (cycle_count > limit + 2000) tb_fail("BUSY still high after the B");
    end
    if (!model.wbq_last_b.exists(d) || model.wbq_last_b[d] >= cycle_count) begin
      tb_fail("BUSY fell before the write-back's B handshake");
    end
    model.check_memory(d, u_mem.peek_data(d), u_mem.peek_poison(d));
  endtask

  // Set/way clean of DIRTY A while AWREADY is low, then A written and evicted again. The first
  // B is held, so a second AW for A before it would reach memory ahead of its own answer.
  task test_setway_clean_reevict_order();
    int unsigned set;
    line_addr_t a;
    int k;
    int aw_base;
    longint limit;
    predictable();
    u_mem.b_latency = 0;
    u_mem.b_jitter = 0;
    u_mem.b_any_order = 1;
    for (int round = 0; round < 3; round++) begin
      set = set_at(round + 3);
      a   = line_at(set, 0);
      seq(write_txn(a, 0, 1, BURST_INCR, rand_id(), STRB_FULL));
      fill_set(set, 1, 15);

      // Clean A with AWREADY low
      u_mem.aw_stall = 1;
      setway_start(set, model.find_way(set, a), 0);
      repeat (40) @(posedge clk);

      // Write A and evict it again
      seq(write_txn(a, 0, 1, BURST_INCR, rand_id(), (round == 1) ? STRB_RANDOM : STRB_FULL));
      k = 16;
      while (model.find_way(
          set, a
      ) >= 0) begin
        seq(read_txn(line_at(set, k), 0, 1, BURST_INCR, rand_id()));
        k++;
        if (k > 80) tb_fail("test setup: A was not evicted a second time");
      end
      if (u_mem.aw_count != 0 && round == 0) tb_fail("write-back passed a stalled AW channel");

      // Release AW with the first B held
      aw_base = u_mem.aw_count;
      u_mem.b_hold[a] = 1;
      u_mem.aw_stall = 0;
      limit = cycle_count + 2000;
      while (model.lines[a].wb_last == 0 || u_mem.aw_count == aw_base) begin
        @(posedge clk);
        if (cycle_count > limit) tb_fail("first write-back of A never reached memory");
      end
      repeat (200) @(posedge clk);
      if (u_mem.aw_count != aw_base + 1) begin
        tb_fail(
            $sformatf(
            "%0d AWs for A while the first write-back waited for its B", u_mem.aw_count - aw_base));
      end
      u_mem.b_hold.delete();
      setway_wait(set, model.find_way(set, a));
      drain();
      if (u_mem.aw_count != aw_base + 2) begin
        tb_fail($sformatf("%0d write-backs of A, expected 2", u_mem.aw_count - aw_base));
      end
      if (model.lines[a].wb_last != model.lines[a].ver.size() - 1) begin
        tb_fail("newest version of A is not the last one written back");
      end
      model.check_memory(a, u_mem.peek_data(a), u_mem.peek_poison(a));
    end
    final_check(1);
  endtask

  task test_same_id_hit_behind_miss();
    int unsigned set;
    line_addr_t a;
    line_addr_t b;
    cml_axi_txn miss;
    cml_axi_txn hit;
    axi_id_t id;
    int latency[3] = '{0, 24, 150};
    predictable();
    quiet_knobs();
    for (int round = 0; round < 6; round++) begin
      u_mem.rd_latency = latency[round%3];
      set = set_at(10 + round);
      a = line_at(set, 1);
      b = (round < 3) ? line_at(set, 0) : line_at(set_at(30 + round), 0);
      seq(read_txn(b, 0, 1, BURST_INCR, rand_id()));
      id   = rand_id();

      // Miss on A, then a hit on B with the same ID
      miss = read_txn(a, 0, 1, BURST_INCR, id);
      hit  = read_txn(b, round % 2, 1, (round % 2 == 1) ? BURST_WRAP : BURST_INCR, id);
      issue_predicted(miss);
      issue_predicted(hit);
      wait_txn(miss);
      wait_txn(hit);
      if (hit.t_first <= miss.t_last) begin
        tb_fail($sformatf(
                "ID %02h: hit on B returned data at %0d, before the miss on A ended at %0d",
                id,
                hit.t_first,
                miss.t_last
                ));
      end
      settle();
    end
    u_mem.rd_latency = 20;
    final_check(1);
  endtask

  task test_write_attach_then_evict();
    int unsigned set;
    line_addr_t a;
    cml_axi_txn miss_read;
    cml_axi_txn full_write;
    int ar_base;
    int k;
    predictable();
    quiet_knobs();
    for (int round = 0; round < 4; round++) begin
      set = set_at(20 + round);
      a   = line_at(set, 0);
      fill_set(set, 1, 15);

      // Full write to A while its fill is out
      u_mem.rd_latency = 200;
      ar_base = u_mem.ar_log.size();
      miss_read = read_txn(a, 0, 1, BURST_INCR, rand_id());
      full_write = write_txn(a, 0, 1, BURST_INCR, rand_id(), STRB_FULL);
      issue_predicted(miss_read);
      repeat (4 * round) @(posedge clk);
      issue_predicted(full_write);
      wait_txn(miss_read);
      wait_txn(full_write);
      if (full_write.t_offer >= u_mem.ar_log[ar_base].t_done) begin
        tb_fail("test setup: the write to A was offered after the fill");
      end
      settle();
      if (count_ars(ar_base, a) != 1) tb_fail($sformatf("%0d ARs for A", count_ars(ar_base, a)));
      u_mem.rd_latency = 20;

      // Evict A
      k = 16;
      while (model.find_way(
          set, a
      ) >= 0) begin
        seq(read_txn(line_at(set, k), 0, 1, BURST_INCR, rand_id()));
        k++;
        if (k > 80) tb_fail("test setup: A was not evicted");
      end
      drain();
      if (model.lines[a].wb_last != model.lines[a].ver.size() - 1) begin
        tb_fail("full_write-back of A does not carry the full_write");
      end
      model.check_memory(a, u_mem.peek_data(a), u_mem.peek_poison(a));
    end
    final_check(1);
  endtask

  task test_back_to_back_same_line_miss();
    int unsigned set;
    line_addr_t a;
    cml_axi_txn first;
    cml_axi_txn second;
    int ar_base;
    int latency[4] = '{0, 8, 60, 150};
    predictable();
    quiet_knobs();
    for (int round = 0; round < 8; round++) begin
      u_mem.rd_latency = latency[round%4];
      set = set_at(40 + round);
      a = line_at(set, 0);
      first = read_txn(a, 0, 1, BURST_INCR, axi_id_t'(8'h20 + 2 * round));
      second = read_txn(a, round % 2, 1, (round % 2 == 1) ? BURST_WRAP : BURST_INCR,
                        axi_id_t'(8'h21 + 2 * round));
      ar_base = u_mem.ar_log.size();
      issue_predicted(first);
      issue_predicted(second);
      wait_txn(first);
      wait_txn(second);
      settle();
      if (second.t_addr != first.t_addr + 1) begin
        tb_note(
            $sformatf(
            "round %0d: address handshakes %0d cycles apart", round, second.t_addr - first.t_addr));
      end
      if (count_ars(ar_base, a) != 1 || u_mem.ar_log.size() != ar_base + 1) begin
        tb_fail($sformatf(
                "%0d ARs for A and %0d in all, expected exactly one",
                count_ars(
                    ar_base, a
                ),
                u_mem.ar_log.size() - ar_base
                ));
      end
    end
    u_mem.rd_latency = 20;
    final_check(1);
  endtask

  // A miss whose victim is DIRTY, with a request to another set in the next issue slot.
  task test_long_pass_slot();
    int unsigned set;
    int unsigned other;
    int k;
    cml_axi_txn miss;
    cml_axi_txn next;
    cml_axi_txn group[$];
    predictable();
    quiet_knobs();
    u_mem.rd_latency = 20;
    set = set_at(60);
    other = set_at(61);
    for (int j = 0; j < 16; j++) begin
      seq(write_txn(line_at(set, j), 0, 1, BURST_INCR, rand_id(), STRB_FULL));
    end
    fill_set(other, 0, 4);
    k = 16;
    for (int round = 0; round < 10; round++) begin
      miss = read_txn(line_at(set, k), 0, 1, BURST_INCR, rand_id());
      case (round % 5)
        0: next = read_txn(line_at(other, round % 4), 0, 1, BURST_INCR, rand_id());
        1: next = write_txn(line_at(other, round % 4), 1, 0, BURST_INCR, rand_id(), STRB_RANDOM);
        2: next = read_txn(line_at(other, 10 + round), 0, 1, BURST_INCR, rand_id());
        3: next = write_txn(line_at(other, 10 + round), 0, 1, BURST_INCR, rand_id(), STRB_FULL);
        default: next = read_txn(line_at(other, round % 4), 1, 1, BURST_WRAP, miss.id);
      endcase
      group.delete();
      issue_predicted(miss);
      issue_predicted(next);
      group.push_back(miss);
      group.push_back(next);
      wait_all(group);
      settle();

      // Put a DIRTY line back in the way just freed
      seq(write_txn(line_at(set, k), 0, 0, BURST_INCR, rand_id(), STRB_RANDOM));
      k++;
    end
    drain();
    final_check(1);
  endtask

  // ERRORS UNDER TRAFFIC
  // The log is polled because the specification gives no delay from an access to its entry.
  task wait_logged(input string what);
    logic [31:0] info;
    longint start;
    start = cycle_count;
    forever begin
      reg_read(REG_ERR_INFO, info);
      if (info[0]) break;
      if (cycle_count - start > 400) tb_fail({what, ": no error logged within 400 cycles"});
    end
  endtask

  task wait_fill_sent(input line_addr_t line, input int from);
    longint start;
    start = cycle_count;
    forever begin
      if (count_ars(from, line) > 0) break;
      if (cycle_count - start > 2000) tb_fail($sformatf("no AR for line %010h", line));
      @(posedge clk);
    end
  endtask

  function bit fill_pending(input line_addr_t line, input int from);
    for (int i = from; i < u_mem.ar_log.size(); i++) begin
      if (u_mem.ar_log[i].line == line && u_mem.ar_log[i].t_first < 0) return 1;
    end
    return 0;
  endfunction

  task wait_handshake(input cml_axi_txn t);
    while (!(t.addr_done && (!t.is_write || t.data_done))) @(posedge clk);
  endtask

  // Victim error rounds, round 0 plain
  localparam int VICTIM_HITS_AHEAD = 1;  // reads of the line queued ahead with RREADY low
  localparam int VICTIM_HELD = 2;  // write-back held in the WBQ and read back from it
  localparam int VICTIM_RACING_FILLS = 3;  // fills return around the eviction

  // D sits DIRTY in way 0 of a full set. Two misses take ways 1 and 2 with their fills held,
  // then hits on every other way and on both MSHRs leave D with the highest RRPV, so the third
  // miss evicts it while the first two are still reserved. The victim read of the data array
  // may add one event of the same class, because the specification does not say whether it
  // is a data event.
  task victim_error_round(input int round, input bit uncorrectable);
    int unsigned set;
    int unsigned other;
    int variant;
    line_addr_t d;
    line_addr_t line;
    line_addr_t miss_line[3];
    cml_axi_txn miss[3];
    cml_axi_txn group[$];
    cml_axi_txn t;
    int beat;
    int word;
    int bit_pairs[4][2];
    int ar_base;
    int data_reads;
    int wbq_reads;
    int ce;
    int ue;
    int found;
    bit held;
    logic [31:0] info;
    err_kind_e data_kind;
    err_kind_e wb_kind;
    string what;

    variant = round % 4;
    set = set_at(10 + round + (uncorrectable ? 8 : 0));
    other = set_at(40 + round + (uncorrectable ? 8 : 0));
    d = line_at(set, 0);
    beat = round % 2;
    word = (3 * round + 1) % WORDS_PER_BEAT;
    data_kind = uncorrectable ? ERR_DATA_UE : ERR_DATA_CE;
    wb_kind = uncorrectable ? ERR_WB_UE : ERR_WB_CE;
    what = $sformatf(
        "%s in victim word %0d, variant %0d",
        pick(
            uncorrectable, "UE", "CE"
        ),
        WORDS_PER_BEAT * beat + word,
        variant
    );
    tb_note(what);

    // Full set, D DIRTY in way 0 after a full and a partial write
    u_mem.rd_latency = 20;
    u_mem.rd_jitter  = 0;
    seq(write_txn(d, 0, 1, BURST_INCR, rand_id(), STRB_FULL));
    fill_set(set, 1, 15);
    seq(write_txn(d, beat, 0, BURST_INCR, rand_id(), STRB_RANDOM));
    if (model.find_way(set, d) != 0) tb_fail("test setup: D not predicted in way 0");
    fill_set(other, 0, 4);
    for (int k = 0; k < 3; k++) begin
      miss_line[k] = line_at(set, 16 + k);
      miss[k] = read_txn(miss_line[k], 0, 1, BURST_INCR, axi_id_t'('h30 + k));
    end
    clear_errors();

    // Two misses in flight
    u_mem.rd_latency = (variant == VICTIM_RACING_FILLS) ? 30 : 400;
    u_mem.rd_jitter = (variant == VICTIM_RACING_FILLS) ? 60 : 0;
    ar_base = u_mem.ar_log.size();
    if (variant != VICTIM_RACING_FILLS) begin
      for (int k = 0; k < 2; k++) begin
        issue_predicted(miss[k]);
        group.push_back(miss[k]);
      end
      wait_fill_sent(miss_line[0], ar_base);
      wait_fill_sent(miss_line[1], ar_base);
    end

    // Flip
    bit_pairs = '{'{17, 40}, '{WORD_W + 2, 12}, '{63, WORD_W + 7}, '{0, 63}};
    if (uncorrectable) begin
      flip_data(set, 0, beat, word, bit_pairs[variant][0], bit_pairs[variant][1]);
      model.poison_word(d, WORDS_PER_BEAT * beat + word);
    end else begin
      flip_data(set, 0, beat, word, bit_pairs[variant][0]);
    end
    held = fill_pending(miss_line[0], ar_base) && fill_pending(miss_line[1], ar_base);
    if (variant != VICTIM_RACING_FILLS && !held) begin
      tb_fail("test setup: a fill of the first two misses ended before the flip");
    end
    if (variant == VICTIM_RACING_FILLS) begin
      for (int k = 0; k < 2; k++) begin
        issue_predicted(miss[k]);
        group.push_back(miss[k]);
      end
    end
    if (model.find_way(set, miss_line[0]) != 1 || model.find_way(set, miss_line[1]) != 2) begin
      tb_fail("test setup: first two misses not predicted in ways 1 and 2");
    end

    // Every other way and both MSHRs to RRPV 0, each request with an ID of its own
    for (int k = 3; k < WAYS; k++) begin
      t = read_txn(line_at(set, k), k % 2, 0, BURST_INCR, axi_id_t'('h60 + k));
      issue_predicted(t);
      group.push_back(t);
    end
    for (int k = 0; k < 2; k++) begin
      t = read_txn(miss_line[k], 1, 1, BURST_WRAP, axi_id_t'('h70 + k));
      issue_predicted(t);
      group.push_back(t);
    end
    data_reads = 0;
    wbq_reads  = 1;

    if (variant == VICTIM_HITS_AHEAD) begin
      u_axi.r_stall = 1;
      t = read_txn(d, 0, 1, BURST_INCR, 8'h34);
      issue_predicted(t);
      group.push_back(t);
      t = read_txn(d, beat, 0, BURST_INCR, 8'h35);
      issue_predicted(t);
      group.push_back(t);
      t = read_txn(d, 1 - beat, 0, BURST_INCR, 8'h36);
      issue_predicted(t);
      group.push_back(t);
      data_reads = 2;
    end

    // Hits in another set around the eviction
    for (int k = 0; k < 6; k++) begin
      line = line_at(other, k % 4);
      t = read_txn(line, k % 2, 1, (k % 2 == 1) ? BURST_WRAP : BURST_INCR, axi_id_t'('h40 + k));
      issue_predicted(t);
      group.push_back(t);
    end

    // Eviction
    if (variant == VICTIM_HELD) begin
      u_mem.aw_stall = 1;
      u_mem.w_stall  = 1;
    end
    issue_predicted(miss[2]);
    group.push_back(miss[2]);
    if (model.find_way(set, miss_line[2]) != 0) tb_fail("test setup: D not predicted as victim");
    repeat (100) @(posedge clk);
    u_axi.r_stall = 0;
    wait_all(group);
    settle();

    // D read back from the WBQ once no way of the set is reserved
    if (variant == VICTIM_HELD) begin
      t = read_txn(d, beat, 1, BURST_WRAP, 8'h37);
      issue_predicted(t);
      wait_txn(t);
      settle();
      if (count_ars(ar_base, d) != 0) tb_fail({what, ": D fetched from memory, not the WBQ"});
      wbq_reads++;
      u_mem.aw_stall = 0;
      u_mem.w_stall  = 0;
    end
    drain();
    for (int k = 0; k < 3; k++) begin
      if (count_ars(ar_base, miss_line[k]) != 1) begin
        tb_fail($sformatf("%s: %0d ARs for miss %0d", what, count_ars(ar_base, miss_line[k]), k));
      end
    end
    model.check_memory(d, u_mem.peek_data(d), u_mem.peek_poison(d));

    // First event and counts
    read_counts(ce, ue);
    found = uncorrectable ? ue : ce;
    tb_note($sformatf("%s: CE %0d UE %0d, %0d certain events", what, ce, ue, data_reads + wbq_reads
            ));
    if ((uncorrectable ? ce : ue) != 0 || found < data_reads + wbq_reads ||
        found > data_reads + wbq_reads + 1) begin
      tb_fail($sformatf(
              "%s: CE %0d UE %0d, expected %0d or %0d of one class",
              what,
              ce,
              ue,
              data_reads + wbq_reads,
              data_reads + wbq_reads + 1
              ));
    end
    reg_read(REG_ERR_INFO, info);
    if (info[7:4] == data_kind) begin
      expect_error(data_kind, set_line(set), 0, int'(found > 1), {what, ", logged data event"});
    end else if (info[7:4] == wb_kind && variant != VICTIM_HITS_AHEAD) begin
      expect_error(wb_kind, d, 0, int'(found > 1), {what, ", logged write-back event"});
    end else begin
      tb_fail($sformatf("%s: ERR_INFO %08h", what, info));
    end

    // A later read sees the newest data, or SLVERR on the poisoned beat only
    u_mem.rd_latency = 20;
    u_mem.rd_jitter  = 0;
    clear_errors();
    t = read_txn(d, 0, 1, BURST_INCR, rand_id());
    seq(t);
    if (uncorrectable) begin
      expect_resp(t, (beat == 0) ? RESP_SLVERR : RESP_OKAY, (beat == 1) ? RESP_SLVERR : RESP_OKAY, {
                  what, ", read after the write-back"});
      expect_counts(0, 1, {what, ", read after the write-back"});
    end else begin
      expect_resp(t, RESP_OKAY, RESP_OKAY, {what, ", read after the write-back"});
      expect_counts(0, 0, {what, ", read after the write-back"});
    end
    t = read_txn(d, 1 - beat, 0, BURST_INCR, rand_id());
    seq(t);
    expect_resp(t, RESP_OKAY, RESP_OKAY, {what, ", beat without the flipped word"});
  endtask

  task test_victim_error_mid_traffic(input bit uncorrectable);
    predictable();
    for (int round = 0; round < 4; round++) victim_error_round(round, uncorrectable);
    final_check(1);
  endtask

  // Tag errors found by a pass while the set has a fill outstanding, then flips swept across
  // the cycles of one pass. A swept flip that lands between the row read and the row write of
  // a pass that writes the row is lost. Every other one gives exactly one event, seen by the
  // pass itself or by the probe behind it.
  task test_tag_error_mid_traffic();
    int unsigned set;
    line_addr_t first_miss;
    line_addr_t dirty_ce;
    line_addr_t dirty_ue;
    line_addr_t clean_ue;
    cml_axi_txn t;
    cml_axi_txn group[$];
    int ar_base;
    int ce;
    int ue;
    int way;
    int flipped;
    int candidates[$];
    int outcome[5];  // lost in a row write, kept, in the issue cycle, before, after the pass
    int offset;
    int unsigned passes_base;
    int next_line;
    int pass_index;
    int bit_a;
    int bit_b;
    int expected;
    longint flip_cycle;
    bit uncorrectable;
    bit in_window;
    bit after_pass;
    bit writes_row;
    string pass_kind;
    string place;
    predictable();
    set = set_at(30);
    for (int k = 0; k < WAYS; k++) begin
      if (k == 3 || k == 5) seq(write_txn(line_at(set, k), 0, 1, BURST_INCR, rand_id(), STRB_FULL));
      else seq(read_txn(line_at(set, k), 0, 1, BURST_INCR, rand_id()));
    end
    dirty_ce = line_at(set, 3);
    dirty_ue = line_at(set, 5);
    clean_ue = line_at(set, 7);
    first_miss = line_at(set, 16);

    // Miss into way 0 with its fill held
    u_mem.rd_latency = 900;
    ar_base = u_mem.ar_log.size();
    t = read_txn(first_miss, 0, 1, BURST_INCR, 8'h50);
    issue_predicted(t);
    group.push_back(t);
    if (model.find_way(set, first_miss) != 0) tb_fail("test setup: miss not predicted in way 0");
    wait_fill_sent(first_miss, ar_base);

    // State bit of a DIRTY way: corrected by a hit, so the line stays DIRTY
    clear_errors();
    flip_tag(set, 3, TAG_W + 1);
    t = read_txn(dirty_ce, 0, 1, BURST_INCR, 8'h51);
    issue_predicted(t);
    wait_txn(t);
    wait_logged("tag CE in DIRTY way 3");
    expect_error(ERR_TAG_CE, set_line(set), 3, 0, "tag CE in DIRTY way 3, fill in flight");
    expect_counts(1, 0, "tag CE in DIRTY way 3, fill in flight");
    t = read_txn(dirty_ce, 1, 0, BURST_INCR, 8'h52);
    issue_predicted(t);
    wait_txn(t);
    expect_counts(1, 0, "second hit on way 3 (corrected entry written back)");

    // Tag bit of the reserved way, found by a request that waits on its MSHR
    clear_errors();
    flip_tag(set, 0, 7);
    t = read_txn(first_miss, 1, 1, BURST_WRAP, 8'h53);
    issue_predicted(t);
    group.push_back(t);
    wait_handshake(t);
    wait_logged("tag CE in reserved way 0");
    expect_error(ERR_TAG_CE, set_line(set), 0, 0, "tag CE in reserved way 0");
    expect_counts(1, 0, "tag CE in reserved way 0");

    // Double-bit error in a DIRTY way: the next miss takes it as INVALID, with no write-back
    clear_errors();
    flip_tag(set, 5, 2, 9);
    model.state[set][5] = LINE_INVALID;
    model.drop_line(dirty_ue, u_mem.peek_data(dirty_ue), u_mem.peek_poison(dirty_ue));
    t = read_txn(line_at(set, 17), 0, 1, BURST_INCR, 8'h54);
    issue_predicted(t);
    group.push_back(t);
    if (model.find_way(set, line_at(set, 17)) != 5) tb_fail("test setup: way 5 not the victim");
    wait_logged("tag UE in DIRTY way 5");
    expect_error(ERR_TAG_UE, set_line(set), 5, 0, "tag UE in DIRTY way 5, fill in flight");
    expect_counts(0, 1, "tag UE in DIRTY way 5, fill in flight");

    // Double-bit error in a CLEAN way, found by a hit on another way
    clear_errors();
    flip_tag(set, 7, TAG_W, TAG_W + STATE_W + 1);
    model.state[set][7] = LINE_INVALID;
    t = read_txn(dirty_ce, 0, 0, BURST_INCR, 8'h55);
    issue_predicted(t);
    wait_txn(t);
    wait_logged("tag UE in CLEAN way 7");
    expect_error(ERR_TAG_UE, set_line(set), 7, 0, "tag UE in CLEAN way 7, fill in flight");
    expect_counts(0, 1, "tag UE in CLEAN way 7, fill in flight");
    if (!fill_pending(first_miss, ar_base)) tb_fail("test setup: fill ended before the last flip");
    wait_all(group);
    settle();
    drain();
    if (count_ars(ar_base, first_miss) != 1) tb_fail("second AR for the line with an MSHR");

    // Every outcome seen through later requests
    u_mem.rd_latency = 20;
    clear_errors();
    seq(read_txn(first_miss, 0, 1, BURST_INCR, rand_id()));
    seq(read_txn(dirty_ue, 0, 1, BURST_INCR, rand_id()));
    seq(read_txn(clean_ue, 1, 1, BURST_WRAP, rand_id()));
    seq(read_txn(dirty_ce, 0, 1, BURST_INCR, rand_id()));
    expect_counts(0, 0, "requests after the corrected and dropped entries");

    // Flips swept over the cycles of one pass, check bits only so that the hint bank of a
    // victim with a corrected entry is unchanged
    set = set_at(31);
    for (int k = 0; k < WAYS; k++) begin
      if (k % 3 == 0) seq(write_txn(line_at(set, k), 0, 1, BURST_INCR, rand_id(), STRB_FULL));
      else seq(read_txn(line_at(set, k), 0, 1, BURST_INCR, rand_id()));
    end
    u_mem.rd_latency = 40;
    next_line = 16;
    outcome = '{0, 0, 0, 0, 0};
    // The last eight rounds are write hits on DIRTY ways at offsets 0 to 7, so that the flip
    // crosses both ends of the window of a pass that writes the row
    for (int round = 0; round < 32; round++) begin
      uncorrectable = round < 24 && round % 3 == 2;
      offset = (round < 24) ? round % 8 : round - 24;

      // Request: hits only under a UE, because a UE seen by a miss would move its victim
      candidates.delete();
      for (int w = 0; w < WAYS; w++) begin
        if (model.state[set][w] == LINE_DIRTY) candidates.push_back(w);
        else if (round < 24 && model.state[set][w] != LINE_INVALID) candidates.push_back(w);
      end
      if (candidates.size() == 0) tb_fail("test setup: no DIRTY way left for a write hit");
      way = candidates[$urandom_range(candidates.size()-1)];
      case ((round >= 24) ? 1 : uncorrectable ? 0 : round % 4)
        0: t = read_txn(model.tag_line[set][way], round % 2, 1, BURST_INCR, rand_id());
        1: t = write_txn(model.tag_line[set][way], 0, 0, BURST_INCR, rand_id(), STRB_RANDOM);
        2: t = read_txn(line_at(set, next_line++), 0, 1, BURST_INCR, rand_id());
        default: t = write_txn(line_at(set, next_line++), 0, 1, BURST_INCR, rand_id(), STRB_FULL);
      endcase

      // Flipped way: any way for a CE, a CLEAN way other than the request's for a UE, so that
      // dropping it loses no data
      candidates.delete();
      for (int w = 0; w < WAYS; w++) begin
        if (!uncorrectable || (w != way && model.state[set][w] == LINE_CLEAN)) begin
          candidates.push_back(w);
        end
      end
      if (candidates.size() == 0) tb_fail("test setup: no CLEAN way left for a UE");
      flipped = candidates[$urandom_range(candidates.size()-1)];

      if (uncorrectable) begin
        bit_a = TAG_W + STATE_W;
        bit_b = TAG_W + STATE_W + 3;
      end else begin
        bit_a = TAG_W + STATE_W + round % TAG_CHECK_W;
        bit_b = -1;
      end

      clear_errors();
      passes_base = u_victim.vm.passes_seen;
      issue_predicted(t);
      wait_handshake(t);
      repeat (offset) @(posedge clk);

      // Flip, with the pass state of the set at that falling edge
      @(negedge clk);
      pass_index = pass_on_set(set);
      in_window  = pass_index >= 0;
      writes_row = 0;
      pass_kind  = "";
      if (in_window) begin
        if (u_victim.vm.passes[pass_index].pass.line != t.line())
          tb_fail($sformatf("round %0d: test setup: pass of another line on set %0d", round, set));
        writes_row = writes_tag_row(t, pass_kind);
      end
      flip_cycle = u_victim.vm.cycle;
      after_pass = !in_window && u_victim.vm.passes_seen != passes_base;
      flip_tag_now(set, flipped, bit_a, bit_b);

      // The checker takes the flip at this W, so one that outlives the pass is handed over again
      if (in_window) begin
        while (pass_on_set(set) >= 0) @(negedge clk);
        if (!writes_row) victim_tag_flip(set, flipped, bit_a, bit_b);
        place = $sformatf("in a %s pass that %s the row", pass_kind,
                          pick(writes_row, "writes", "keeps"));
        outcome[int'(!writes_row)]++;
      end else if (after_pass) begin
        place = "after the pass";
        outcome[4]++;
      end else begin
        @(negedge clk);
        pass_index = pass_on_set(set);
        if (pass_index >= 0 && u_victim.vm.passes[pass_index].issue == flip_cycle + 1) begin
          place = "in the issue cycle of the pass";
          outcome[2]++;
        end else begin
          place = "before the pass";
          outcome[3]++;
        end
      end
      expected = int'(!(in_window && writes_row));
      wait_txn(t);
      settle();
      seq(read_txn(t.line(), 0, 0, BURST_INCR, rand_id()));

      read_counts(ce, ue);
      tb_note($sformatf(
              "round %0d: %s in way %0d, %0d cycles after the handshake, %s: CE %0d UE %0d, expected %0d",
              round,
              pick(
                  uncorrectable, "UE", "CE"
              ),
              flipped,
              offset,
              place,
              ce,
              ue,
              expected
              ));
      if ((uncorrectable ? ce : ue) != 0 || (uncorrectable ? ue : ce) != expected) begin
        tb_fail($sformatf(
                "round %0d: %s %s: CE %0d UE %0d, expected %0d %s",
                round,
                pick(
                    uncorrectable, "tag UE", "tag CE"
                ),
                place,
                ce,
                ue,
                expected,
                pick(
                    uncorrectable, "UE", "CE"
                )
                ));
      end
      if (expected == 1) begin
        expect_error(uncorrectable ? ERR_TAG_UE : ERR_TAG_CE, set_line(set), flipped, 0, $sformatf(
                     "swept tag %s, round %0d", pick(uncorrectable, "UE", "CE"), round));
      end else begin
        reg_expect(REG_ERR_INFO, 32'h0, $sformatf(
                   "swept tag CE lost in a row write, round %0d", round));
      end
      if (uncorrectable) model.state[set][flipped] = LINE_INVALID;
    end
    tb_note($sformatf(
            "swept flips: %0d lost in a row write, %0d in a pass that keeps the row, %0d in the issue cycle, %0d before the pass, %0d after the pass",
            outcome[0],
            outcome[1],
            outcome[2],
            outcome[3],
            outcome[4]
            ));
    final_check(1);
  endtask

  // RANDOM ERRORS
  // Tag CEs are injected under traffic with only their set fenced, because no other source
  // makes a correctable event and the tag pipeline has no coincidence to lose one. Every other
  // kind runs with the traffic paused and drained, so the UE count of the episode is exact.
  localparam int EPISODE_TAG_CE = 0;
  localparam int EPISODE_TAG_WINDOW = 1;
  localparam int EPISODE_TAG_UE = 2;
  localparam int EPISODE_DATA_CE = 3;
  localparam int EPISODE_DATA_UE = 4;
  localparam int EPISODE_WBQ_CE = 5;
  localparam int EPISODE_WBQ_UE = 6;
  localparam int EPISODE_KINDS = 7;

  int unsigned wuser_beats = 0;
  int unsigned fill_error_beats = 0;
  int unsigned slverr_beats = 0;
  int unsigned wb_error_responses = 0;
  int unsigned traffic_b_error_pct = 0;  // write-back B errors while traffic runs
  int unsigned episode_sets = 6;
  int unsigned episode_lines = 24;
  int episodes_run[EPISODE_KINDS];
  int window_outcome[3];  // row written, row kept, flip after the pass

  // UE sources seen at the ports: W beats with WUSER, fill beats with an error or RUSER,
  // write-back B errors and SLVERR beats on the slave R channel.
  task watch_error_beats();
    forever begin
      @(posedge clk);
      if (m_wvalid && m_wready && m_wuser != '0) wuser_beats++;
      if (m_rvalid && m_rready && (m_rresp != RESP_OKAY || m_ruser != '0)) fill_error_beats++;
      if (m_bvalid && m_bready && m_bresp != RESP_OKAY) wb_error_responses++;
      if (s_rvalid && s_rready && s_rresp == RESP_SLVERR) slverr_beats++;
    end
  endtask

  // A read served from its fill logs no data event for its SLVERR beats
  function int slverr_count(input cml_axi_txn t);
    int count;
    count = 0;
    foreach (t.rresp[i]) if (t.rresp[i] == RESP_SLVERR) count++;
    return count;
  endfunction

  function int unsigned port_ue_beats();
    return wuser_beats + fill_error_beats + wb_error_responses + slverr_beats;
  endfunction

  function int pass_on_set(input int unsigned set);
    foreach (u_victim.vm.passes[i]) begin
      if (int'(line_set(u_victim.vm.passes[i].pass.line)) == int'(set)) return i;
    end
    return -1;
  endfunction

  function bit txn_on_set(input cml_axi_txn list[$], input int unsigned set);
    foreach (list[i]) if (tb_set_of(list[i].line()) == set) return 1;
    return 0;
  endfunction

  // A request, a pass or an MSHR of the set still in the slice
  function bit set_active(input int unsigned set);
    if (txn_on_set(
            u_axi.ar_queue, set
        ) || txn_on_set(
            u_axi.rd_out, set
        ) || txn_on_set(
            u_axi.wr_out, set
        ))
      return 1;
    if (u_axi.ar_cur != null && tb_set_of(u_axi.ar_cur.line()) == set) return 1;
    if (pass_on_set(set) >= 0) return 1;
    for (int w = 0; w < WAYS; w++) if (u_victim.vm.reserved[set][w]) return 1;
    return 0;
  endfunction

  task fence_set(input int unsigned set);
    longint start;
    fenced_set = int'(set);
    start = cycle_count;
    forever begin
      @(negedge clk);
      if (!set_active(set)) break;
      if (cycle_count - start > 50000) tb_fail($sformatf("set %0d did not go quiet", set));
    end
  endtask

  // Write-back B errors stop with the traffic, because a B error and a W beat error of one
  // write-back can meet in one cycle, where only one of them is counted.
  task pause_traffic();
    traffic_pause = 1;
    u_mem.b_error_pct = 0;
    drain();
  endtask

  task resume_traffic();
    traffic_pause = 0;
    fenced_set = -1;
    u_mem.b_error_pct = traffic_b_error_pct;
  endtask

  task wait_flips_taken(input int unsigned set, input int unsigned way);
    longint start;
    start = cycle_count;
    while (u_victim.vm.flips[set][way] != 0) begin
      @(posedge clk);
      if (cycle_count - start > 2000)
        tb_fail($sformatf("tag flip in set %0d way %0d never read", set, way));
    end
  endtask

  // Valid, unreserved ways of a set whose line holds no poisoned word
  function void clean_ways(input int unsigned set, output int ways[$]);
    line_addr_t line;
    ways.delete();
    for (int w = 0; w < WAYS; w++) begin
      line = u_victim.vm.tag_line[set][w];
      if (u_victim.vm.state[set][w] == LINE_INVALID || u_victim.vm.reserved[set][w]) continue;
      if (!model.known(line) || model.newest(line).poison != '0) continue;
      ways.push_back(w);
    end
  endfunction

  function cml_axi_txn probe_txn(input int unsigned set, input bit reads_only);
    return random_txn(
        line_at(
            set, $urandom_range(episode_lines - 1)
        ),
        !reads_only && $urandom_range(
            1
        ) == 1,
        0,
        rand_id()
    );
  endfunction

  task run_probe(input cml_axi_txn t);
    issue(t);
    wait_txn(t);
  endtask

  task expect_delta(input int ce_before, input int ue_before, input int ce_expected,
                    input int ue_expected, input string what);
    int ce;
    int ue;
    read_counts(ce, ue);
    tb_note($sformatf("%s: CE +%0d UE +%0d", what, ce - ce_before, ue - ue_before));
    if (ce - ce_before != ce_expected || (ue_expected >= 0 && ue - ue_before != ue_expected)) begin
      tb_fail($sformatf(
              "%s: CE +%0d UE +%0d, expected CE +%0d%s",
              what,
              ce - ce_before,
              ue - ue_before,
              ce_expected,
              pick(
                  ue_expected >= 0, $sformatf(" UE +%0d", ue_expected), ""
              )
              ));
    end
  endtask

  // Whether the pass of a request writes its tag row back at W, with the pass kind for reports.
  // Read or write comes from the request, and hit, miss or attach from the victim checker's
  // copy of the set, which must be taken before that pass reaches W.
  function bit writes_tag_row(input cml_axi_txn t, output string kind);
    int unsigned set;
    bit pending;
    bit allocates;
    set = tb_set_of(t.line());
    pending = 0;
    for (int w = 0; w < WAYS; w++) if (u_victim.vm.flips[set][w] != 0) pending = 1;
    allocates = 0;
    if (u_victim.vm.mshr_way.exists(t.line())) kind = "attach";
    else if (u_victim.vm.find_hit(t.line()) >= 0) kind = "hit";
    else begin
      kind = "miss";
      allocates = 1;
    end
    kind = {pick(t.is_write, "write ", "read "), kind, pick(pending, " with a tag error", "")};
    return t.is_write || allocates || pending;
  endfunction

  // Tag CE under traffic. In the window variant the flip lands while the probe's pass is
  // between its row read and its row write, so it is lost when that pass writes the row and
  // seen by a later pass otherwise. Window flips use check bits of a way that is not DIRTY,
  // so the checker, which applies a flip at the next W, predicts the same victims and hint
  // banks either way.
  task tag_ce_episode(input int unsigned set, input bit window);
    cml_axi_txn t;
    int way;
    int flip_bit;
    int ce0;
    int ue0;
    int ways[$];
    int pass_index;
    bit in_window;
    bit writes_row;
    string pass_kind;
    string pass_seen;
    string what;
    fence_set(set);
    read_counts(ce0, ue0);
    if (window) begin
      for (int w = 0; w < WAYS; w++) if (u_victim.vm.state[set][w] != LINE_DIRTY) ways.push_back(w);
      if (ways.size() == 0) window = 0;
    end
    if (!window) begin
      way = $urandom_range(WAYS - 1);
      flip_bit = $urandom_range(TAG_ENTRY_W - 1);
      what = $sformatf("tag CE set %0d way %0d bit %0d", set, way, flip_bit);
      @(negedge clk);
      if (pass_on_set(set) >= 0) tb_fail({what, ": test setup: pass in flight on a fenced set"});
      flip_tag_now(set, way, flip_bit);
      run_probe(probe_txn(set, 0));
      wait_flips_taken(set, way);
      expect_delta(ce0, ue0, 1, -1, what);
      episodes_run[EPISODE_TAG_CE]++;
      return;
    end

    // Flip a few cycles into the probe's pass
    way = ways[$urandom_range(ways.size()-1)];
    flip_bit = TAG_W + STATE_W + $urandom_range(TAG_CHECK_W - 1);
    t = probe_txn(set, 0);
    issue(t);
    in_window = 0;
    while (!in_window && !t.checked) begin
      @(negedge clk);
      in_window = pass_on_set(set) >= 0;
    end
    repeat ($urandom_range(
        2
    )) begin
      if (!in_window) break;
      @(negedge clk);
      in_window = pass_on_set(set) >= 0;
    end
    writes_row = 0;
    pass_kind  = "";
    pass_seen  = "";
    if (in_window) begin
      pass_index = pass_on_set(set);
      if (u_victim.vm.passes[pass_index].pass.line != t.line())
        tb_fail($sformatf("test setup: pass of another line on fenced set %0d", set));
      pass_seen  = u_victim.vm.pass_text(u_victim.vm.passes[pass_index]);
      writes_row = writes_tag_row(t, pass_kind);
    end
    flip_tag_now(set, way, flip_bit);

    // The checker takes the flip at this W, so one that outlives the pass is handed over again
    if (in_window) begin
      while (pass_on_set(set) >= 0) @(negedge clk);
      if (!writes_row) victim_tag_flip(set, way, flip_bit);
    end
    what = $sformatf(
        "tag CE set %0d way %0d bit %0d, %s",
        set,
        way,
        flip_bit,
        pick(
            in_window,
            $sformatf(
                "in a %s pass that %s the row (%s)",
                pass_kind,
                pick(
                    writes_row, "writes", "keeps"
                ),
                pass_seen
            ),
            "after the pass"
        )
    );
    wait_txn(t);
    run_probe(probe_txn(set, 0));
    wait_flips_taken(set, way);

    expect_delta(ce0, ue0, int'(!(in_window && writes_row)), -1, what);
    if (!in_window) window_outcome[2]++;
    else window_outcome[int'(!writes_row)]++;
    episodes_run[EPISODE_TAG_WINDOW]++;
  endtask

  // Tag UE on a quiet slice. A valid line is dropped without write-back, so memory, which
  // holds no newer write-back of it, becomes the newest data.
  task tag_ue_episode(input int unsigned set);
    cml_axi_txn t;
    int ar_base;
    bit from_fill;
    int way;
    int bit_a;
    int bit_b;
    int ce0;
    int ue0;
    int port0;
    line_addr_t line;
    bit valid;
    string what;
    pause_traffic();
    reg_write(REG_ERR_INFO, 32'h1);
    read_counts(ce0, ue0);
    port0 = port_ue_beats();
    way = $urandom_range(WAYS - 1);
    bit_a = $urandom_range(TAG_ENTRY_W - 1);
    bit_b = (bit_a + 1 + $urandom_range(TAG_ENTRY_W - 2)) % TAG_ENTRY_W;
    valid = u_victim.vm.state[set][way] != LINE_INVALID;
    line = u_victim.vm.tag_line[set][way];
    what = $sformatf(
        "tag UE set %0d way %0d bits %0d %0d (%s)",
        set,
        way,
        bit_a,
        bit_b,
        pick(
            valid, pick(u_victim.vm.state[set][way] == LINE_DIRTY, "DIRTY", "CLEAN"), "INVALID"
        )
    );
    if (valid && model.known(line))
      model.drop_line(line, u_mem.peek_data(line), u_mem.peek_poison(line));
    @(negedge clk);
    flip_tag_now(set, way, bit_a, bit_b);
    if (valid && $urandom_range(1) == 1) begin
      t = read_txn(line, $urandom_range(1), 0, BURST_INCR, rand_id());
    end else begin
      t = read_txn(
          line_at(
              set, $urandom_range(episode_lines - 1)
          ),
          $urandom_range(
              1
          ),
          0,
          BURST_INCR,
          rand_id()
      );
    end
    ar_base = u_mem.ar_log.size();
    run_probe(t);
    drain();
    if (u_victim.vm.flips[set][way] != 0) tb_fail({what, ": flip not read by the probe"});
    from_fill = count_ars(ar_base, t.line()) > 0;
    expect_delta(ce0, ue0, 0, 1 + int'(port_ue_beats() - port0) - (from_fill ? slverr_count(t) : 0),
                 what);
    expect_error(ERR_TAG_UE, set_line(set), way, -1, what);
    episodes_run[EPISODE_TAG_UE]++;
    resume_traffic();
  endtask

  // Data word of a cached line on a quiet slice. The probe reads the word or merges a partial
  // write over it, and a set/way clean and invalidate then takes the line out, so no flipped
  // word is left behind. One-beat reads keep the two beat banks from reporting in one cycle.
  task data_episode(input int unsigned set, input bit uncorrectable);
    cml_axi_txn t;
    int ways[$];
    int way;
    int beat;
    int word;
    int bit_a;
    int bit_b;
    int ce0;
    int ue0;
    int port0;
    int ce_expected;
    int ue_expected;
    bit merge;
    bit dirty;
    line_addr_t line;
    string what;
    pause_traffic();
    clean_ways(set, ways);
    if (ways.size() == 0) begin
      run_probe(read_txn(
                line_at(set, $urandom_range(episode_lines - 1)), 0, 1, BURST_INCR, rand_id()));
      drain();
      clean_ways(set, ways);
      if (ways.size() == 0) begin
        resume_traffic();
        return;
      end
    end
    way = ways[$urandom_range(ways.size()-1)];
    line = u_victim.vm.tag_line[set][way];
    beat = $urandom_range(1);
    word = $urandom_range(WORDS_PER_BEAT - 1);
    bit_a = $urandom_range(WORD_ECC_W - 1);
    bit_b = uncorrectable ? (bit_a + 1 + $urandom_range(WORD_ECC_W - 2)) % WORD_ECC_W : -1;
    merge = $urandom_range(2) == 0;
    what = $sformatf(
        "data %s set %0d way %0d word %0d bits %0d %0d, %s",
        pick(
            uncorrectable, "UE", "CE"
        ),
        set,
        way,
        WORDS_PER_BEAT * beat + word,
        bit_a,
        bit_b,
        pick(
            merge, "partial write", "read"
        )
    );
    reg_write(REG_ERR_INFO, 32'h1);
    read_counts(ce0, ue0);
    port0 = port_ue_beats();
    flip_data(set, way, beat, word, bit_a, bit_b);
    if (uncorrectable) model.poison_word(line, WORDS_PER_BEAT * beat + word);

    // Probe
    if (merge) begin
      t = write_txn(line, beat, 0, BURST_INCR, rand_id(), STRB_RANDOM);
      t.wstrb[0][8*word+:8] = 8'($urandom_range(1, 254));
    end else if ($urandom_range(1) == 1) begin
      t = read_txn(line, beat, 0, BURST_INCR, rand_id());
    end else begin
      t = read_txn(line, $urandom_range(1), 1, BURST_WRAP, rand_id());
    end
    run_probe(t);
    drain();
    dirty = u_victim.vm.state[set][way] == LINE_DIRTY;

    // Clean and invalidate. A CLEAN line leaves no copy of the error, so the model forgets it.
    setway(set, way, 1);
    reg_expect(REG_SETWAY_STATUS, 32'h0, {what, ", set/way status"});
    drain();
    if (uncorrectable && !dirty)
      model.drop_line(line, u_mem.peek_data(line), u_mem.peek_poison(line));
    ce_expected = uncorrectable ? 0 : 1 + int'(dirty && !merge);
    ue_expected = int'(uncorrectable && merge) + int'(port_ue_beats() - port0);
    expect_delta(ce0, ue0, ce_expected, ue_expected, what);
    expect_error(uncorrectable ? ERR_DATA_UE : ERR_DATA_CE, set_line(set), way, -1, what);
    episodes_run[uncorrectable?EPISODE_DATA_UE : EPISODE_DATA_CE]++;
    resume_traffic();
  endtask

  // Write-back entry held by AW and W stalls on a quiet slice. Beat 1 is flipped because the
  // W path may read beat 0 ahead of its handshake. A read of the line can forward from the
  // entry before the stalls are released.
  task wbq_episode(input int unsigned set, input bit uncorrectable);
    cml_axi_txn t;
    int ways[$];
    int way;
    int entry;
    int word;
    int bit_a;
    int bit_b;
    int ce0;
    int ue0;
    int port0;
    longint start;
    bit forward;
    line_addr_t line;
    string what;
    pause_traffic();
    clean_ways(set, ways);
    if (ways.size() == 0) begin
      resume_traffic();
      return;
    end
    way  = ways[$urandom_range(ways.size()-1)];
    line = u_victim.vm.tag_line[set][way];
    run_probe(write_txn(line, 0, 1, BURST_INCR, rand_id(), STRB_FULL));
    drain();
    if (u_victim.vm.tag_line[set][way] != line || u_victim.vm.state[set][way] != LINE_DIRTY) begin
      tb_fail($sformatf("test setup: line %010h not DIRTY in set %0d way %0d", line, set, way));
    end
    reg_write(REG_ERR_INFO, 32'h1);
    read_counts(ce0, ue0);
    port0 = port_ue_beats();

    // Evict into a held entry
    u_mem.aw_stall = 1;
    u_mem.w_stall = 1;
    setway_start(set, way, 1);
    start = cycle_count;
    do begin
      @(posedge clk);
      entry = wbq_entry_of(model.newest(line).data);
      if (cycle_count - start > 2000) tb_fail($sformatf("line %010h never reached the WBQ", line));
    end while (entry < 0);
    word = $urandom_range(WORDS_PER_BEAT - 1);
    bit_a = $urandom_range(WORD_ECC_W - 1);
    bit_b = uncorrectable ? (bit_a + 1 + $urandom_range(WORD_ECC_W - 2)) % WORD_ECC_W : -1;
    forward = $urandom_range(1) == 1;
    what = $sformatf(
        "WBQ %s entry %0d line %010h word %0d bits %0d %0d%s",
        pick(
            uncorrectable, "UE", "CE"
        ),
        entry,
        line,
        WORDS_PER_BEAT + word,
        bit_a,
        bit_b,
        pick(
            forward, ", forwarded", ""
        )
    );
    flip_wbq(entry, 1, word, bit_a, bit_b);
    if (uncorrectable) model.poison_word(line, WORDS_PER_BEAT + word);
    if (forward) begin
      t = read_txn(line, $urandom_range(1), 1, BURST_WRAP, rand_id());
      run_probe(t);
    end

    u_mem.aw_stall = 0;
    u_mem.w_stall  = 0;
    setway_wait(set, way);
    reg_expect(REG_SETWAY_STATUS, 32'h0, {what, ", set/way status"});
    drain();
    expect_delta(
        ce0, ue0, uncorrectable ? 0 : 1 + int'(forward),
        int'(uncorrectable && forward) + int'(port_ue_beats() - port0) - (forward ? slverr_count(t
        ) : 0), what);
    expect_error(uncorrectable ? ERR_WB_UE : ERR_WB_CE, line, 0, -1, what);
    episodes_run[uncorrectable?EPISODE_WBQ_UE : EPISODE_WBQ_CE]++;
    resume_traffic();
  endtask

  task error_episode(input int kind);
    int unsigned set;
    set = set_at($urandom_range(episode_sets - 1));
    case (kind)
      EPISODE_TAG_CE: tag_ce_episode(set, 0);
      EPISODE_TAG_WINDOW: tag_ce_episode(set, 1);
      EPISODE_TAG_UE: tag_ue_episode(set);
      EPISODE_DATA_CE: data_episode(set, 0);
      EPISODE_DATA_UE: data_episode(set, 1);
      EPISODE_WBQ_CE: wbq_episode(set, 0);
      default: wbq_episode(set, 1);
    endcase
    fenced_set = -1;
  endtask

  // WRITE-BACK ERROR WINDOWS
  // Each window starts and ends on a drained slice, so every B error answered inside it is
  // one ERR_WB_RESP event of that window. The footprint holds no poison and no DIRTY line
  // is left from the first phase, so no other UE source can report in a window.
  localparam int WB_PLAIN = 0;
  localparam int WB_SETWAY = 1;
  localparam int WB_SETWAY_HELD = 2;  // a traffic write-back recorded by the operation
  localparam int WB_CLEAN_ALL = 3;
  localparam int WB_KINDS = 4;

  bit wb_window_open = 0;
  bit wb_irq_enabled = 0;
  bit wb_error_seen = 0;
  int unsigned wb_irq_early = 0;
  int wb_windows_run[WB_KINDS];
  int wb_fail_expected = 0;
  int wb_errors_total = 0;

  // o_irq stays low in a window until the first B error handshake, and low throughout
  // while UE is not enabled.
  task watch_wb_irq();
    forever begin
      @(negedge clk);
      if (wb_window_open && (!wb_irq_enabled || !wb_error_seen) && irq !== 1'b0) wb_irq_early++;
      if (m_bvalid && m_bready && m_bresp != RESP_OKAY) wb_error_seen = 1;
    end
  endtask

  function bit line_requested(input line_addr_t line);
    foreach (u_axi.ar_queue[i]) if (u_axi.ar_queue[i].line() == line) return 1;
    foreach (u_axi.rd_out[i]) if (u_axi.rd_out[i].line() == line) return 1;
    foreach (u_axi.wr_out[i]) if (u_axi.wr_out[i].line() == line) return 1;
    return u_axi.ar_cur != null && u_axi.ar_cur.line() == line;
  endfunction

  // A write-back in flight that will be answered with an error, other than the held one
  function bit error_b_pending(input line_addr_t held_line, input bit have_held);
    if (u_mem.b_cur != null && u_mem.b_cur.bresp != RESP_OKAY) return 1;
    foreach (u_mem.b_list[i]) begin
      if (u_mem.b_list[i].bresp != RESP_OKAY && !(have_held && u_mem.b_list[i].line == held_line))
        return 1;
    end
    foreach (u_mem.aw_list[i]) if (u_mem.bresp_error.exists(u_mem.aw_list[i].line)) return 1;
    return 0;
  endfunction

  // Other write-backs answer OKAY from here until the operation ends. The margin keeps an
  // entry freed by an earlier B error out of the operation's record.
  task quiet_b_errors(input line_addr_t held_line, input bit have_held);
    longint start;
    u_mem.b_error_pct = 0;
    start = cycle_count;
    while (error_b_pending(
        held_line, have_held
    )) begin
      @(posedge clk);
      if (cycle_count - start > 20000) tb_fail("write-back B errors still pending");
    end
    repeat (16) @(posedge clk);
  endtask

  // A traffic write-back waiting for its B, whose line is neither cached nor requested. Its
  // set is fenced in the same step, so no second write-back of the line can queue behind the
  // held B.
  function int held_candidate();
    int found[$];
    foreach (u_mem.b_list[i]) begin
      if (u_victim.vm.find_hit(u_mem.b_list[i].line) >= 0) continue;
      if (u_victim.vm.mshr_way.exists(u_mem.b_list[i].line)) continue;
      if (line_requested(u_mem.b_list[i].line)) continue;
      found.push_back(i);
    end
    return (found.size() > 0) ? found[$urandom_range(found.size()-1)] : -1;
  endfunction

  // Set/way operation under traffic on a fenced set. FAIL is expected when the step's own
  // write-back is answered with an error, or in the held variant, where the B of an older
  // traffic write-back is kept back until the step has passed W, so its entry is recorded.
  task wb_setway(input bit held_variant, output bit used_held, output bit expect_fail,
                 output string what);
    cml_wb_rec held;
    line_addr_t held_line;
    line_addr_t line;
    longint start;
    int index;
    int set;
    int way;
    int ways[$];
    int steps_base;
    bit invalidate;
    bit dirty;
    bit own_error;
    logic [31:0] status;

    // Held write-back, taken with its set fenced in one step
    used_held = 0;
    held = null;
    held_line = '0;
    if (held_variant) begin
      start = cycle_count;
      while (held == null && cycle_count - start < 400) begin
        @(negedge clk);
        index = held_candidate();
        if (index >= 0) begin
          held = u_mem.b_list[index];
          held_line = held.line;
          held.bresp = ($urandom_range(1) == 1) ? RESP_SLVERR : RESP_DECERR;
          u_mem.b_hold[held_line] = 1;
          fenced_set = int'(line_set(held_line));
          used_held = 1;
        end
      end
    end
    set = used_held ? int'(line_set(held_line)) : int'(set_at($urandom_range(episode_sets - 1)));
    fence_set(set);

    // Step on a DIRTY way where there is one
    ways.delete();
    for (int w = 0; w < WAYS; w++) if (u_victim.vm.state[set][w] == LINE_DIRTY) ways.push_back(w);
    way = (ways.size() > 0) ? ways[$urandom_range(ways.size()-1)] : $urandom_range(WAYS - 1);
    dirty = u_victim.vm.state[set][way] == LINE_DIRTY;
    line = u_victim.vm.tag_line[set][way];
    invalidate = $urandom_range(1) == 1;
    start = cycle_count;
    while (dirty && u_mem.write_in_flight(
        line
    )) begin
      @(posedge clk);
      if (cycle_count - start > 20000)
        tb_fail($sformatf("write-back of line %010h never ended", line));
    end
    own_error = dirty && $urandom_range(2) != 0;
    if (own_error) u_mem.bresp_error[line] = ($urandom_range(1) == 1) ? RESP_SLVERR : RESP_DECERR;
    quiet_b_errors(held_line, used_held);

    // Operation
    steps_base = u_victim.vm.maint_checked;
    setway_start(set, way, invalidate);
    if (used_held) begin
      start = cycle_count;
      while (u_victim.vm.maint_checked == steps_base) begin
        @(posedge clk);
        if (cycle_count - start > 20000) tb_fail("set/way step never reached W");
      end
      repeat (8) @(posedge clk);
      u_mem.b_hold.delete(held_line);
    end
    start = cycle_count;
    forever begin
      reg_read(REG_SETWAY_STATUS, status);
      if (!status[0]) break;
      if (cycle_count - start > 256 + 3 * memory_latency() + completion_bound()) begin
        tb_fail($sformatf("set/way operation on set %0d way %0d still busy under traffic", set, way
                ));
      end
    end
    expect_fail = own_error || used_held;
    what = $sformatf(
        "set/way %s of set %0d way %0d (%s%s%s)",
        pick(
            invalidate, "clean and invalidate", "clean"
        ),
        set,
        way,
        pick(
            dirty, "DIRTY", "not DIRTY"
        ),
        pick(
            own_error, ", own write-back answered with an error", ""
        ),
        pick(
            used_held, $sformatf(", held B error of line %010h", held_line), ""
        )
    );
    if (status != {30'd0, expect_fail, 1'b0}) begin
      tb_fail($sformatf("%s: SETWAY_STATUS %08h, expected FAIL %0d", what, status, expect_fail));
    end
    u_mem.bresp_error.delete(line);
    fenced_set = -1;
    u_mem.b_error_pct = traffic_b_error_pct;
  endtask

  // Clean-all under traffic. The only write-back that can be answered with an error is that of
  // a DIRTY line in a fenced set, which the walk itself writes back.
  task wb_clean_all(output bit expect_fail, output string what);
    line_addr_t line;
    int set;
    int ways[$];
    set = int'(set_at($urandom_range(episode_sets - 1)));
    fence_set(set);
    ways.delete();
    for (int w = 0; w < WAYS; w++) if (u_victim.vm.state[set][w] == LINE_DIRTY) ways.push_back(w);
    expect_fail = 0;
    line = '0;
    if (ways.size() > 0 && $urandom_range(2) != 0) begin
      line = u_victim.vm.tag_line[set][ways[$urandom_range(ways.size()-1)]];
      if (!u_mem.write_in_flight(line)) begin
        u_mem.bresp_error[line] = ($urandom_range(1) == 1) ? RESP_SLVERR : RESP_DECERR;
        expect_fail = 1;
      end
    end
    quiet_b_errors(line, 0);
    what = pick(
        expect_fail,
        $sformatf(
            "clean-all with DIRTY line %010h answered with an error", line
        ),
        "clean-all with no error expected"
    );
    clean_all(expect_fail);
    u_mem.bresp_error.delete(line);
    fenced_set = -1;
    u_mem.b_error_pct = traffic_b_error_pct;
  endtask

  task wb_error_window(input int index, input int kind);
    logic [31:0] irq_status;
    int log_base;
    int port0;
    int errors;
    int ce;
    int ue;
    bit expect_fail;
    bit used_held;
    string what;

    // Quiet start
    clear_errors();
    wb_irq_enabled = $urandom_range(1) == 1;
    reg_write(REG_IRQ_ENABLE, wb_irq_enabled ? 32'h2 : 32'h0);
    repeat (2) @(posedge clk);
    log_base = u_mem.b_error_log.size();
    port0 = wuser_beats + fill_error_beats;
    wb_error_seen = 0;
    wb_irq_early = 0;
    wb_window_open = 1;
    traffic_b_error_pct = $urandom_range(10, 40);
    resume_traffic();

    // Traffic, with an operation in the middle
    repeat ($urandom_range(200, 600)) @(posedge clk);
    expect_fail = 0;
    used_held = 0;
    what = "traffic only";
    case (kind)
      WB_SETWAY: wb_setway(0, used_held, expect_fail, what);
      WB_SETWAY_HELD: wb_setway(1, used_held, expect_fail, what);
      WB_CLEAN_ALL: wb_clean_all(expect_fail, what);
      default: ;
    endcase
    repeat ($urandom_range(200, 600)) @(posedge clk);
    pause_traffic();
    wb_window_open = 0;

    // Every B error is one event, logged first by line with way 0
    errors = u_mem.b_error_log.size() - log_base;
    what = $sformatf(
        "write-back error window %0d, %s, UE interrupt %s, %0d B errors",
        index,
        what,
        pick(
            wb_irq_enabled, "enabled", "disabled"
        ),
        errors
    );
    tb_note(what);
    // SLVERR on a supported read would fail the scoreboard, because the footprint holds no
    // poison, and an unsupported read makes no event.
    if (int'(wuser_beats + fill_error_beats) != port0) begin
      tb_fail($sformatf(
              "%s: test setup: %0d W or fill beats with an error",
              what,
              int'(wuser_beats + fill_error_beats) - port0
              ));
    end
    read_counts(ce, ue);
    if (ce != 0 || ue != errors) begin
      tb_fail($sformatf("%s: ERR_COUNT CE %0d UE %0d, expected CE 0 UE %0d", what, ce, ue, errors));
    end
    if (errors > 0) begin
      expect_error(ERR_WB_RESP, u_mem.b_error_log[log_base].line, 0, int'(errors > 1), what);
    end else begin
      reg_expect(REG_ERR_INFO, 32'h0, {what, ", ERR_INFO"});
    end
    irq_status = {
      28'd0, kind == WB_SETWAY || kind == WB_SETWAY_HELD, kind == WB_CLEAN_ALL, errors > 0, 1'b0
    };
    reg_expect(REG_IRQ_STATUS, irq_status, {what, ", IRQ_STATUS"});
    if (irq !== (wb_irq_enabled && errors > 0)) begin
      tb_fail($sformatf("%s: o_irq %b at the end of the window", what, irq));
    end
    if (wb_irq_early != 0) begin
      tb_fail($sformatf(
              "%s: o_irq high in %0d cycles %s",
              what,
              wb_irq_early,
              pick(
                  wb_irq_enabled, "before the first B error", "with UE disabled"
              )
              ));
    end
    wb_windows_run[(kind==WB_SETWAY_HELD&&!used_held)?WB_SETWAY : kind]++;
    wb_fail_expected += int'(expect_fail);
    wb_errors_total += errors;
  endtask

  task wb_error_windows();
    traffic_t cfg;
    int kinds[$];
    pause_traffic();

    // No DIRTY line left, and a fresh footprint with no poison
    clean_all();
    drain();
    tag_high = tag_high ^ (64'd1 << (TAG_W - 13));

    cfg.requests = 1000000;
    cfg.write_pct = 50;
    cfg.unsupported_pct = 2;
    cfg.outstanding = 20;
    cfg.sets = episode_sets;
    cfg.lines_per_set = episode_lines;
    cfg.id_pool = 8;
    for (int k = 0; k < WB_KINDS; k++) begin
      kinds.push_back(k);
      kinds.push_back(k);
      wb_windows_run[k] = 0;
    end
    kinds.shuffle();
    fork
      watch_wb_irq();
    join_none
    fork
      random_traffic(cfg);
      begin
        foreach (kinds[i]) wb_error_window(i, kinds[i]);
        traffic_stop = 1;
      end
    join
    traffic_stop = 0;
    traffic_b_error_pct = 0;
    resume_traffic();
    reg_write(REG_IRQ_ENABLE, 32'h0);
    clear_errors();
    tb_note($sformatf(
            "write-back error windows: %0d plain, %0d set/way, %0d set/way with a held traffic B, %0d clean-all; %0d B errors, %0d operations with FAIL expected",
            wb_windows_run[WB_PLAIN],
            wb_windows_run[WB_SETWAY],
            wb_windows_run[WB_SETWAY_HELD],
            wb_windows_run[WB_CLEAN_ALL],
            wb_errors_total,
            wb_fail_expected
            ));
  endtask

  task test_random_errors();
    traffic_t cfg;
    int kinds[$];
    int next;
    random_knobs(0);
    traffic_b_error_pct = $urandom_range(5, 20);
    u_mem.b_error_pct   = traffic_b_error_pct;
    for (int i = 0; i < 10; i++) begin
      u_mem.inject_poison(line_at(set_at($urandom_range(5)), $urandom_range(23)),
                          line_poison_t'($urandom()));
      u_mem.rresp_error[line_at(set_at($urandom_range(5)), $urandom_range(23))] =
          2'($urandom_range(1, 3));
    end
    cfg.requests = 1500;
    cfg.write_pct = 50;
    cfg.unsupported_pct = 2;
    cfg.outstanding = 20;
    cfg.sets = episode_sets;
    cfg.lines_per_set = episode_lines;
    cfg.id_pool = 8;

    // Two episodes of each kind, with extra window flips, in random order
    for (int k = 0; k < EPISODE_KINDS; k++) begin
      kinds.push_back(k);
      kinds.push_back(k);
      episodes_run[k] = 0;
    end
    for (int i = 0; i < 6; i++) kinds.push_back(EPISODE_TAG_WINDOW);
    kinds.shuffle();
    next = 0;
    traffic_done = 0;
    fork
      watch_error_beats();
    join_none
    fork
      begin
        random_traffic(cfg);
        traffic_done = 1;
      end
      begin
        while (u_axi.pending() == 0) @(posedge clk);
        while (!traffic_done && next < kinds.size()) begin
          repeat ($urandom_range(100, 600)) @(posedge clk);
          if (!traffic_done) error_episode(kinds[next++]);
        end
      end
    join
    traffic_b_error_pct = 0;
    u_mem.b_error_pct   = 0;
    tb_note($sformatf("%0d of %0d episodes ran under traffic", next, kinds.size()));
    drain();
    while (next < kinds.size()) error_episode(kinds[next++]);
    tb_note($sformatf(
            "episodes: tag CE %0d, window %0d (row written %0d, row kept %0d, flip after the pass %0d), tag UE %0d, data CE %0d, data UE %0d, WBQ CE %0d, WBQ UE %0d",
            episodes_run[EPISODE_TAG_CE],
            episodes_run[EPISODE_TAG_WINDOW],
            window_outcome[0],
            window_outcome[1],
            window_outcome[2],
            episodes_run[EPISODE_TAG_UE],
            episodes_run[EPISODE_DATA_CE],
            episodes_run[EPISODE_DATA_UE],
            episodes_run[EPISODE_WBQ_CE],
            episodes_run[EPISODE_WBQ_UE]
            ));
    tb_note($sformatf("%0d write-back B errors under the mixed traffic", u_mem.b_error_log.size()));
    wb_error_windows();
    final_check(1);
  endtask

  // FILL FORWARDING
  // The fill of a line among the ARs from index from on, or null
  function cml_mem_rd fill_of(input int from, input line_addr_t line);
    for (int i = from; i < u_mem.ar_log.size(); i++) begin
      if (u_mem.ar_log[i].line == line) return u_mem.ar_log[i];
    end
    return null;
  endfunction

  // First beat that the fill of a request allocating its MSHR asks for
  function int fill_start(input cml_axi_txn t);
    return (!t.is_write && txn_half(t, 0) == 1) ? 1 : 0;
  endfunction

  // A read served from its fill: AR shape, every beat held before the first is sent, and no
  // idle cycle inside the burst. A fill from the WBQ has no AR, so fill is null for it.
  task expect_from_fill(input cml_axi_txn t, input cml_mem_rd fill, input string what);
    if (!txn_supported(t)) tb_fail($sformatf("test setup: %s is not supported", t.describe()));
    if (fill != null) begin
      if (fill.first_half != fill_start(t)) begin
        tb_fail($sformatf(
                "%s: %s allocated a fill from beat %0d, expected beat %0d",
                what,
                t.describe(),
                fill.first_half,
                fill_start(
                    t
                )
                ));
      end
      if (t.t_first <= fill.t_done) begin
        tb_fail($sformatf(
                "%s: %s sent its first R beat at %0d, before its last fill beat at %0d",
                what,
                t.describe(),
                t.t_first,
                fill.t_done
                ));
      end
    end
    if (t.r_gaps != 0) begin
      tb_fail($sformatf(
              "%s: %s had %0d idle cycles inside a burst served from its fill",
              what,
              t.describe(),
              t.r_gaps
              ));
    end
  endtask

  // The read returned exactly the given line, and SLVERR on the beats with a poisoned word.
  task expect_line(input cml_axi_txn t, input line_data_t data, input line_poison_t poison,
                   input string what);
    int half;
    bit bad;
    for (int i = 0; i <= int'(t.len); i++) begin
      half = txn_half(t, i);
      bad  = poison[half*WORDS_PER_BEAT+:WORDS_PER_BEAT] != 0;
      if (t.rresp[i] != (bad ? RESP_SLVERR : RESP_OKAY) ||
          (!bad && t.rdata[i] !== data[half*AXI_DATA_W+:AXI_DATA_W])) begin
        tb_fail($sformatf(
                "%s: %s beat %0d (half %0d) RRESP %0d data %064h, expected RRESP %0d data %064h",
                what,
                t.describe(),
                i,
                half,
                t.rresp[i],
                t.rdata[i],
                bad ? RESP_SLVERR : RESP_OKAY,
                data[half*AXI_DATA_W+:AXI_DATA_W]
                ));
      end
    end
  endtask

  // What memory returned for a fill, error responses included
  function line_poison_t fill_poison(input cml_mem_rd fill);
    line_poison_t poison;
    poison = fill.poison;
    for (int half = 0; half < BEATS; half++) begin
      if (fill.err_beats[half]) poison[half*WORDS_PER_BEAT+:WORDS_PER_BEAT] = '1;
    end
    return poison;
  endfunction

  task test_fwd_wrap_beat1();
    cml_axi_txn t;
    cml_mem_rd fill;
    line_addr_t line;
    int ar_base;
    int wraps;
    predictable();
    u_mem.rd_latency = 30;
    wraps = 0;
    for (int round = 0; round < 18; round++) begin
      line = line_at(set_at(round), 0);
      case (round % 6)
        0: t = read_txn(line, 1, 1, BURST_WRAP, rand_id());
        1: t = read_txn(line, 1, 0, BURST_INCR, rand_id());
        2: begin
          t = read_txn(line, 1, 0, BURST_INCR, rand_id());
          t.addr[4:0] = 5'($urandom_range(1, 31));
        end
        3: t = read_txn(line, 0, 1, BURST_WRAP, rand_id());
        4: begin
          t = read_txn(line, 0, 1, BURST_INCR, rand_id());
          t.addr[4:0] = 5'($urandom());
        end
        default: t = read_txn(line, 0, 0, BURST_INCR, rand_id());
      endcase

      // Rounds 6 to 11 add memory gaps and RREADY backpressure, later rounds hold the
      // second fill beat.
      bound_on = (round < 6);
      u_mem.r_gap_pct = (round >= 6 && round < 12) ? 50 : 0;
      u_axi.r_ready_pct = (round >= 6 && round < 12) ? 40 : 100;
      ar_base = u_mem.ar_log.size();
      if (round >= 12) u_mem.r_hold_second[line] = 1;
      fork
        seq(t);
        if (round >= 12) begin
          while (fill_of(ar_base, line) == null || fill_of(ar_base, line).beat == 0) @(posedge clk);
          repeat (100) @(posedge clk);
          if (t.t_first >= 0) tb_fail("R beat sent while the second fill beat was still held");
          u_mem.r_hold_second.delete(line);
        end
      join
      fill = fill_of(ar_base, line);
      expect_from_fill(t, fill, $sformatf("round %0d", round));
      expect_line(t, fill.data, fill_poison(fill), $sformatf("round %0d", round));
      if (fill.first_half == 1) wraps++;
      tb_note($sformatf(
              "%s: AR to first R beat %0d cycles, fill from beat %0d",
              t.describe(),
              t.t_first - t.t_addr,
              fill.first_half
              ));

      // The stored line, read back as a hit
      seq(read_txn(line, 1 - txn_half(t, 0), 1, BURST_WRAP, rand_id()));
    end
    u_mem.r_gap_pct   = 0;
    u_axi.r_ready_pct = 100;
    tb_note($sformatf("%0d of 18 fills were WRAP bursts from beat 1", wraps));
    final_check(1);
  endtask

  // Reads and writes waiting on a miss whose first request is a read
  task test_fwd_secondaries();
    cml_axi_txn group[$];
    cml_mem_rd fill;
    line_addr_t line;
    axi_id_t id;
    string what;
    predictable();
    u_mem.rd_latency = 200;
    for (int round = 0; round < 6; round++) begin
      line = line_at(set_at(30 + round), 0);
      id   = axi_id_t'(8'h20 + 8'(round));
      what = $sformatf("round %0d", round);
      group.delete();
      case (round % 3)
        0: group.push_back(read_txn(line, 1, 1, BURST_WRAP, id));
        1: group.push_back(read_txn(line, 0, 1, BURST_INCR, id));
        default: group.push_back(read_txn(line, 1, 0, BURST_INCR, id));
      endcase

      // Odd rounds give the waiting read the primary's ID, so it must follow its burst
      group.push_back(read_txn(line, 0, 1, BURST_INCR, (round % 2 == 1) ? id : axi_id_t'(8'h40)));
      group.push_back(write_txn(line, round % 2, 0, BURST_INCR, axi_id_t'(8'h41), STRB_RANDOM));
      group.push_back(write_txn(line, 0, 1, BURST_INCR, axi_id_t'(8'h42), STRB_FULL));
      group.push_back(read_txn(line, 1, 1, BURST_WRAP, axi_id_t'(8'h43)));
      u_axi.r_ready_pct = (round >= 3) ? 50 : 100;
      merged_on_fill(group, fill);
      expect_from_fill(group[0], fill, what);
      expect_line(group[0], fill.data, fill_poison(fill), {what, ", primary read"});
      if (group[1].id == id && group[1].t_first <= group[0].t_last) begin
        tb_fail($sformatf(
                "%s: %s started at %0d, before the burst of its ID ended at %0d",
                what,
                group[1].describe(),
                group[1].t_first,
                group[0].t_last
                ));
      end
    end
    u_axi.r_ready_pct = 100;
    final_check(1);
  endtask

  // Read misses on lines whose write-back waits in the WBQ behind a stalled AW channel
  task test_fwd_from_wbq();
    int unsigned set;
    line_addr_t d;
    cml_axi_txn group[$];
    cml_axi_txn t;
    version_t held;
    int ar_base;
    string what;
    predictable();
    for (int round = 0; round < 9; round++) begin
      set = set_at(50 + round);
      d = line_at(set, 0);
      what = $sformatf("round %0d", round);
      u_mem.aw_stall = 1;
      seq(write_txn(d, 0, 1, BURST_INCR, rand_id(), STRB_FULL));
      if (round % 2 == 1) seq(write_txn(d, 1, 0, BURST_INCR, rand_id(), STRB_RANDOM));
      fill_set(set, 1, 15);
      for (int k = 16; k < 60 && model.find_way(set, d) >= 0; k++) begin
        seq(read_txn(line_at(set, k), 0, 1, BURST_INCR, rand_id()));
      end
      if (model.find_way(set, d) >= 0) tb_fail("test setup: D was not evicted");
      held = model.newest(d);
      group.delete();
      case (round % 3)
        0: group.push_back(read_txn(d, 1, 1, BURST_WRAP, rand_id()));
        1: group.push_back(read_txn(d, 0, 1, BURST_INCR, rand_id()));
        default: group.push_back(read_txn(d, 1, 0, BURST_INCR, rand_id()));
      endcase
      ar_base = u_mem.ar_log.size();

      // Rounds 0 to 2 issue the primary alone first, so its pass comes first. Later rounds
      // put a read and a partial write right behind it, and rounds 6 on also let the held
      // write-back go, so its B races the lookup.
      if (round < 3) begin
        issue_predicted(group[0]);
        wait_txn(group[0]);
        t = write_txn(d, 0, 0, BURST_INCR, rand_id(), STRB_RANDOM);
        issue_predicted(t);
        group.push_back(t);
      end else begin
        group.push_back(read_txn(d, 0, 0, BURST_INCR, rand_id()));
        group.push_back(write_txn(d, 1, 0, BURST_INCR, rand_id(), STRB_RANDOM));
        foreach (group[i]) issue_predicted(group[i]);
        if (round >= 6) begin
          repeat (2 * (round - 6)) @(posedge clk);
          u_mem.aw_stall = 0;
        end
      end
      wait_all(group);
      settle();
      if (round < 6 && count_ars(ar_base, d) != 0) begin
        tb_fail($sformatf("%s: D fetched from memory, not from the WBQ", what));
      end
      if (count_ars(ar_base, d) > 1) tb_fail($sformatf("%s: two ARs for D", what));
      expect_from_fill(group[0], fill_of(ar_base, d), what);
      if (round < 3) expect_line(group[0], held.data, held.poison, {what, ", primary read"});
      tb_note($sformatf(
              "%s: %s from %s",
              what,
              group[0].describe(),
              pick(
                  count_ars(ar_base, d) == 0, "the WBQ", "memory"
              )
              ));
      u_mem.aw_stall = 0;
      drain();
    end
    final_check(1);
  endtask

  // One fill error case on a fresh line: the read, its responses, the log and the interrupt
  task fwd_error_case(input line_addr_t line, input cml_axi_txn t, input logic [1:0] first,
                      input logic [1:0] second, input err_kind_e kind, input int ue,
                      input int overflow, input string what);
    cml_mem_rd fill;
    int ar_base;
    clear_errors();
    expect_irq(0, {what, ", before"});
    ar_base = u_mem.ar_log.size();
    seq(t);
    fill = fill_of(ar_base, line);
    if (fill == null) tb_fail({what, ": no fill"});
    expect_from_fill(t, fill, what);
    expect_resp(t, first, second, what);
    expect_error(kind, line, model.find_way(tb_set_of(line), line), overflow, what);
    expect_counts(0, ue, what);
    reg_expect(REG_IRQ_STATUS, 32'h2, {what, ", IRQ_STATUS"});
    expect_irq(1, what);
  endtask

  task test_fwd_fill_errors();
    line_addr_t line;
    cml_axi_txn group[$];
    cml_axi_txn t;
    cml_mem_rd fill;
    int unsigned set;
    int entry;
    predictable();
    u_mem.rd_latency = 40;
    reg_write(REG_IRQ_ENABLE, 32'h2);

    // Response error on beat 1, the first beat of a WRAP fill
    line = line_at(set_at(60), 0);
    u_mem.rresp_error[line] = 2'b10;
    fwd_error_case(line, read_txn(line, 1, 1, BURST_WRAP, 8'hC1), RESP_SLVERR, RESP_OKAY,
                   ERR_FILL_RESP, 1, 0, "response error on the first beat of a WRAP fill");

    // Response error on beat 0 of an INCR fill
    line = line_at(set_at(61), 0);
    u_mem.rresp_error[line] = 2'b01;
    fwd_error_case(line, read_txn(line, 0, 1, BURST_INCR, 8'hC2), RESP_SLVERR, RESP_OKAY,
                   ERR_FILL_RESP, 1, 0, "response error on beat 0 of an INCR fill");

    // RUSER on word 6, the first beat of a WRAP fill
    line = line_at(set_at(62), 0);
    u_mem.inject_poison(line, 8'b0100_0000);
    fwd_error_case(line, read_txn(line, 1, 1, BURST_WRAP, 8'hC3), RESP_SLVERR, RESP_OKAY,
                   ERR_FILL_POISON, 1, 0, "RUSER on the first beat of a WRAP fill");

    // RUSER on beat 0 of a WRAP fill for a one-beat read of beat 1
    line = line_at(set_at(63), 0);
    u_mem.inject_poison(line, 8'b0000_0010);
    fwd_error_case(line, read_txn(line, 1, 0, BURST_INCR, 8'hC4), RESP_OKAY, RESP_OKAY,
                   ERR_FILL_POISON, 1, 0, "RUSER on the beat that the read does not return");
    t = read_txn(line, 0, 0, BURST_INCR, 8'hC4);
    seq(t);
    expect_resp(t, RESP_SLVERR, RESP_OKAY, "hit on the poisoned beat");
    expect_counts(0, 2, "hit on the poisoned beat reads the array");

    // Both beats answered with an error: two fill events
    line = line_at(set_at(64), 0);
    u_mem.rresp_error[line] = 2'b11;
    fwd_error_case(line, read_txn(line, 1, 1, BURST_WRAP, 8'hC5), RESP_SLVERR, RESP_SLVERR,
                   ERR_FILL_RESP, 2, 1, "response error on both beats");

    // Response error and RUSER on one beat: one event
    line = line_at(set_at(65), 0);
    u_mem.rresp_error[line] = 2'b10;
    u_mem.inject_poison(line, 8'b0001_0000);
    fwd_error_case(line, read_txn(line, 1, 1, BURST_WRAP, 8'hC6), RESP_SLVERR, RESP_OKAY,
                   ERR_FILL_RESP, 1, 0, "response error and RUSER on one beat");

    // Waiting reads are served from the array and log their own events
    u_mem.rd_latency = 200;
    line = line_at(set_at(66), 0);
    u_mem.inject_poison(line, 8'b0000_0100);
    clear_errors();
    group.delete();
    group.push_back(read_txn(line, 1, 1, BURST_WRAP, 8'hC7));
    group.push_back(read_txn(line, 0, 0, BURST_INCR, 8'hC8));
    group.push_back(read_txn(line, 1, 0, BURST_INCR, 8'hC9));
    merged_on_fill(group, fill);
    expect_from_fill(group[0], fill, "poisoned fill with waiting reads");
    expect_resp(group[0], RESP_OKAY, RESP_SLVERR, "primary read of a poisoned fill");
    expect_resp(group[1], RESP_SLVERR, RESP_OKAY, "waiting read of the poisoned beat");
    expect_resp(group[2], RESP_OKAY, RESP_OKAY, "waiting read of the clean beat");
    expect_error(ERR_FILL_POISON, line, model.find_way(tb_set_of(line), line), 1,
                 "poisoned fill with waiting reads");
    expect_counts(0, 2, "fill event and the waiting read of the poisoned beat");
    expect_irq(1, "poisoned fill with waiting reads");

    // Uncorrectable word in a WBQ entry that a WRAP read is served from
    u_mem.rd_latency = 40;
    set = set_at(67);
    line = line_at(set, 0);
    evict_held(set, line, entry);
    clear_errors();
    expect_irq(0, "before the WBQ UE");
    flip_wbq(entry, 1, 1, 9, 50);
    model.poison_word(line, 5);
    t = read_txn(line, 1, 1, BURST_WRAP, 8'hCA);
    seq(t);
    expect_from_fill(t, null, "WBQ UE");
    expect_resp(t, RESP_SLVERR, RESP_OKAY, "read served from a WBQ entry with a UE word");
    expect_error(ERR_WB_UE, line, 0, 0, "read served from a WBQ entry with a UE word");
    expect_counts(0, 1, "read served from a WBQ entry with a UE word");
    expect_irq(1, "WBQ UE on a read served from the entry");
    release_writebacks();
    expect_counts(0, 2, "the same UE word sent on W");

    // Correctable word in a WBQ entry that a WRAP read is served from
    set  = set_at(68);
    line = line_at(set, 0);
    evict_held(set, line, entry);
    clear_errors();
    flip_wbq(entry, 1, 3, 17);
    t = read_txn(line, 1, 1, BURST_WRAP, 8'hCB);
    seq(t);
    expect_from_fill(t, null, "WBQ CE");
    expect_resp(t, RESP_OKAY, RESP_OKAY, "read served from a WBQ entry with a CE word");
    expect_error(ERR_WB_CE, line, 0, 0, "read served from a WBQ entry with a CE word");
    expect_counts(1, 0, "read served from a WBQ entry with a CE word");
    expect_irq(0, "CE with only UE enabled");
    release_writebacks();
    reg_write(REG_IRQ_ENABLE, 32'h0);
    clear_errors();
    final_check(1);
  endtask

  // Deadlock case: the slave R channel stalls while fills of many trackers arrive, with the
  // second beat of one fill held back by memory.
  task stalled_r_round(input int round);
    cml_axi_txn group[$];
    cml_axi_txn t;
    line_addr_t first;
    line_addr_t line;
    int ar_base;
    longint start;
    longint released;
    int unsigned refused;
    u_mem.rd_latency = 5;
    u_mem.rd_jitter = 10;
    u_mem.r_alternate = 1;
    u_axi.r_ready_pct = 100;
    first = line_at(set_at(100 + round), 200);
    ar_base = u_mem.ar_log.size();
    refused = u_mem.r_refused;
    u_mem.r_hold_second[first] = 1;
    t = read_txn(first, 1, 1, BURST_WRAP, 8'h80);
    issue(t);
    group.push_back(t);
    start = cycle_count;
    while (fill_of(
        ar_base, first
    ) == null || fill_of(
        ar_base, first
    ).beat == 0) begin
      @(posedge clk);
      if (cycle_count - start > 2000) tb_fail("test setup: first fill beat never taken");
    end
    if (round == 2) u_axi.r_ready_pct = 10;
    else u_axi.r_stall = 1;

    // Misses on many trackers, same-ID chains, hits, and requests waiting on two of the misses
    for (int i = 0; i < 20; i++) begin
      line = line_at(set_at(110 + i), 200 + round);
      t = read_txn(
          line,
          i % 2,
          (i % 3 == 2) ? 0 : 1,
          (i % 2 == 1 && i % 3 != 2) ? BURST_WRAP : BURST_INCR,
          axi_id_t'(8'h81 + i % 6)
      );
      issue(t);
      group.push_back(t);
      if (i < 2) begin
        t = read_txn(line, 1 - i % 2, 0, BURST_INCR, axi_id_t'(8'h90 + i));
        issue(t);
        group.push_back(t);
        t = write_txn(line, i % 2, 0, BURST_INCR, axi_id_t'(8'h92 + i), STRB_RANDOM);
        issue(t);
        group.push_back(t);
      end
    end
    for (int i = 0; i < 4; i++) begin
      t = read_txn(line_at(set_at(140 + i), 0), 0, 1, BURST_INCR, axi_id_t'(8'h81 + i));
      issue(t);
      group.push_back(t);
    end

    // Round 0 lets the held beat go before the R channel, round 1 after it
    repeat (1500) @(posedge clk);
    if (round == 1) begin
      u_axi.r_stall = 0;
      repeat (500) @(posedge clk);
      u_mem.r_hold_second.delete(first);
    end else begin
      u_mem.r_hold_second.delete(first);
      repeat (500) @(posedge clk);
      u_axi.r_stall = 0;
    end
    u_axi.r_ready_pct = 100;
    released = cycle_count;
    wait_all(group);
    tb_note($sformatf(
            "stalled R round %0d: %0d requests done %0d cycles after the release, %0d fills, fill beats refused in %0d cycles",
            round,
            group.size(),
            cycle_count - released,
            u_mem.ar_log.size() - ar_base,
            u_mem.r_refused - refused
            ));
    drain();
  endtask

  task test_fwd_r_backpressure();
    traffic_t   cfg;
    line_addr_t warm_lines[$];
    quiet_knobs();

    // Random RREADY across bursts served from fills
    u_axi.r_ready_pct = 35;
    u_mem.rd_latency = 20;
    u_mem.rd_jitter = 30;
    u_mem.r_interleave = 1;
    cfg.requests = 600;
    cfg.write_pct = 10;
    cfg.unsupported_pct = 0;
    cfg.outstanding = 12;
    cfg.sets = 64;
    cfg.lines_per_set = 16;
    cfg.id_pool = 8;
    random_traffic(cfg);
    drain();

    for (int i = 0; i < 4; i++) warm_lines.push_back(line_at(set_at(140 + i), 0));
    warm(warm_lines);
    for (int round = 0; round < 3; round++) stalled_r_round(round);
    u_mem.r_alternate = 0;
    final_check(1);
  endtask

  // Fills of different trackers arriving beat by beat in alternation
  task test_fwd_fill_interleave();
    cml_axi_txn ta;
    cml_axi_txn tb;
    cml_mem_rd fa;
    cml_mem_rd fb;
    line_addr_t a;
    line_addr_t b;
    int ar_base;
    int interleaved;
    longint start;
    traffic_t cfg;
    quiet_knobs();
    bound_on = 1;
    u_mem.rd_latency = 10;
    u_mem.rd_jitter = 0;
    u_mem.r_interleave = 1;
    u_mem.r_alternate = 1;
    interleaved = 0;
    for (int round = 0; round < 8; round++) begin
      a = line_at(set_at(150 + 2 * round), 300);
      b = line_at(set_at(151 + 2 * round), 300);
      ta = read_txn(a, round % 2, 1, BURST_WRAP, axi_id_t'(8'hD0 + round));
      tb = read_txn(b, (round / 2) % 2, (round % 4 == 3) ? 0 : 1, BURST_INCR,
                    axi_id_t'(8'hE0 + round));
      if (tb.addr[5]) tb.len = 0;
      ar_base = u_mem.ar_log.size();

      // Both second beats wait until both first beats have been taken
      u_mem.r_hold_second[a] = 1;
      u_mem.r_hold_second[b] = 1;
      issue(ta);
      issue(tb);
      start = cycle_count;
      while (fill_of(
          ar_base, a
      ) == null || fill_of(
          ar_base, a
      ).beat == 0 || fill_of(
          ar_base, b
      ) == null || fill_of(
          ar_base, b
      ).beat == 0) begin
        @(posedge clk);
        if (cycle_count - start > 2000) tb_fail("test setup: first fill beats never taken");
      end
      u_mem.r_hold_second.delete(a);
      u_mem.r_hold_second.delete(b);
      wait_txn(ta);
      wait_txn(tb);
      settle();
      fa = fill_of(ar_base, a);
      fb = fill_of(ar_base, b);
      if (fa.t_first < fb.t_done && fb.t_first < fa.t_done) interleaved++;
      expect_from_fill(ta, fa, $sformatf("round %0d, first read", round));
      expect_from_fill(tb, fb, $sformatf("round %0d, second read", round));
      expect_line(ta, fa.data, fill_poison(fa), $sformatf("round %0d, first read", round));
      expect_line(tb, fb.data, fill_poison(fb), $sformatf("round %0d, second read", round));
    end
    if (interleaved != 8) begin
      tb_fail($sformatf("test setup: %0d of 8 fill pairs interleaved", interleaved));
    end

    // Random traffic, mostly misses, with poison and response errors on some lines
    bound_on = 0;
    u_mem.rd_jitter = 12;
    for (int i = 0; i < 12; i++) begin
      u_mem.inject_poison(line_at(set_at($urandom_range(63)), $urandom_range(11)),
                          line_poison_t'(1 << $urandom_range(7)));
      u_mem.rresp_error[line_at(set_at($urandom_range(63)), $urandom_range(11))] =
          2'($urandom_range(1, 3));
    end
    cfg.requests = 800;
    cfg.write_pct = 15;
    cfg.unsupported_pct = 0;
    cfg.outstanding = 24;
    cfg.sets = 64;
    cfg.lines_per_set = 12;
    cfg.id_pool = 16;
    random_traffic(cfg);
    u_mem.r_alternate = 0;
    final_check(1);
  endtask

  // ORDER WITHIN AN ID ACROSS THE TWO R SOURCES
  // Variant 0 has A a hit, 1 has A an unsupported read, 2 has B filled from a WBQ entry.
  task id_order_round(input int variant);
    int unsigned set;
    int unsigned b_set;
    line_addr_t b_line;
    cml_axi_txn z;
    cml_axi_txn a;
    cml_axi_txn b;
    cml_axi_txn c;
    cml_axi_txn group[$];
    int ar_base;
    longint start;
    string what;
    what = $sformatf("variant %0d", variant);
    set = set_at(70 + variant);
    b_set = set_at(80 + variant);
    b_line = line_at(b_set, 0);
    u_mem.rd_latency = 0;
    seq(read_txn(line_at(set, 0), 0, 1, BURST_INCR, rand_id()));
    seq(read_txn(line_at(set, 1), 0, 1, BURST_INCR, rand_id()));
    if (variant == 2) begin
      u_mem.aw_stall = 1;
      seq(write_txn(b_line, 0, 1, BURST_INCR, rand_id(), STRB_FULL));
      fill_set(b_set, 1, 15);
      seq(read_txn(line_at(b_set, 16), 0, 1, BURST_INCR, rand_id()));
      if (model.find_way(b_set, b_line) >= 0) tb_fail("test setup: B's line was not evicted");
    end

    // Z and A wait behind a stalled R channel, B follows A's AR handshake
    u_axi.r_stall = 1;
    z = read_txn(line_at(set, 0), 0, 1, BURST_INCR, 8'h07);
    a = read_txn(line_at(set, 1), 1, 1, BURST_WRAP, 8'h05);
    if (variant == 1) make_unsupported(a, 6);
    b = read_txn(b_line, 1, 1, BURST_WRAP, 8'h05);
    ar_base = u_mem.ar_log.size();
    issue_predicted(z);
    issue_predicted(a);
    wait_handshake(a);
    issue_predicted(b);
    group = '{z, a, b};

    // C, a hit of the same ID, once B's fill is in or after 100 cycles, whichever is first
    wait_handshake(b);
    start = cycle_count;
    while (cycle_count - start < ((variant == 2) ? 40 : 100) && (fill_of(
        ar_base, b_line
    ) == null || fill_of(
        ar_base, b_line
    ).beat < BEATS)) begin
      @(posedge clk);
    end
    tb_note($sformatf(
            "%s: B's fill %s while R was stalled",
            what,
            pick(
                fill_of(
                    ar_base, b_line
                ) != null && fill_of(
                    ar_base, b_line
                ).beat == BEATS,
                "arrived",
                "did not arrive"
            )
            ));
    repeat (4) @(posedge clk);
    c = read_txn(line_at(set, 0), 1, 0, BURST_INCR, 8'h05);
    issue_predicted(c);
    group.push_back(c);
    repeat (12) @(posedge clk);
    u_axi.r_stall = 0;
    wait_all(group);
    settle();
    u_mem.aw_stall = 0;
    drain();

    if (a.t_last >= b.t_first) begin
      tb_fail($sformatf(
              "%s: ID 05 read B started at %0d, before A ended at %0d", what, b.t_first, a.t_last));
    end
    if (b.t_last >= c.t_first) begin
      tb_fail($sformatf(
              "%s: ID 05 hit C started at %0d, before B ended at %0d", what, c.t_first, b.t_last));
    end
    if (variant == 2 && count_ars(ar_base, b_line) != 0) begin
      tb_fail({what, ": B fetched from memory, not the WBQ"});
    end
    expect_from_fill(b, fill_of(ar_base, b_line), what);
  endtask

  task test_fwd_id_order();
    traffic_t cfg;
    predictable();
    for (int variant = 0; variant < 3; variant++) id_order_round(variant);

    // Random reads of two IDs, hits and misses, with R backpressure
    model.seq_mode = 0;
    u_axi.r_ready_pct = 40;
    u_mem.rd_latency = 0;
    u_mem.rd_jitter = 40;
    cfg.requests = 600;
    cfg.write_pct = 5;
    cfg.unsupported_pct = 5;
    cfg.outstanding = 16;
    cfg.sets = 16;
    cfg.lines_per_set = 20;
    cfg.id_pool = 2;
    random_traffic(cfg);
    u_axi.r_ready_pct = 100;
    final_check(1);
  endtask

  // EARLY PLACES
  // Four misses hold their first fill beats with the second ones withheld by memory. Variant
  // 0 then brings a fifth fill while all four places hold bursts not yet committed to R, so
  // the fifth read is served from the array. Variant 1 completes the fourth fill under a
  // stalled R channel, so one place holds a committed burst. The fifth fill may then wait in
  // the two-beat fill buffer, and the read is served from its fill once a place frees, or
  // from the array. A sixth fill behind it must not be taken before the committed burst
  // starts to leave. Every line of the first five has one poisoned word, so the UE count
  // tells how many of the reads were served from the array.
  task early_places_round(input int variant);
    line_addr_t lines[4];
    line_addr_t fifth_line;
    line_addr_t sixth_line;
    cml_axi_txn reads[4];
    cml_axi_txn fifth;
    cml_axi_txn sixth;
    cml_axi_txn group[$];
    cml_mem_rd fill;
    cml_mem_rd sixth_fill;
    int ar_base;
    int held;
    int unsigned refused;
    int ce;
    int ue;
    longint start;
    string what;
    what = $sformatf("variant %0d", variant);
    u_mem.rd_latency = 5;
    u_mem.r_alternate = 1;
    held = (variant == 0) ? 4 : 3;
    ar_base = u_mem.ar_log.size();
    for (int k = 0; k < 4; k++) begin
      lines[k] = line_at(set_at(200 + 6 * variant + k), 0);
      if (k < held) u_mem.r_hold_second[lines[k]] = 1;
    end
    fifth_line = line_at(set_at(204 + 6 * variant), 0);
    sixth_line = line_at(set_at(205 + 6 * variant), 0);
    u_mem.inject_poison(fifth_line, 8'b0000_0001);
    foreach (lines[k]) u_mem.inject_poison(lines[k], 8'b0000_0001);
    clear_errors();
    if (variant == 1) u_axi.r_stall = 1;
    for (int k = 0; k < 4; k++) begin
      reads[k] = read_txn(lines[k], k % 2, 1, (k % 2 == 1) ? BURST_WRAP : BURST_INCR,
                          axi_id_t'(8'hA0 + k));
      issue_predicted(reads[k]);
      group.push_back(reads[k]);
    end
    start = cycle_count;
    for (int k = 0; k < 4; k++) begin
      while (fill_of(
          ar_base, lines[k]
      ) == null || fill_of(
          ar_base, lines[k]
      ).beat < ((k < held) ? 1 : BEATS)) begin
        @(posedge clk);
        if (cycle_count - start > 2000) begin
          tb_fail($sformatf("%s: fill of read %0d not taken", what, k));
        end
      end
    end

    // Fifth miss, and in variant 1 a sixth once the fifth fill is in the slice
    refused = u_mem.r_refused;
    fifth   = read_txn(fifth_line, 0, 1, BURST_INCR, axi_id_t'(8'hA4));
    issue_predicted(fifth);
    group.push_back(fifth);
    start = cycle_count;
    if (variant == 0) begin
      while (!fifth.done) begin
        @(posedge clk);
        if (cycle_count - start > 2000) begin
          tb_fail({what, ": fifth read not served while four places held uncommitted bursts"});
        end
      end
    end else begin
      while (fill_of(
          ar_base, fifth_line
      ) == null || fill_of(
          ar_base, fifth_line
      ).beat < BEATS) begin
        @(posedge clk);
        if (cycle_count - start > 150) break;
      end
      sixth = read_txn(sixth_line, 1, 1, BURST_WRAP, axi_id_t'(8'hA5));
      issue_predicted(sixth);
      group.push_back(sixth);
      while (cycle_count - start < 200) @(posedge clk);
      u_axi.r_stall = 0;
    end
    foreach (lines[k]) u_mem.r_hold_second.delete(lines[k]);
    wait_all(group);
    settle();

    // Checks
    fill = fill_of(ar_base, fifth_line);
    read_counts(ce, ue);
    tb_note($sformatf(
            "%s: fifth fill beats at %0d and %0d, fifth read from %0d to %0d, fourth read from %0d to %0d, fill beats refused in %0d cycles, UE %0d",
            what,
            fill.t_first,
            fill.t_done,
            fifth.t_first,
            fifth.t_last,
            reads[3].t_first,
            reads[3].t_last,
            u_mem.r_refused - refused,
            ue
            ));
    for (int k = 0; k < 4; k++) expect_from_fill(reads[k], fill_of(ar_base, lines[k]), what);
    expect_resp(fifth, RESP_SLVERR, RESP_OKAY, {what, ", fifth read"});
    if (variant == 0) begin
      expect_counts(0, 6, {what, ", five fill events and the data event of the fifth read"});
    end else begin
      sixth_fill = fill_of(ar_base, sixth_line);
      tb_note($sformatf(
              "%s: sixth fill beats at %0d and %0d, sixth read from %0d to %0d",
              what,
              sixth_fill.t_first,
              sixth_fill.t_done,
              sixth.t_first,
              sixth.t_last
              ));
      if (ue == 5) begin
        expect_from_fill(fifth, fill, what);
        if (fifth.t_first <= reads[3].t_last) begin
          tb_fail($sformatf(
                  "%s: fifth read, served from its fill, started at %0d, before the committed burst left at %0d",
                  what,
                  fifth.t_first,
                  reads[3].t_last
                  ));
        end
      end else begin
        expect_counts(0, 6, {what, ", five fill events, and the fifth read served from the array"});
      end
      if (sixth_fill.t_first <= reads[3].t_first) begin
        tb_fail($sformatf(
                "%s: sixth fill beat taken at %0d, with the fill buffer full and no place free before %0d",
                what,
                sixth_fill.t_first,
                reads[3].t_first
                ));
      end
    end
    u_mem.r_alternate = 0;
    drain();
  endtask

  // A WRAP fill queued on the master R channel behind the fill of a way whose old line still
  // has reads queued behind a stalled R channel
  task fenced_fill_round();
    int unsigned set;
    line_addr_t y_line;
    cml_axi_txn t;
    cml_axi_txn y;
    cml_axi_txn group[$];
    seq_prediction_t p;
    int ar_base;
    int unsigned refused;
    longint released;
    set = set_at(230);
    y_line = line_at(set_at(231), 0);
    u_mem.rd_latency = 0;
    fill_set(set, 0, 16);
    fill_set(set, 0, 16);
    u_axi.r_stall = 1;
    for (int j = 0; j < 3; j++) begin
      t = read_txn(line_at(set, 0), j % 2, 1, (j % 2 == 1) ? BURST_WRAP : BURST_INCR, rand_id());
      void'(model.seq_access(t));
      issue(t);
      group.push_back(t);
    end
    ar_base = u_mem.ar_log.size();
    refused = u_mem.r_refused;
    t = read_txn(line_at(set, 16), 1, 1, BURST_WRAP, rand_id());
    p = model.seq_access(t);
    if (p.victim_way != 0) tb_fail($sformatf("test setup: predicted victim way %0d", p.victim_way));
    issue(t);
    group.push_back(t);
    while (fill_of(ar_base, line_at(set, 16)) == null) @(posedge clk);
    repeat (4) @(posedge clk);
    y = read_txn(y_line, 1, 1, BURST_WRAP, rand_id());
    issue_predicted(y);
    group.push_back(y);
    repeat (150) @(posedge clk);
    u_axi.r_stall = 0;
    released = cycle_count;
    wait_all(group);
    settle();
    expect_from_fill(y, fill_of(ar_base, y_line), "WRAP fill behind a fenced fill");
    tb_note($sformatf(
            "fenced fill: fill beats refused in %0d cycles, Y done %0d cycles after the release",
            u_mem.r_refused - refused,
            y.t_last - released
            ));
  endtask

  task test_fwd_early_places();
    predictable();
    quiet_knobs();
    for (int variant = 0; variant < 2; variant++) early_places_round(variant);
    fenced_fill_round();
    clear_errors();
    final_check(1);
  endtask

  // Deep outstanding reads on lines with fill errors. A read served from the array logs one
  // data event per SLVERR beat, and one served from its fill logs none, so the UE count lies
  // between the fill error beats and that plus every SLVERR beat.
  task test_fwd_errors_deep();
    traffic_t cfg;
    int ce;
    int ue;
    int unsigned fills0;
    int unsigned slverr0;
    quiet_knobs();
    u_mem.rd_latency = 40;
    u_mem.rd_jitter = 30;
    u_mem.r_interleave = 1;
    u_mem.r_alternate = 1;
    for (int i = 0; i < 40; i++) begin
      u_mem.inject_poison(line_at(set_at($urandom_range(31)), $urandom_range(15)),
                          line_poison_t'(1 << $urandom_range(7)));
      u_mem.rresp_error[line_at(set_at($urandom_range(31)), $urandom_range(15))] =
          2'($urandom_range(1, 3));
    end
    fork
      watch_error_beats();
    join_none
    clear_errors();
    fills0 = fill_error_beats;
    slverr0 = slverr_beats;
    cfg.requests = 800;
    cfg.write_pct = 0;
    cfg.unsupported_pct = 0;
    cfg.outstanding = 24;
    cfg.sets = 32;
    cfg.lines_per_set = 16;
    cfg.id_pool = 24;
    random_traffic(cfg);
    drain();
    read_counts(ce, ue);
    tb_note($sformatf(
            "deep reads: %0d outstanding at most, %0d fill error beats, %0d SLVERR beats, CE %0d UE %0d",
            u_axi.max_outstanding,
            fill_error_beats - fills0,
            slverr_beats - slverr0,
            ce,
            ue
            ));
    if (u_axi.max_outstanding <= EARLY_SLOTS) begin
      tb_fail("test setup: never more than four reads open");
    end
    if (fill_error_beats == fills0) tb_fail("test setup: no fill error beat");
    if (ce != 0 || ue < int'(fill_error_beats - fills0) ||
        ue > int'(fill_error_beats - fills0 + slverr_beats - slverr0)) begin
      tb_fail($sformatf(
              "CE %0d UE %0d, expected CE 0 and UE from %0d to %0d",
              ce,
              ue,
              fill_error_beats - fills0,
              fill_error_beats - fills0 + slverr_beats - slverr0
              ));
    end
    clear_errors();
    final_check(1);
  endtask

  // PROTOCOL MODEL PROBES
  // Waits until memory has handed over the given number of beats of a line's fill
  task wait_fill_beats(input int from, input line_addr_t line, input int beats, input int limit,
                       input string what);
    longint start;
    start = cycle_count;
    while (fill_of(
        from, line
    ) == null || fill_of(
        from, line
    ).beat < beats) begin
      @(posedge clk);
      if (cycle_count - start > limit) begin
        tb_fail($sformatf(
                "%s: fill of line %010h not at beat %0d within %0d cycles", what, line, beats, limit
                ));
      end
    end
  endtask

  task wait_done(input cml_axi_txn t, input int limit, input string what);
    longint start;
    start = cycle_count;
    while (!t.done) begin
      @(posedge clk);
      if (cycle_count - start > limit) begin
        tb_fail($sformatf("%s: %s not complete within %0d cycles", what, t.describe(), limit));
      end
    end
  endtask

  // Three reads hold early places with their second fill beats withheld, and A takes the
  // fourth with a write attached to its tracker. Memory then returns A beat 0, B beat 0, A beat
  // 1 and B beat 1, and offers A's second beat only once B's first has been taken, as an
  // in-order memory would. A slice that waited for a free place before taking B's first beat
  // could never finish A, so B must be taken and served from the array. Round 1 puts one
  // poisoned word in B's first beat, so the UE count shows where B was served from.
  task refuse_interleaved_round(input int round);
    line_addr_t held_lines[3];
    line_addr_t a_line;
    line_addr_t b_line;
    cml_axi_txn held[3];
    cml_axi_txn a_read;
    cml_axi_txn a_write;
    cml_axi_txn b_read;
    cml_axi_txn check;
    cml_axi_txn group[$];
    cml_mem_rd fill_a;
    cml_mem_rd fill_b;
    int ar_base;
    string what;
    what = $sformatf("round %0d", round);
    u_mem.rd_latency = 5;
    u_mem.r_alternate = 0;
    ar_base = u_mem.ar_log.size();
    for (int k = 0; k < 3; k++) held_lines[k] = line_at(set_at(240 + 5 * round + k), 0);
    a_line = line_at(set_at(243 + 5 * round), 0);
    b_line = (round == 0) ? line_at(set_at(243 + 5 * round), 1) :
        line_at(set_at(244 + 5 * round), 0);
    foreach (held_lines[k]) u_mem.r_hold_second[held_lines[k]] = 1;
    u_mem.r_hold_second[a_line] = 1;
    u_mem.r_hold_second[b_line] = 1;
    if (round == 1) u_mem.inject_poison(b_line, 8'b0000_0001);
    clear_errors();

    // Three places held
    for (int k = 0; k < 3; k++) begin
      held[k] = read_txn(held_lines[k], k % 2, 1, (k % 2 == 1) ? BURST_WRAP : BURST_INCR,
                         axi_id_t'(8'hB0 + k));
      issue_predicted(held[k]);
      group.push_back(held[k]);
    end
    foreach (held_lines[k]) wait_fill_beats(ar_base, held_lines[k], 1, 2000, what);

    // A on ID 1 takes the fourth place, then a write attaches to its tracker
    a_read = read_txn(a_line, round, 1, (round == 1) ? BURST_WRAP : BURST_INCR, 8'h01);
    issue_predicted(a_read);
    wait_fill_beats(ar_base, a_line, 1, 2000, what);
    a_write = write_txn(a_line, 0, 1, BURST_INCR, 8'h21, (round == 0) ? STRB_RANDOM : STRB_FULL);
    issue_predicted(a_write);
    wait_done(a_write, 2000, {what, ", write attached to A"});
    if (fill_of(ar_base, a_line).beat != 1) tb_fail({what, ": test setup: A's fill moved on"});

    // B on ID 0, its first beat between A's two
    b_read = read_txn(b_line, 0, 1, BURST_INCR, 8'h00);
    issue_predicted(b_read);
    wait_fill_beats(ar_base, b_line, 1, 2000, {
                    what, ", B's first fill beat offered ahead of A's second beat"});
    u_mem.r_hold_second.delete(a_line);
    wait_fill_beats(ar_base, a_line, BEATS, 2000, what);
    u_mem.r_hold_second.delete(b_line);
    wait_fill_beats(ar_base, b_line, BEATS, 2000, what);

    // A and B finish while the three places still wait for their second beats
    wait_done(a_read, 2000, {what, ", three places held"});
    wait_done(b_read, 2000, {what, ", three places held"});
    foreach (held_lines[k]) u_mem.r_hold_second.delete(held_lines[k]);
    group.push_back(a_read);
    group.push_back(a_write);
    group.push_back(b_read);
    wait_all(group);
    settle();

    // Checks
    fill_a = fill_of(ar_base, a_line);
    fill_b = fill_of(ar_base, b_line);
    tb_note($sformatf(
            "%s: A fill beats at %0d and %0d, B fill beats at %0d and %0d, A read %0d to %0d, B read %0d to %0d",
            what,
            fill_a.t_first,
            fill_a.t_done,
            fill_b.t_first,
            fill_b.t_done,
            a_read.t_first,
            a_read.t_last,
            b_read.t_first,
            b_read.t_last
            ));
    if (!(fill_a.t_first < fill_b.t_first && fill_b.t_first < fill_a.t_done &&
          fill_a.t_done < fill_b.t_done)) begin
      tb_fail({what, ": test setup: fill beats not in the order A0, B0, A1, B1"});
    end
    for (int k = 0; k < 3; k++) expect_from_fill(held[k], fill_of(ar_base, held_lines[k]), what);
    expect_from_fill(a_read, fill_a, {what, ", A"});
    expect_line(a_read, fill_a.data, fill_poison(fill_a), {what, ", A"});
    if (round == 0) begin
      expect_counts(0, 0, {what, ", no error injected"});
    end else begin
      expect_resp(b_read, RESP_SLVERR, RESP_OKAY, {what, ", B"});
      expect_counts(0, 2, {what, ", B's fill event and its data event from the array"});
    end

    // The attached write is in the line for a later read
    check = read_txn(a_line, 0, 1, BURST_INCR, 8'h01);
    seq(check);
    clear_errors();
    drain();
  endtask

  task test_fwd_refuse_interleaved();
    predictable();
    quiet_knobs();
    bound_on = 0;
    for (int round = 0; round < 2; round++) refuse_interleaved_round(round);
    final_check(1);
  endtask

  // A hit on ID 0 issued after the first fill beat of an earlier miss on ID 0, while memory
  // holds the second beat. The hit must not overtake the burst served from the fill. The
  // slave R channel is watched directly, so the order check does not depend on how the BFM
  // matches beats to reads. Rounds 1 to 3 hold RREADY low in a window around B's commit, and
  // round 4 runs RREADY at 30%.
  axi_id_t order_watch_id;
  bit order_watch_on;
  longint order_burst_first[$];
  longint order_burst_last[$];
  int order_burst_beats[$];
  logic [AXI_DATA_W-1:0] order_burst_data[$][$];

  task watch_id_bursts();
    logic [AXI_DATA_W-1:0] beats[$];
    longint first;
    forever begin
      @(posedge clk);
      if (order_watch_on && s_rvalid && s_rready && s_rid == order_watch_id) begin
        if (beats.size() == 0) first = cycle_count;
        beats.push_back(s_rdata);
        if (s_rlast) begin
          order_burst_first.push_back(first);
          order_burst_last.push_back(cycle_count);
          order_burst_beats.push_back(beats.size());
          order_burst_data.push_back(beats);
          beats.delete();
        end
      end
    end
  endtask

  task hold_until_commit_round(input int round);
    line_addr_t a_line;
    line_addr_t b_line;
    cml_axi_txn a_first;
    cml_axi_txn b_read;
    cml_axi_txn a_hit;
    cml_mem_rd fill_a;
    cml_mem_rd fill_b;
    int ar_base;
    longint start;
    longint b_done;
    int since;
    string what;
    what = $sformatf("round %0d", round);
    a_line = line_at(set_at(100 + 2 * round), 0);
    b_line = line_at(set_at(101 + 2 * round), 0);
    u_mem.rd_latency = 5;
    u_axi.r_ready_pct = 100;
    u_axi.r_stall = 0;
    ar_base = u_mem.ar_log.size();

    // A on ID 1, a miss, completes
    a_first = read_txn(a_line, 0, 1, BURST_INCR, 8'h01);
    seq(a_first);
    fill_a = fill_of(ar_base, a_line);

    // B on ID 0 misses, and its second fill beat is held
    order_burst_first.delete();
    order_burst_last.delete();
    order_burst_beats.delete();
    order_burst_data.delete();
    order_watch_id = 8'h00;
    order_watch_on = 1;
    if (round == 4) u_axi.r_ready_pct = 30;
    u_mem.r_hold_second[b_line] = 1;
    b_read = read_txn(b_line, 0, 1, BURST_INCR, 8'h00);
    issue_predicted(b_read);
    wait_fill_beats(ar_base, b_line, 1, 2000, what);

    // A again on ID 0, now a hit, with room to overtake
    a_hit = read_txn(a_line, 1, 0, BURST_INCR, 8'h00);
    issue_predicted(a_hit);
    wait_handshake(a_hit);
    repeat (150) @(posedge clk);
    if (order_burst_first.size() != 0 || a_hit.done || b_read.done) begin
      tb_fail($sformatf(
              "%s: an ID 00 burst ended at %0d while B's second fill beat was held",
              what,
              order_burst_last.size() > 0 ? order_burst_last[0] : -1
              ));
    end
    if (round == 1) u_axi.r_stall = 1;

    // Release, with RREADY low in a window around the commit
    u_mem.r_hold_second.delete(b_line);
    start  = cycle_count;
    b_done = -1;
    while (!(a_hit.done && b_read.done)) begin
      @(posedge clk);
      if (b_done < 0 && fill_of(ar_base, b_line).beat == BEATS) b_done = cycle_count;
      since = (b_done < 0) ? -1 : int'(cycle_count - b_done);
      case (round)
        1: if (since >= 30) u_axi.r_stall = 0;
        2: u_axi.r_stall = (since >= 0 && since < 20);
        3: u_axi.r_stall = (since >= 3 && since < 23);
        default: ;
      endcase
      if (cycle_count - start > 2000) begin
        tb_fail({what, ": B and the hit on ID 00 not complete within 2000 cycles"});
      end
    end
    u_axi.r_stall = 0;
    u_axi.r_ready_pct = 100;
    wait_txn(a_hit);
    wait_txn(b_read);
    order_watch_on = 0;
    settle();

    // Order on ID 00: B's two beats, then the hit's one
    fill_b = fill_of(ar_base, b_line);
    tb_note($sformatf(
            "%s: B fill beats at %0d and %0d, ID 00 bursts seen %0d, B read %0d to %0d, hit %0d to %0d",
            what,
            fill_b.t_first,
            fill_b.t_done,
            order_burst_first.size(),
            b_read.t_first,
            b_read.t_last,
            a_hit.t_first,
            a_hit.t_last
            ));
    if (order_burst_first.size() != 2) begin
      tb_fail($sformatf("%s: %0d R bursts on ID 00, expected 2", what, order_burst_first.size()));
    end
    if (order_burst_beats[0] != 2 || order_burst_data[0][0] !== fill_b.data[0+:AXI_DATA_W] ||
        order_burst_data[0][1] !== fill_b.data[AXI_DATA_W+:AXI_DATA_W]) begin
      tb_fail($sformatf(
              "%s: first ID 00 burst (%0d beats, %0d to %0d) is not B's line",
              what,
              order_burst_beats[0],
              order_burst_first[0],
              order_burst_last[0]
              ));
    end
    if (order_burst_beats[1] != 1 ||
        order_burst_data[1][0] !== fill_a.data[AXI_DATA_W+:AXI_DATA_W]) begin
      tb_fail($sformatf(
              "%s: second ID 00 burst (%0d beats, %0d to %0d) is not the hit on A",
              what,
              order_burst_beats[1],
              order_burst_first[1],
              order_burst_last[1]
              ));
    end
    if (order_burst_last[0] >= order_burst_first[1]) begin
      tb_fail($sformatf(
              "%s: the hit on A started at %0d, before B ended at %0d",
              what,
              order_burst_first[1],
              order_burst_last[0]
              ));
    end
    expect_from_fill(b_read, fill_b, what);
    drain();
  endtask

  task test_fwd_id_hold_until_commit();
    predictable();
    quiet_knobs();
    fork
      watch_id_bursts();
    join_none
    for (int round = 0; round < 5; round++) hold_until_commit_round(round);
    final_check(1);
  endtask

  // Unsupported reads of a few IDs, many beats each, queued behind a stalled R channel
  task test_unsupported_r_stall();
    line_addr_t hot[$];
    cml_axi_txn group[$];
    cml_axi_txn t;
    int kinds[4] = '{5, 6, 7, 12};
    quiet_knobs();
    for (int i = 0; i < 8; i++) hot.push_back(line_at(set_at(i), 0));
    warm(hot);
    for (int round = 0; round < 2; round++) begin
      group.delete();
      u_axi.r_stall = 1;
      for (int i = 0; i < 64; i++) begin
        t = read_txn(hot[$urandom_range(7)], 0, 1, BURST_INCR,
                     axi_id_t'(8'h60 + $urandom_range(2)));
        if (i % 4 != 3) make_unsupported(t, kinds[$urandom_range(3)]);
        issue(t);
        group.push_back(t);
      end
      repeat (round == 0 ? 400 : 40) @(posedge clk);
      u_axi.r_stall = 0;
      if (round == 1) u_axi.r_ready_pct = 30;
      wait_all(group);
      u_axi.r_ready_pct = 100;
      tb_note($sformatf("round %0d: 64 reads done at %0d", round, cycle_count));
    end
    final_check(0);
  endtask

  // ISSUE RATE OF WRITE STREAMS AND WAIT-BUFFER READS
  // Limits from the pass rate of one request per two cycles (interface specification,
  // Performance targets) and, for partial writes, the two thirds of it that the
  // read-modify-write row of the README known issues allows. Full-line writes get 2.10 cycles
  // and wait-buffer reads 2.15, which leaves 5% and 7.5% above the pass rate for pauses that the
  // specification does not rule out. Partial writes get 3.00, with no margin.
  localparam real FULL_WRITE_LIMIT = 2.10;
  localparam real PARTIAL_WRITE_LIMIT = 3.00;
  localparam real WAIT_BUFFER_READ_LIMIT = 2.15;
  localparam int RATE_LINES = 64;

  // Caches lines in distinct random sets, one read at a time, and returns them with their sets
  task cache_rate_lines(output line_addr_t lines[$], output bit used_sets[int unsigned]);
    cml_axi_txn  t;
    int unsigned set;
    quiet_knobs();
    bound_on = 1;
    wait_init();
    reg_write(REG_SWEEP, 32'h0);
    lines.delete();
    used_sets.delete();
    while (lines.size() < RATE_LINES) begin
      set = $urandom_range(SETS - 1);
      if (used_sets.exists(set)) continue;
      used_sets[set] = 1;
      lines.push_back(line_at(set, $urandom_range(4095)));
    end
    foreach (lines[i]) begin
      t = read_txn(lines[i], 0, 1, BURST_INCR, rand_id());
      issue(t);
      wait_txn(t);
    end
    drain();
  endtask

  // Writes whole lines back to back to the cached lines and returns cycles per AW handshake
  task write_rate_stream(input line_addr_t lines[$], input bit partial, input int count,
                         output real cycles);
    cml_axi_txn stream[$];
    cml_axi_txn t;
    int ar_base;
    int unsigned aw_base;
    int aw_taken;
    int w_taken;
    int aw_low;
    int w_low;
    bit started;
    string what;
    what = partial ? "partial-write stream" : "full-line write stream";
    ar_base = u_mem.ar_log.size();
    aw_base = u_mem.aw_count;
    for (int i = 0; i < count; i++) begin
      t = write_txn(
          lines[$urandom_range(
              lines.size()-1
          )],
          0,
          1,
          BURST_INCR,
          rand_id(),
          partial ? STRB_RANDOM : STRB_FULL
      );
      // No beat may be all ones
      if (partial) begin
        foreach (t.wstrb[beat]) begin
          if (t.wstrb[beat] == '1) t.wstrb[beat][$urandom_range(STRB_W-1)] = 1'b0;
        end
      end
      issue(t);
      stream.push_back(t);
    end

    // Offer check
    aw_taken = 0;
    w_taken = 0;
    aw_low = 0;
    w_low = 0;
    started = 0;
    while (aw_taken < count || w_taken < BEATS * count) begin
      @(posedge clk);
      if (s_awvalid || s_wvalid) started = 1;
      if (started && aw_taken < count && !s_awvalid) aw_low++;
      if (started && w_taken < BEATS * count && !s_wvalid) w_low++;
      if (s_awvalid && s_awready) aw_taken++;
      if (s_wvalid && s_wready) w_taken++;
    end
    if (aw_low > 0 || w_low > 0) begin
      tb_fail(
          $sformatf(
          "test setup: %s had AWVALID low in %0d cycles and WVALID low in %0d", what, aw_low, w_low
          ));
    end
    wait_all(stream);
    drain();

    // Every write a hit
    if (u_mem.ar_log.size() != ar_base || u_mem.aw_count != aw_base) begin
      tb_fail($sformatf(
              "%s to cached lines: %0d fills and %0d write-backs on the master port",
              what,
              u_mem.ar_log.size() - ar_base,
              u_mem.aw_count - aw_base
              ));
    end

    // AW handshakes 20 to count - 20
    cycles = real'(stream[count-20].t_addr - stream[20].t_addr) / real'(count - 40);
    tb_note($sformatf(
            "%s: AW handshakes %0d and %0d at %0d and %0d, last B at %0d",
            what,
            20,
            count - 20,
            stream[20].t_addr,
            stream[count-20].t_addr,
            stream[count-1].t_last
            ));
  endtask

  task test_write_hit_stream_rate();
    line_addr_t lines[$];
    bit used_sets[int unsigned];
    real full;
    real partial;
    cache_rate_lines(lines, used_sets);
    u_axi.w_early = 1;
    write_rate_stream(lines, 0, 400, full);
    write_rate_stream(lines, 1, 400, partial);
    $display("figure write_hit_full_cycles_per_write %0.2f", full);
    $display("figure write_hit_partial_cycles_per_write %0.2f", partial);
    final_check(1);
    if (full > FULL_WRITE_LIMIT || partial > PARTIAL_WRITE_LIMIT) begin
      tb_fail($sformatf(
              "write hits at %0.2f cycles a write (full lines, limit %0.2f) and %0.2f (partial, limit %0.2f)",
              full,
              FULL_WRITE_LIMIT,
              partial,
              PARTIAL_WRITE_LIMIT
              ));
    end
  endtask

  // Hits of one ARID queued behind a miss of that ARID drain from the ID wait buffer
  task test_wait_buffer_read_rate();
    line_addr_t lines[$];
    line_addr_t shuffled[$];
    line_addr_t miss_line;
    bit used_sets[int unsigned];
    cml_axi_txn miss;
    cml_axi_txn hits[$];
    cml_axi_txn t;
    int unsigned set;
    int ar_base;
    longint gap;
    longint widest;
    longint narrowest;
    real spacing;
    cache_rate_lines(lines, used_sets);
    u_mem.rd_latency = 150;
    u_mem.rd_jitter  = 0;
    do set = $urandom_range(SETS - 1); while (used_sets.exists(set));
    miss_line = line_at(set, $urandom_range(4095));
    shuffled  = lines;
    shuffled.shuffle();

    // One miss, then 40 distinct hits, all on ARID 5
    ar_base = u_mem.ar_log.size();
    miss = read_txn(miss_line, 0, 1, BURST_INCR, 8'h05);
    issue(miss);
    for (int i = 0; i < 40; i++) begin
      t = read_txn(shuffled[i], 0, 1, BURST_INCR, 8'h05);
      issue(t);
      hits.push_back(t);
    end
    wait_txn(miss);
    wait_all(hits);
    drain();

    // Fills and order
    if (u_mem.ar_log.size() - ar_base != 1 || u_mem.ar_log[ar_base].line != miss_line) begin
      tb_fail($sformatf("%0d fills for one miss and 40 hits", u_mem.ar_log.size() - ar_base));
    end
    // The testbench gives each R beat to the oldest open read of its ID, and the 41 lines are
    // distinct, so a read out of AR order fails the model's data check.
    if (hits[0].t_first <= miss.t_last) begin
      tb_fail($sformatf(
              "first hit on ARID 05 started at %0d, before the miss ended at %0d",
              hits[0].t_first,
              miss.t_last
              ));
    end

    // Window from the 5th to the 37th hit
    widest = 0;
    narrowest = hits[5].t_first - hits[4].t_first;
    for (int i = 5; i <= 36; i++) begin
      gap = hits[i].t_first - hits[i-1].t_first;
      if (gap > widest) widest = gap;
      if (gap < narrowest) narrowest = gap;
    end
    spacing = real'(hits[36].t_first - hits[4].t_first) / 32.0;
    $display("figure wait_buffer_read_cycles_per_read %0.2f", spacing);
    tb_note($sformatf(
            "miss done at %0d, hits 5 to 37 first beats %0d to %0d, gaps %0d to %0d cycles",
            miss.t_last,
            hits[4].t_first,
            hits[36].t_first,
            narrowest,
            widest
            ));
    final_check(1);
    if (spacing > WAIT_BUFFER_READ_LIMIT) begin
      tb_fail($sformatf(
              "reads of one ARID behind a miss at %0.2f cycles a read, limit %0.2f",
              spacing,
              WAIT_BUFFER_READ_LIMIT
              ));
    end
  endtask

  // DISPATCH
  task run_test(input string name);
    case (name)
      "smoke": test_smoke();
      "rd_hit_latency": test_rd_hit_latency();
      "rd_hit_stream_busy": test_rd_hit_stream_busy();
      "same_id_hit_stream": test_same_id_hit_stream();
      "wrap_incr_alternate": test_wrap_incr_alternate();
      "unsupported_requests": test_unsupported_requests();
      "victim_fence_r_stall": test_victim_fence_r_stall();
      "wbq_forward": test_wbq_forward();
      "evict_refill_reevict": test_evict_refill_reevict();
      "wbq_pin_b_race": test_wbq_pin_b_race();
      "id_wait_buffer_full": test_id_wait_buffer_full();
      "miss_stream_bandwidth": test_miss_stream_bandwidth();
      "miss_stream_bandwidth_ids": test_miss_stream_bandwidth_ids();
      "eviction_heavy": test_eviction_heavy();
      "random_mix": test_random_mix(0);
      "random_backpressure": test_random_mix(1);
      "reset_mid_traffic": test_reset_mid_traffic();
      "reset_during_init": test_reset_during_init();
      "no_accept_in_reset_init": test_no_accept_in_reset_init();
      "apb_basic": test_apb_basic(0);
      "apb_registers": test_apb_basic(1);
      "reset_first_access": test_reset_first_access();
      "poison_roundtrip": test_poison_roundtrip();
      "burst_shapes": test_burst_shapes();
      "exclusive_and_attributes": test_exclusive_and_attributes();
      "per_id_order": test_per_id_order();
      "rd_wr_same_line": test_rd_wr_same_line();
      "write_order_same_line": test_write_order_same_line();
      "random_id_miss_mix": test_random_id_miss_mix();
      "mshr_merge": test_mshr_merge();
      "merge_full": test_merge_full();
      "set_full": test_set_full();
      "mshr_full": test_mshr_full();
      "fill_interleave": test_fill_interleave();
      "hit_on_victim": test_hit_on_victim();
      "srrip_victims": test_srrip_victims();
      "search_victim_rule": test_search_victim_rule();
      "hint_sideband": test_hint_sideband();
      "setway_ops": test_setway_ops();
      "setway_busy_until_b": test_setway_busy_until_b();
      "clean_all_basic": test_clean_all_basic();
      "clean_all_aw_stall": test_clean_all_aw_stall();
      "wbq_full_credit_hold": test_wbq_full_credit_hold();
      "clean_all_misses_in_flight": test_clean_all_misses_in_flight();
      "wb_bresp_error": test_wb_bresp_error();
      "random_maintenance": test_random_maintenance();
      "random_errors": test_random_errors();
      "search_bank_spread": test_search_bank_spread();
      "ecc_tag_errors": test_ecc_tag_errors();
      "ecc_data_errors": test_ecc_data_errors();
      "wb_single_bit_error": test_wb_single_bit_error();
      "fill_errors": test_fill_errors();
      "irq_status_enable": test_irq_status_enable();
      "reset_apb_mid_access": test_reset_apb_mid_access();
      "reset_hints_ignored": test_reset_hints_ignored();
      "sweep_register": test_sweep_register();
      "setway_clean_reserved": test_setway_clean_reserved();
      "setway_clean_reevict_order": test_setway_clean_reevict_order();
      "same_id_hit_behind_miss": test_same_id_hit_behind_miss();
      "write_attach_then_evict": test_write_attach_then_evict();
      "back_to_back_same_line_miss": test_back_to_back_same_line_miss();
      "long_pass_slot": test_long_pass_slot();
      "victim_ce_mid_traffic": test_victim_error_mid_traffic(0);
      "victim_ue_mid_traffic": test_victim_error_mid_traffic(1);
      "tag_error_mid_traffic": test_tag_error_mid_traffic();
      "fwd_wrap_beat1": test_fwd_wrap_beat1();
      "fwd_secondaries": test_fwd_secondaries();
      "fwd_from_wbq": test_fwd_from_wbq();
      "fwd_fill_errors": test_fwd_fill_errors();
      "fwd_r_backpressure": test_fwd_r_backpressure();
      "fwd_fill_interleave": test_fwd_fill_interleave();
      "fwd_id_order": test_fwd_id_order();
      "fwd_early_places": test_fwd_early_places();
      "fwd_errors_deep": test_fwd_errors_deep();
      "fwd_refuse_interleaved": test_fwd_refuse_interleaved();
      "fwd_id_hold_until_commit": test_fwd_id_hold_until_commit();
      "unsupported_r_stall": test_unsupported_r_stall();
      "write_hit_stream_rate": test_write_hit_stream_rate();
      "wait_buffer_read_rate": test_wait_buffer_read_rate();
      default: tb_fail($sformatf("unknown test %s", name));
    endcase
  endtask
endclass
