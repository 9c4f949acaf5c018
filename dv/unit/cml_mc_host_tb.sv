// Unit testbench of the host unit against AXI masters and a model of the queues and return path.
module cml_mc_host_tb;
  import cml_mc_pkg::*;

  localparam int unsigned SUBCH_ID = 1;
  localparam int unsigned WATCHDOG = 2000000;
  localparam int unsigned STALL_LIMIT = 5000;  // cycles without a transfer in a drain
  localparam int unsigned BEAT_W = MC_DATA_W;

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
    $display("FAIL cml_mc_host_tb: %s (cycle %0d)", reason, cycle);
    $fatal(1);
  endtask

  // DUT
  mc_cfg_t                      cfg;
  logic                         awvalid;
  logic                         awready;
  mc_id_t                       awid;
  logic        [MC_ADDR_W-1:0]  awaddr;
  logic        [ MC_LEN_W-1:0]  awlen;
  logic        [          2:0]  awsize;
  logic        [          1:0]  awburst;
  logic                         wvalid;
  logic                         wready;
  logic        [MC_DATA_W-1:0]  wdata;
  logic        [MC_STRB_W-1:0]  wstrb;
  logic                         wlast;
  beat_flags_t                  wuser;
  logic                         bvalid;
  logic                         bready;
  mc_id_t                       bid;
  logic        [          1:0]  bresp;
  logic                         arvalid;
  logic                         arready;
  mc_id_t                       arid;
  logic        [MC_ADDR_W-1:0]  araddr;
  logic        [ MC_LEN_W-1:0]  arlen;
  logic        [          2:0]  arsize;
  logic        [          1:0]  arburst;
  logic                         rvalid;
  logic                         rready;
  mc_id_t                       rid;
  logic        [MC_DATA_W-1:0]  rdata;
  logic        [          1:0]  rresp;
  logic                         rlast;
  beat_flags_t                  ruser;
  logic                         rd_push;
  rd_req_t                      rd_req;
  logic                         rd_fwd;
  wrq_idx_t                     rd_fwd_entry;
  logic                         host_space;
  logic                         host_space2;
  logic                         lookup_hit;
  wrq_idx_t                     lookup_entry;
  logic                         wr_valid;
  wr_req_t                      wr_req;
  logic                         wr_ready;
  logic                         ret_alloc_valid;
  ret_alloc_t                   ret_alloc;
  logic                         rd_beat_valid;
  rd_beat_t                     rd_beat;
  logic                         copy_valid;
  ret_write_t                   copy;
  logic                         copy_ready;
  logic                         ret_free;

  cml_mc_host #(
      .SUBCH_ID(SUBCH_ID)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_s_awvalid      (awvalid),
      .o_s_awready      (awready),
      .i_s_awid         (awid),
      .i_s_awaddr       (awaddr),
      .i_s_awlen        (awlen),
      .i_s_awsize       (awsize),
      .i_s_awburst      (awburst),
      .i_s_wvalid       (wvalid),
      .o_s_wready       (wready),
      .i_s_wdata        (wdata),
      .i_s_wstrb        (wstrb),
      .i_s_wlast        (wlast),
      .i_s_wuser        (wuser),
      .o_s_bvalid       (bvalid),
      .i_s_bready       (bready),
      .o_s_bid          (bid),
      .o_s_bresp        (bresp),
      .i_s_arvalid      (arvalid),
      .o_s_arready      (arready),
      .i_s_arid         (arid),
      .i_s_araddr       (araddr),
      .i_s_arlen        (arlen),
      .i_s_arsize       (arsize),
      .i_s_arburst      (arburst),
      .o_s_rvalid       (rvalid),
      .i_s_rready       (rready),
      .o_s_rid          (rid),
      .o_s_rdata        (rdata),
      .o_s_rresp        (rresp),
      .o_s_rlast        (rlast),
      .o_s_ruser        (ruser),
      .o_rd_push        (rd_push),
      .o_rd_req         (rd_req),
      .o_rd_fwd         (rd_fwd),
      .o_rd_fwd_entry   (rd_fwd_entry),
      .i_host_space     (host_space),
      .i_host_space2    (host_space2),
      .i_lookup_hit     (lookup_hit),
      .i_lookup_entry   (lookup_entry),
      .o_wr_valid       (wr_valid),
      .o_wr_req         (wr_req),
      .i_wr_ready       (wr_ready),
      .i_ret_alloc_valid(ret_alloc_valid),
      .i_ret_alloc      (ret_alloc),
      .i_rd_beat_valid  (rd_beat_valid),
      .i_rd_beat        (rd_beat),
      .i_copy_valid     (copy_valid),
      .i_copy           (copy),
      .o_copy_ready     (copy_ready),
      .o_ret_free       (ret_free)
  );

  // RANDOM HELPERS
  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] value;
    for (int i = 0; i < BEAT_W / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // ADDRESS MAP REFERENCE
  // Written from the map rule: bank-ID bit b is the parity of PA[39:6] under mask b, and the
  // line bits of PA[36:6] that are no mask's lowest set bit give the column and then the row.
  map_mask_t masks[MAP_BITS];
  int        bases[MAP_BITS];
  int        picks[MAP_PICKS];

  function automatic logic [MAP_BITS-1:0] ref_bank_id(input logic [MC_ADDR_W-1:0] pa);
    logic [MAP_BITS-1:0] id;
    for (int b = 0; b < MAP_BITS; b++) id[b] = ^(pa[6+:MAP_MASK_W] & masks[b]);
    return id;
  endfunction

  function automatic dram_addr_t ref_dram_addr(input logic [MC_ADDR_W-1:0] pa);
    dram_addr_t          addr;
    logic [MAP_BITS-1:0] id;
    id = ref_bank_id(pa);
    addr.bank = id[4:0];
    for (int j = 0; j < COL_W; j++) addr.col[j] = pa[6+picks[j]];
    for (int j = 0; j < ROW_W; j++) addr.row[j] = pa[6+picks[COL_W+j]];
    return addr;
  endfunction

  function automatic logic [1:0] ref_resp(input logic [MC_ADDR_W-1:0] pa, input int len,
                                          input int size, input int burst);
    logic [MAP_BITS-1:0] id;
    bit                  shape_ok;
    if (pa[45:37] != 0) return MC_RESP_SLVERR;
    id = ref_bank_id(pa);
    if (id[7:6] != cfg.channel || id[5] != SUBCH_ID) return MC_RESP_DECERR;
    shape_ok = 1'b0;
    if (size == 5 && burst == 1 && len == 0) shape_ok = 1'b1;
    if (size == 5 && burst == 1 && len == 1 && pa[5] == 1'b0) shape_ok = 1'b1;
    if (size == 5 && burst == 2 && len == 1 && pa[4:0] == 0) shape_ok = 1'b1;
    return shape_ok ? MC_RESP_OKAY : MC_RESP_SLVERR;
  endfunction

  // Line halves of the beats of a supported burst, from the beat-order table
  function automatic void beat_halves(input logic [MC_ADDR_W-1:0] pa, input int len,
                                      input int burst, output int first, output int second);
    second = -1;
    if (burst == 1 && len == 0) begin
      first = pa[5];
    end else if (burst == 1) begin
      first  = 0;
      second = 1;
    end else if (!pa[5]) begin
      first  = 0;
      second = 1;
    end else begin
      first  = 1;
      second = 0;
    end
  endfunction

  task automatic new_map(input bit reset_masks);
    map_mask_t base_set;
    base_set = '0;
    for (int n = 0; n < MAP_BITS; n++) begin
      if (reset_masks) begin
        masks[n] = map_mask_reset(n);
        bases[n] = 11 + n;
      end else begin
        int candidate;
        do candidate = $urandom_range(30, 0); while (base_set[candidate]);
        bases[n] = candidate;
      end
      base_set[bases[n]] = 1'b1;
    end
    if (!reset_masks) begin
      for (int n = 0; n < MAP_BITS; n++) begin
        map_mask_t extra;
        extra = map_mask_t'({$urandom, $urandom});
        for (int i = 0; i <= bases[n]; i++) extra[i] = 1'b0;
        masks[n] = (extra & ~base_set) | (map_mask_t'(1) << bases[n]);
      end
    end
    begin
      int count;
      count = 0;
      for (int i = 0; i < MAP_LINE_W; i++) begin
        if (!base_set[i]) begin
          picks[count] = i;
          count++;
        end
      end
    end
    for (int n = 0; n < MAP_BITS; n++) cfg.map_mask[n] = masks[n];
    for (int j = 0; j < MAP_PICKS; j++) cfg.map_pick[j] = MAP_PICK_W'(picks[j]);
    cfg.channel = CHANNEL_W'($urandom);
  endtask

  // Address of a request. A kind of 0 is in this subchannel, 1 in another channel or
  // subchannel, 2 has PA[45:37] set. Flipping a base bit flips only its own bank-ID bit.
  function automatic logic [MC_ADDR_W-1:0] random_addr(input int kind, input bit wrap_aligned,
                                                       input int beat);
    logic [MC_ADDR_W-1:0] pa;
    logic [ MAP_BITS-1:0] id;
    logic [ MAP_BITS-1:0] want;
    pa = {$urandom, $urandom};
    pa[45:37] = '0;
    if (wrap_aligned) pa[4:0] = '0;
    if (beat >= 0) pa[5] = 1'(beat);
    id = ref_bank_id(pa);
    want = id;
    want[7:6] = cfg.channel;
    want[5] = 1'(SUBCH_ID);
    if (kind == 1) begin
      int flip;
      flip = $urandom_range(7, 5);
      want[flip] = !want[flip];
    end
    for (int b = 5; b < 8; b++) if (want[b] != id[b]) pa[6+bases[b]] = !pa[6+bases[b]];
    if (kind == 2) pa[45:37] = 9'($urandom_range(511, 1));
    return pa;
  endfunction

  // REQUEST SHAPES
  typedef struct packed {
    logic [MC_ADDR_W-1:0] addr;
    int                   len;
    int                   size;
    int                   burst;
  } shape_t;

  int error_rate = 10;  // percent of requests that are not answered OKAY
  int long_rate = 2;  // percent of error bursts with 256 beats

  function automatic shape_t random_shape();
    shape_t shape;
    int     kind;
    int     place;
    bit     wrap_aligned;
    int     beat;
    shape.size   = 5;
    shape.burst  = 1;
    shape.len    = 1;
    wrap_aligned = 1'b0;
    beat         = 0;

    place = chance(error_rate) ? $urandom_range(2, 0) : 0;
    kind = chance(error_rate) ? $urandom_range(9, 3) : $urandom_range(2, 0);

    // The address is drawn once, after the other fields, because every inlined copy of
    // random_addr() adds a large block to the Verilator build.
    unique case (kind)
      0: begin
        shape.len = 0;
        beat      = -1;
      end
      1: beat = 0;
      2: begin
        shape.burst  = 2;
        wrap_aligned = 1'b1;
        beat         = -1;
      end
      3: shape.size = $urandom_range(4, 0);
      4: begin
        shape.burst  = chance(50) ? 0 : 3;
        wrap_aligned = 1'b1;
      end
      5: shape.len = chance(long_rate * 10) ? 255 : $urandom_range(15, 2);
      6: begin
        shape.burst  = 2;
        shape.len    = 0;
        wrap_aligned = 1'b1;
        beat         = -1;
      end
      7: begin
        shape.burst = 2;
        beat        = -1;
      end
      8: beat = 1;
      default: begin
        shape.size = $urandom_range(7, 6);
        shape.len  = 0;
        beat       = -1;
      end
    endcase
    shape.addr = random_addr(place, wrap_aligned, beat);
    if (kind == 7 && shape.addr[4:0] == 0) shape.addr[0] = 1'b1;
    return shape;
  endfunction

  // READ MODEL
  typedef enum int {
    LINE_DRAM,
    LINE_COPY,
    LINE_ERROR
  } line_kind_e;

  typedef struct {
    int                   seq;
    mc_id_t               id;
    shape_t               shape;
    logic [1:0]           resp;
    bit                   fwd;
    line_kind_e           kind;
    int                   slot;
    logic [1:0][BEAT_W-1:0] data;
    beat_flags_t [1:0]    poison;
    int                   beats_sent;
    int                   ar_cycle;
    int                   push_cycle;
    int                   beat_cycle[2];
    int                   r_cycle;
  } read_t;

  read_t ar_queue[$];  // to send on AR
  read_t ar_taken[$];  // accepted, not pushed
  read_t issue_pool[$];  // pushed, not issued
  read_t ring[$];  // issued, in R order
  read_t dram_queue[$];  // issued DRAM reads, in command order
  int    dram_ready[$];  // earliest cycle of each DRAM read's first beat
  int    lines_used = 0;
  int    ring_tail = 0;
  int    frees_due = 0;
  int    read_seq = 0;

  typedef struct {
    ret_write_t write;
    int         ready;  // first cycle the write queue could copy
  } copy_t;

  copy_t copy_pool[$];

  // WRITE MODEL
  typedef struct {
    int                      seq;
    mc_id_t                  id;
    shape_t                  shape;
    logic [1:0]              resp;
    logic [1:0][BEAT_W-1:0]  data;
    logic [1:0][MC_STRB_W-1:0] strb;
    beat_flags_t [1:0]       user;
  } write_t;

  write_t aw_queue[$];  // to send on AW
  write_t w_queue[$];  // to send on W
  write_t line_expected[$];  // OKAY writes, in AW order
  write_t b_expected[$];  // every write, in AW order
  int     w_beat = 0;  // next beat of the head of w_queue
  int     write_seq = 0;
  int     aw_accepted = 0;
  int     w_completed = 0;
  int     lines_accepted = 0;
  int     last_line_seq = -1;

  // RATES, PERCENT PER CYCLE
  int ar_rate = 50;
  int aw_rate = 50;
  int w_rate = 60;
  int rready_rate = 80;
  int bready_rate = 80;
  int queue_entries = RDQ_HOST_ENTRIES;  // host entries of the modelled read queue
  int queue_free = 0;  // free host entries in this cycle
  int wr_ready_rate = 70;
  int issue_rate = 60;
  int copy_rate = 60;
  int fwd_rate = 20;
  int other_beat_rate = 20;
  int latency_min = 4;
  int latency_max = 20;
  bit generate_reads = 1'b1;
  bit generate_writes = 1'b1;

  // HANDSHAKES SEEN IN THE LAST CYCLE
  bit arready_seen;
  bit awready_seen;
  bit wready_seen;
  bit copy_taken;

  // COUNTERS
  int r_beats = 0;
  int r_error_beats = 0;
  int lines_returned = 0;
  int writes_done = 0;
  int write_errors = 0;
  int early_w_beats = 0;
  int copies_refused = 0;
  int fwd_reads = 0;
  int ar_full = 0;  // AR offered with no free host entry
  int ar_one_free = 0;  // AR offered with one free entry and no read to push
  int ar_one_free_push = 0;  // AR offered with one free entry and a read to push
  int ar_two_free_push = 0;  // AR offered with two free entries and a read to push
  int ar_back_to_back = 0;  // AR handshakes in consecutive cycles
  int last_ar = -2;
  int first_r = -1;
  int last_r = -1;
  int r_window_beats = 0;

  // EXPECTED WHOLE-LINE WRITE
  function automatic wr_req_t expected_line(input write_t write);
    wr_req_t line;
    int      halves[2];
    line = '0;
    line.addr = ref_dram_addr(write.shape.addr);
    beat_halves(write.shape.addr, write.shape.len, write.shape.burst, halves[0], halves[1]);
    for (int k = 0; k < 2; k++) begin
      int half;
      half = halves[k];
      if (half < 0) continue;
      line.data[half*BEAT_W+:BEAT_W] = write.data[k];
      line.strb[half*MC_STRB_W+:MC_STRB_W] = write.strb[k];
      for (int w = 0; w < MC_WORDS_PER_BEAT; w++) begin
        line.poison[half*MC_WORDS_PER_BEAT+w] = write.user[k][w] && (write.strb[k][w*8+:8] != 0);
      end
    end
    return line;
  endfunction

  // Beat of a returned line at position k of its burst
  function automatic int line_half(input read_t read, input int k);
    int halves[2];
    beat_halves(read.shape.addr, read.shape.len, read.shape.burst, halves[0], halves[1]);
    return halves[k];
  endfunction

  // SAMPLE AND CHECK, ONCE A CYCLE BEFORE THE RISING EDGE
  task automatic sample();
    // AR, then the push of the read taken in the cycle before
    check_arready();
    checks_push();

    if (arvalid && arready) begin
      read_t read;
      read = ar_queue.pop_front();
      read.ar_cycle = cycle;
      ar_taken.push_back(read);
      if (last_ar == cycle - 1) ar_back_to_back++;
      last_ar = cycle;
    end

    if (rvalid && rready) check_r_beat();

    if (ret_free) begin
      if (frees_due == 0) fail("o_ret_free without a finished line");
      frees_due--;
      lines_used--;
    end

    if (copy_valid && copy_ready) begin
      void'(copy_pool.pop_front());
    end else if (copy_valid) begin
      copies_refused++;
    end

    // Writes
    if (awvalid && awready) begin
      void'(aw_queue.pop_front());
      aw_accepted++;
    end
    if (wvalid && wready) begin
      if (aw_accepted <= w_completed) early_w_beats++;
      if (wlast) begin
        void'(w_queue.pop_front());
        w_beat = 0;
        w_completed++;
      end else begin
        w_beat++;
      end
    end
    if (!cfg.normal_mode && rst_n) begin
      if (arready || awready) fail("AR or AW ready in init mode");
      if (wready && aw_accepted <= w_completed) fail("W ready in init mode with no AW open");
    end
    if (wr_valid && wr_ready) check_line();
    if (bvalid && bready) check_b();
  endtask

  // A read may be taken only if the queue keeps a free host entry for it after the push of
  // the read taken before, and then it must be.
  task automatic check_arready();
    int room;
    bit expected;
    room = queue_free - ar_taken.size();
    expected = cfg.normal_mode && room > 0;
    if (arready != expected) begin
      fail($sformatf("ARREADY %0d, expected %0d (%0d free host entries, %0d reads to push)",
                     arready, expected, queue_free, ar_taken.size()));
    end
    if (arvalid && cfg.normal_mode) begin
      if (queue_free == 0) ar_full++;
      if (queue_free == 1 && ar_taken.size() == 0) ar_one_free++;
      if (queue_free == 1 && ar_taken.size() == 1) ar_one_free_push++;
      if (queue_free == 2 && ar_taken.size() == 1) ar_two_free_push++;
    end
  endtask

  task automatic checks_push();
    bit expected;
    expected = ar_taken.size() > 0;
    if (rd_push != expected) begin
      fail($sformatf("o_rd_push %0d, expected %0d (%0d ARs waiting, %0d free host entries)",
                     rd_push, expected, ar_taken.size(), queue_free));
    end
    if (ar_taken.size() > 1) fail("a read waited past the cycle after its AR");
    if (rd_push && queue_free == 0) fail("push into a full read queue");
    if (rd_push) begin
      read_t       read;
      dram_addr_t  addr;
      read = ar_taken.pop_front();
      read.push_cycle = cycle;
      if (rd_req.id != read.id || rd_req.resp != read.resp || rd_req.len != MC_LEN_W'(read.shape.len))
      begin
        fail($sformatf("pushed read id %0h resp %0d len %0d, expected id %0h resp %0d len %0d",
                       rd_req.id, rd_req.resp, rd_req.len, read.id, read.resp, read.shape.len));
      end
      if (read.resp == MC_RESP_OKAY) begin
        int halves[2];
        addr = ref_dram_addr(read.shape.addr);
        if (rd_req.addr != addr) begin
          fail($sformatf("read PA %h mapped to %h, expected %h", read.shape.addr, rd_req.addr,
                         addr));
        end
        beat_halves(read.shape.addr, read.shape.len, read.shape.burst, halves[0], halves[1]);
        if (rd_req.burst.first_beat != 1'(halves[0]) ||
            rd_req.burst.two_beats != (halves[1] >= 0)) begin
          fail("pushed read has the wrong beat order");
        end
      end
      if (rd_fwd != (lookup_hit && read.resp == MC_RESP_OKAY)) fail("o_rd_fwd differs");
      if (rd_fwd && rd_fwd_entry != lookup_entry) fail("o_rd_fwd_entry differs");
      read.fwd = rd_fwd;
      issue_pool.push_back(read);
    end
  endtask

  task automatic check_r_beat();
    read_t       read;
    int          k;
    logic [BEAT_W-1:0] data;
    beat_flags_t user;
    logic [1:0]  resp;
    bit          last;
    if (ring.size() == 0) fail("R beat with no issued read");
    read = ring[0];
    k = read.beats_sent;
    if (read.kind == LINE_ERROR) begin
      data = '0;
      user = '0;
      resp = read.resp;
      last = k == read.shape.len;
      r_error_beats++;
    end else begin
      int half;
      half = line_half(read, k);
      data = read.data[half];
      user = read.poison[half];
      resp = MC_RESP_OKAY;
      last = (k == 1) || (line_half(read, 1) < 0);
    end
    if (rid != read.id || rresp != resp || rlast != last || rdata != data || ruser != user) begin
      fail($sformatf(
           "R beat %0d of read %0d: id %0h resp %0d last %0d user %h data %h, expected id %0h resp %0d last %0d user %h data %h",
           k, read.seq, rid, rresp, rlast, ruser, rdata[63:0], read.id, resp, last, user,
           data[63:0]));
    end
    if (k == 0) ring[0].r_cycle = cycle;
    ring[0].beats_sent++;
    r_beats++;
    if (first_r < 0) first_r = cycle;
    last_r = cycle;
    r_window_beats++;
    if (last) begin
      void'(ring.pop_front());
      frees_due++;
      lines_returned++;
    end
  endtask

  task automatic check_line();
    write_t  write;
    wr_req_t expected;
    if (line_expected.size() == 0) fail("whole-line write with none expected");
    write = line_expected.pop_front();
    expected = expected_line(write);
    if (wr_req != expected) begin
      fail($sformatf("write %0d: line differs (addr %h, expected %h; strb %h, expected %h)",
                     write.seq, wr_req.addr, expected.addr, wr_req.strb, expected.strb));
    end
    lines_accepted++;
    last_line_seq = write.seq;
  endtask

  task automatic check_b();
    write_t write;
    if (b_expected.size() == 0) fail("B with no write");
    write = b_expected.pop_front();
    if (bid != write.id || bresp != write.resp) begin
      fail($sformatf("B of write %0d: id %0h resp %0d, expected id %0h resp %0d", write.seq, bid,
                     bresp, write.id, write.resp));
    end
    if (write.resp == MC_RESP_OKAY && last_line_seq < write.seq) fail("B before its line");
    if (write.resp != MC_RESP_OKAY) write_errors++;
    writes_done++;
  endtask

  // DRIVE, ONCE A CYCLE AFTER THE RISING EDGE
  task automatic drive();
    drive_ar();
    drive_aw_w();
    rready     = chance(rready_rate);
    bready     = chance(bready_rate);
    lookup_hit = chance(fwd_rate);
    lookup_entry = wrq_idx_t'($urandom);
    wr_ready   = chance(wr_ready_rate);

    // Space as the queue holds it from the last edge, before this cycle's push and issue
    queue_free  = queue_entries - issue_pool.size();
    host_space  = queue_free >= 1;
    host_space2 = queue_free >= 2;
    drive_issue();
    drive_dram();
    drive_copy();
  endtask

  task automatic drive_ar();
    if (arvalid && !arready_seen) return;
    arvalid = 1'b0;
    if (generate_reads && ar_queue.size() < 4 && chance(ar_rate)) begin
      read_t read;
      read.seq = read_seq++;
      read.id = mc_id_t'($urandom_range(7, 0));
      read.shape = random_shape();
      read.resp = ref_resp(read.shape.addr, read.shape.len, read.shape.size, read.shape.burst);
      read.beats_sent = 0;
      ar_queue.push_back(read);
    end
    if (ar_queue.size() > 0 && chance(ar_rate + 20)) begin
      arvalid = 1'b1;
      arid    = ar_queue[0].id;
      araddr  = ar_queue[0].shape.addr;
      arlen   = MC_LEN_W'(ar_queue[0].shape.len);
      arsize  = 3'(ar_queue[0].shape.size);
      arburst = 2'(ar_queue[0].shape.burst);
    end
  endtask

  task automatic new_write();
    write_t write;
    write.seq   = write_seq++;
    write.id    = mc_id_t'($urandom_range(7, 0));
    write.shape = random_shape();
    write.resp  = ref_resp(write.shape.addr, write.shape.len, write.shape.size,
                           write.shape.burst);
    for (int k = 0; k < 2; k++) begin
      write.data[k] = random_beat();
      write.user[k] = chance(20) ? beat_flags_t'($urandom) : '0;
      if (chance(60)) write.strb[k] = '1;
      else if (chance(80)) write.strb[k] = {$urandom};
      else write.strb[k] = '0;
    end
    aw_queue.push_back(write);
    w_queue.push_back(write);
    b_expected.push_back(write);
    if (write.resp == MC_RESP_OKAY) line_expected.push_back(write);
  endtask

  task automatic drive_aw_w();
    if (generate_writes && w_queue.size() < 6 && chance((aw_rate + w_rate) / 4)) new_write();

    if (!(awvalid && !awready_seen)) begin
      awvalid = 1'b0;
      if (aw_queue.size() > 0 && chance(aw_rate)) begin
        awvalid = 1'b1;
        awid    = aw_queue[0].id;
        awaddr  = aw_queue[0].shape.addr;
        awlen   = MC_LEN_W'(aw_queue[0].shape.len);
        awsize  = 3'(aw_queue[0].shape.size);
        awburst = 2'(aw_queue[0].shape.burst);
      end
    end

    if (!(wvalid && !wready_seen)) begin
      wvalid = 1'b0;
      if (w_queue.size() > 0 && chance(w_rate)) begin
        write_t write;
        write  = w_queue[0];
        wvalid = 1'b1;
        wlast  = w_beat == write.shape.len;
        if (w_beat < 2) begin
          wdata = write.data[w_beat];
          wstrb = write.strb[w_beat];
          wuser = write.user[w_beat];
        end else begin
          wdata = random_beat();
          wstrb = {$urandom};
          wuser = beat_flags_t'($urandom);
        end
      end
    end
  endtask

  // Issue of pushed reads in a random order, one a cycle, within the return lines
  task automatic drive_issue();
    ret_alloc_valid = 1'b0;
    if (issue_pool.size() > 0 && lines_used < RET_LINES && chance(issue_rate)) begin
      int    pick;
      read_t read;
      pick = $urandom_range(issue_pool.size() - 1, 0);
      if (chance(50)) pick = 0;
      read = issue_pool[pick];
      issue_pool.delete(pick);
      read.slot = ring_tail;
      ring_tail = (ring_tail + 1) % RET_LINES;
      lines_used++;
      if (read.resp != MC_RESP_OKAY) read.kind = LINE_ERROR;
      else if (read.fwd) read.kind = LINE_COPY;
      else read.kind = LINE_DRAM;
      for (int h = 0; h < 2; h++) begin
        read.data[h]   = random_beat();
        read.poison[h] = chance(20) ? beat_flags_t'($urandom) : '0;
        read.beat_cycle[h] = -1;
      end
      ret_alloc_valid = 1'b1;
      ret_alloc = '{
          slot: ret_idx_t'(read.slot),
          id: read.id,
          burst: '0,
          resp: read.resp,
          len: MC_LEN_W'(read.shape.len),
          no_data: read.kind == LINE_ERROR
      };
      if (read.kind != LINE_ERROR) begin
        int halves[2];
        beat_halves(read.shape.addr, read.shape.len, read.shape.burst, halves[0], halves[1]);
        ret_alloc.burst.first_beat = 1'(halves[0]);
        ret_alloc.burst.two_beats  = halves[1] >= 0;
      end
      ring.push_back(read);
      if (read.kind == LINE_DRAM) begin
        dram_queue.push_back(read);
        dram_ready.push_back(cycle + $urandom_range(latency_max, latency_min));
      end else if (read.kind == LINE_COPY) begin
        fwd_reads++;
        for (int h = 0; h < 2; h++) begin
          copy_t entry;
          entry.write = '{
              slot: ret_idx_t'(read.slot),
              beat: 1'(h),
              data: read.data[h],
              poison: read.poison[h]
          };
          entry.ready = cycle + $urandom_range(6, 2);
          // The copy on the port stays at the front until it is taken
          copy_pool.insert($urandom_range(copy_pool.size(), (copy_valid && !copy_taken) ? 1 : 0),
                           entry);
        end
      end
    end
  endtask

  // DRAM data in command order, beat 0 then beat 1 in the next cycle
  bit dram_second = 1'b0;

  task automatic drive_dram();
    rd_beat_valid = 1'b0;
    rd_beat       = '0;
    if (dram_second) begin
      rd_beat_valid = 1'b1;
      rd_beat.tag   = '{kind: RD_HOST, index: WRQ_W'(dram_queue[0].slot)};
      rd_beat.beat  = 1'b1;
      rd_beat.data  = dram_queue[0].data[1];
      rd_beat.poison = dram_queue[0].poison[1];
      rd_beat.corrected = beat_flags_t'($urandom);
      note_beat(dram_queue[0].seq, 1);
      void'(dram_queue.pop_front());
      void'(dram_ready.pop_front());
      dram_second = 1'b0;
    end else if (dram_queue.size() > 0 && dram_ready[0] <= cycle) begin
      rd_beat_valid = 1'b1;
      rd_beat.tag   = '{kind: RD_HOST, index: WRQ_W'(dram_queue[0].slot)};
      rd_beat.beat  = 1'b0;
      rd_beat.data  = dram_queue[0].data[0];
      rd_beat.poison = dram_queue[0].poison[0];
      note_beat(dram_queue[0].seq, 0);
      dram_second = 1'b1;
    end else if (chance(other_beat_rate)) begin
      // Data of other read kinds passes by without touching the return buffer
      rd_beat_valid = 1'b1;
      rd_beat.tag   = '{kind: rd_kind_e'($urandom_range(2, 1)), index: WRQ_W'($urandom)};
      rd_beat.beat  = 1'($urandom);
      rd_beat.data  = random_beat();
      rd_beat.poison = beat_flags_t'($urandom);
    end
  endtask

  task automatic note_beat(input int seq, input int half);
    foreach (ring[i]) if (ring[i].seq == seq) ring[i].beat_cycle[half] = cycle;
  endtask

  // Copies of forwarded reads in a random order, held until taken
  task automatic drive_copy();
    if (copy_valid && !copy_taken) return;
    copy_valid = 1'b0;
    if (copy_pool.size() > 0 && copy_pool[0].ready <= cycle && chance(copy_rate)) begin
      copy_valid = 1'b1;
      copy       = copy_pool[0].write;
    end
  endtask

  // ONE CYCLE
  // Every step() samples at the next falling edge and drives just after the rising edge
  // that follows. The work runs in the two processes below, because Verilator inlines a task
  // at each of its call sites and sample() and drive() would be compiled dozens of times.
  int steps_asked = 0;
  int steps_sampled = 0;
  int steps_driven = 0;

  always @(negedge clk) begin
    if (steps_asked > steps_sampled) begin
      arready_seen = arready;
      awready_seen = awready;
      wready_seen  = wready;
      copy_taken   = copy_ready;
      if (rst_n) sample();
      steps_sampled++;
    end
  end

  always @(posedge clk) begin
    if (steps_sampled > steps_driven) begin
      #1;
      drive();
      steps_driven++;
    end
  end

  task automatic step();
    steps_asked++;
    wait (steps_driven == steps_asked);
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  function automatic bit idle();
    return ar_queue.size() == 0 && ar_taken.size() == 0 && issue_pool.size() == 0 &&
        ring.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0 &&
        b_expected.size() == 0 && line_expected.size() == 0 && frees_due == 0 &&
        copy_pool.size() == 0 && !arvalid && !awvalid && !wvalid && !copy_valid && !dram_second;
  endfunction

  task automatic drain(input string phase);
    int start;
    int progress;
    generate_reads  = 1'b0;
    generate_writes = 1'b0;
    start = cycle;
    progress = r_beats + writes_done + lines_accepted;
    while (!idle()) begin
      step();
      if (r_beats + writes_done + lines_accepted != progress) begin
        progress = r_beats + writes_done + lines_accepted;
        start = cycle;
      end
      if (cycle - start > STALL_LIMIT) begin
        if (ring.size() > 0) begin
          $display("head read %0d: kind %s, line %0d, len %0d, %0d beats sent, %0d copies waiting",
                   ring[0].seq, ring[0].kind.name(), ring[0].slot, ring[0].shape.len,
                   ring[0].beats_sent, copy_pool.size());
        end
        $display("host: issue line %0d beat %0d, R line %0d, free line %0d, valid %h, R queue %0d",
                 u_dut.issue_ptr_r, u_dut.issue_beat_r, u_dut.r_line_r, u_dut.free_ptr_r,
                 u_dut.line_valid_r, u_dut.r_count_r);
        $display("host: header len %0d no_data %0d, landing %0d, rvalid %0d rready %0d",
                 u_dut.issue_header.len, u_dut.issue_header.no_data, u_dut.landing_r, rvalid,
                 rready);
        fail($sformatf("%s: no drain (%0d AR, %0d pushed, %0d issued, %0d W, %0d B left)", phase,
                       ar_queue.size() + ar_taken.size(), issue_pool.size(), ring.size(),
                       w_queue.size(), b_expected.size()));
      end
    end
    run(4);
    if (lines_used != 0) fail($sformatf("%s: %0d return lines never freed", phase, lines_used));
    generate_reads  = 1'b1;
    generate_writes = 1'b1;
  endtask

  task automatic random_phase(input string name, input int cycles);
    run(cycles);
    drain(name);
    $display("%s: %0d reads, %0d R beats (%0d of errors), %0d writes (%0d errors), %0d W beats before their AW, %0d copies refused",
             name, lines_returned, r_beats, r_error_beats, writes_done, write_errors,
             early_w_beats, copies_refused);
  endtask

  // DIRECTED: IDLE LATENCY
  task automatic set_fast();
    ar_rate = 0;
    aw_rate = 0;
    w_rate = 0;
    rready_rate = 100;
    bready_rate = 100;
    queue_entries = RDQ_HOST_ENTRIES;
    wr_ready_rate = 100;
    issue_rate = 100;
    copy_rate = 100;
    fwd_rate = 0;
    other_beat_rate = 0;
    generate_reads = 1'b0;
    generate_writes = 1'b0;
  endtask

  task automatic idle_read(input int burst, input int beat, output int push_delay,
                           output int r_delay);
    read_t read;
    read.seq        = read_seq++;
    read.id         = mc_id_t'($urandom_range(7, 0));
    read.shape.size = 5;
    read.shape.burst = burst;
    read.shape.len  = 1;
    read.shape.addr = random_addr(0, burst == 2, beat);
    read.resp       = ref_resp(read.shape.addr, 1, 5, burst);
    read.beats_sent = 0;
    read.r_cycle    = -1;
    ar_queue.push_back(read);
    latency_min = 6;
    latency_max = 6;
    @(posedge clk);
    #1;
    arvalid = 1'b1;
    arid    = read.id;
    araddr  = read.shape.addr;
    arlen   = 1;
    arsize  = 5;
    arburst = 2'(burst);
    while (!(ring.size() > 0 && ring[0].seq == read.seq && ring[0].beats_sent > 0)) step();
    push_delay = ring[0].push_cycle - ring[0].ar_cycle;
    r_delay = ring[0].r_cycle - ring[0].beat_cycle[line_half(ring[0], 0)];
    drain("idle read");
  endtask

  task automatic test_idle();
    int push_delay;
    int r_delay;
    set_fast();
    idle_read(1, 0, push_delay, r_delay);
    $display("idle INCR read: AR to push %0d cycle, first beat from DRAM to R %0d cycle",
             push_delay, r_delay);
    if (push_delay != 1) fail("push not in the cycle after the AR");
    if (r_delay != 1) fail("first R beat not in the cycle after its DRAM beat");
    idle_read(2, 1, push_delay, r_delay);
    $display("idle WRAP read from beat 1: AR to push %0d cycle, beat 1 from DRAM to R %0d cycle",
             push_delay, r_delay);
    if (push_delay != 1 || r_delay != 1) fail("WRAP idle read too slow");
  endtask

  // DIRECTED: STREAMING READS
  // A missed figure fails the test at its end, after the random phases have run
  string figure_misses[$];

  task automatic stream(input string name, input int lines, input int wrap_percent);
    int start_r;
    set_fast();
    latency_min = 8;
    latency_max = 8;
    for (int i = 0; i < lines; i++) begin
      read_t read;
      bit    wrap;
      wrap = chance(wrap_percent);
      read.seq = read_seq++;
      read.id = mc_id_t'($urandom_range(7, 0));
      read.shape.size = 5;
      read.shape.len = 1;
      read.shape.burst = wrap ? 2 : 1;
      read.shape.addr = random_addr(0, wrap, wrap ? $urandom_range(1, 0) : 0);
      read.resp = MC_RESP_OKAY;
      read.beats_sent = 0;
      ar_queue.push_back(read);
    end
    ar_rate = 100;
    first_r = -1;
    r_window_beats = 0;
    drain(name);
    begin
      real busy;
      busy = 100.0 * r_window_beats / (last_r - first_r + 1);
      $display("%s: %0d lines, R busy %.1f%% from the first to the last beat", name, lines, busy);
      if (busy < 95.0) figure_misses.push_back($sformatf("%s: R busy %.1f%%", name, busy));
    end
  endtask

  // DIRECTED: WRITE THROUGHPUT
  task automatic write_stream();
    int start;
    int taken;
    set_fast();
    for (int i = 0; i < 200; i++) begin
      write_t write;
      write.seq = write_seq++;
      write.id = mc_id_t'($urandom_range(7, 0));
      write.shape = '{addr: random_addr(0, 1'b0, 0), len: 1, size: 5, burst: 1};
      write.resp = MC_RESP_OKAY;
      for (int k = 0; k < 2; k++) begin
        write.data[k] = random_beat();
        write.strb[k] = '1;
        write.user[k] = '0;
      end
      aw_queue.push_back(write);
      w_queue.push_back(write);
      b_expected.push_back(write);
      line_expected.push_back(write);
    end
    aw_rate = 100;
    w_rate = 100;
    start = cycle;
    taken = lines_accepted;
    while (lines_accepted - taken < 200) begin
      step();
      if (cycle - start > 2000) fail("write stream stalled");
    end
    $display("write stream: 200 lines in %0d cycles", cycle - start);
    if (cycle - start > 2 * 200 + 10) fail("write stream below one line every two cycles");
    drain("write stream");
  endtask

  // DIRECTED: READ QUEUE SPACE
  // With issue held, ARs are offered back to back into a read queue of four host entries. The
  // first four are taken in consecutive cycles, and none is taken while the queue is full.
  // Each single issue then lets exactly one more in.
  task automatic test_ar_space();
    int taken;
    set_fast();
    issue_rate = 0;
    queue_entries = 4;
    for (int i = 0; i < 12; i++) begin
      read_t read;
      read.seq = read_seq++;
      read.id = mc_id_t'($urandom_range(7, 0));
      read.shape = '{addr: random_addr(0, 1'b0, 0), len: 1, size: 5, burst: 1};
      read.resp = MC_RESP_OKAY;
      read.beats_sent = 0;
      ar_queue.push_back(read);
    end
    ar_rate = 100;
    taken = ar_back_to_back;
    run(24);
    if (ar_queue.size() != 8 || ar_back_to_back - taken != 3)
      fail($sformatf("read queue space: %0d ARs taken, %0d back to back, expected 4 and 3",
                     12 - ar_queue.size(), ar_back_to_back - taken));
    for (int n = 0; n < 4; n++) begin
      issue_rate = 100;
      step();
      issue_rate = 0;
      run(12);
      if (ar_queue.size() != 7 - n)
        fail($sformatf("read queue space: %0d ARs taken after %0d single issues", 12 -
                       ar_queue.size(), n + 1));
    end

    // Two issues in consecutive cycles let two more in, the second while the first is pushed
    issue_rate = 100;
    run(2);
    issue_rate = 0;
    run(12);
    if (ar_queue.size() != 2)
      fail($sformatf("read queue space: %0d ARs left after two issues, expected 2",
                     ar_queue.size()));
    issue_rate = 100;
    drain("read queue space");
    $display({
             "read queue space, cycles since the start of the run: ARs with the queue full %0d, ",
             "one free %0d (%0d with a push), two free with a push %0d"
             },
             ar_full, ar_one_free, ar_one_free_push, ar_two_free_push);
  endtask

  // DIRECTED: INIT MODE
  task automatic test_init_mode();
    cfg.normal_mode = 1'b0;
    run(300);
    cfg.normal_mode = 1'b1;
    drain("init mode");
  endtask

  // RESET IN TRAFFIC
  task automatic reset_in_traffic();
    run(400 + $urandom_range(200, 0));
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    ar_queue.delete();
    ar_taken.delete();
    issue_pool.delete();
    ring.delete();
    dram_queue.delete();
    dram_ready.delete();
    copy_pool.delete();
    aw_queue.delete();
    w_queue.delete();
    line_expected.delete();
    b_expected.delete();
    lines_used  = 0;
    ring_tail   = 0;
    frees_due   = 0;
    w_beat      = 0;
    aw_accepted = 0;
    w_completed = 0;
    last_line_seq = write_seq - 1;
    dram_second = 1'b0;
    idle_inputs();
    @(posedge clk);
    repeat (3) begin
      @(negedge clk);
      if (arready || awready || wready || rvalid || bvalid || wr_valid || rd_push ||
          copy_ready) begin
        fail("ready or valid in reset");
      end
    end
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    // Requests may come in the first cycle after reset
    drive();
  endtask

  task automatic idle_inputs();
    arvalid         = 1'b0;
    awvalid         = 1'b0;
    wvalid          = 1'b0;
    rready          = 1'b0;
    bready          = 1'b0;
    host_space      = 1'b0;
    host_space2     = 1'b0;
    queue_free      = 0;
    lookup_hit      = 1'b0;
    lookup_entry    = '0;
    wr_ready        = 1'b0;
    ret_alloc_valid = 1'b0;
    ret_alloc       = '0;
    rd_beat_valid   = 1'b0;
    rd_beat         = '0;
    copy_valid      = 1'b0;
    copy            = '0;
  endtask

  task automatic set_rates(input int ar, input int aw, input int w, input int r, input int b,
                           input int entries, input int wr, input int issue, input int copies,
                           input int fwd);
    ar_rate         = ar;
    aw_rate         = aw;
    w_rate          = w;
    rready_rate     = r;
    bready_rate     = b;
    queue_entries   = entries;
    wr_ready_rate   = wr;
    issue_rate      = issue;
    copy_rate       = copies;
    fwd_rate        = fwd;
    other_beat_rate = 20;
    latency_min     = 4;
    latency_max     = 20;
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    cfg.timing = TIMING_RESET;
    cfg.normal_mode = 1'b1;
    rst_n = 1'b0;
    idle_inputs();
    new_map(1'b1);
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    test_idle();
    stream("streaming INCR reads", 400, 0);
    stream("streaming WRAP and INCR reads", 400, 50);
    write_stream();
    test_ar_space();

    set_rates(50, 50, 60, 80, 80, RDQ_HOST_ENTRIES, 70, 60, 60, 20);
    random_phase("random, reset masks", 8000);
    new_map(1'b0);
    set_rates(50, 50, 60, 80, 80, 3, 70, 30, 60, 20);
    random_phase("random, random masks", 8000);
    set_rates(70, 40, 90, 30, 30, 2, 30, 70, 30, 40);
    error_rate = 30;
    random_phase("random, backpressure and errors", 8000);
    set_rates(60, 10, 90, 90, 90, 1, 90, 40, 20, 50);
    random_phase("random, W ahead of AW", 8000);
    set_rates(80, 60, 60, 100, 100, RDQ_HOST_ENTRIES, 100, 100, 100, 10);
    error_rate = 10;
    random_phase("random, no backpressure", 8000);
    set_rates(50, 50, 60, 60, 60, 4, 60, 60, 60, 20);
    test_init_mode();
    new_map(1'b0);
    reset_in_traffic();
    random_phase("random, after reset", 6000);
    reset_in_traffic();
    random_phase("random, after a second reset", 4000);

    foreach (figure_misses[i]) $display("figure missed: %s", figure_misses[i]);
    if (figure_misses.size() > 0) fail("a streaming figure was missed");
    if (early_w_beats == 0) fail("no W beat came before its AW");
    if (fwd_reads == 0 || r_error_beats == 0 || write_errors == 0) fail("a path was not exercised");
    $display({
             "AR offered: %0d cycles with the queue full, %0d with one free entry, %0d with one ",
             "free entry and a push, %0d with two free entries and a push, %0d back to back"
             },
             ar_full, ar_one_free, ar_one_free_push, ar_two_free_push, ar_back_to_back);
    if (ar_full < 10 || ar_one_free < 10 || ar_one_free_push < 10 || ar_two_free_push < 10 ||
        ar_back_to_back < 10) begin
      fail("an ARREADY case was not exercised");
    end
    $display("PASS cml_mc_host_tb");
    $finish;
  end

endmodule
