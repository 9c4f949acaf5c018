// Register block test against a cycle model of the registers and a pass and WBQ model.
module cml_csr_tb;
  import cml_pkg::*;

  localparam int unsigned WATCHDOG = 600_000;
  localparam int unsigned STEPS = SETS * WAYS;
  localparam int unsigned DROP_LIMIT = 4;  // cycles for BUSY to fall after the last B it waits for
  localparam int unsigned LOG_LIMIT = 20;

  // REGISTER OFFSETS
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_SWEEP = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_SETWAY_CTRL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_SETWAY_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_CLEANALL_CTRL = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_CLEANALL_STATUS = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_INFO = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_LINE_LO = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_LINE_HI = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_COUNT = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_HASH_LO = 12'h040;  // + 8 x n
  localparam logic [APB_ADDR_W-1:0] REG_HASH_HI = 12'h044;

  localparam logic [31:0] ID_VALUE = {16'h4C4C, 4'd1, 4'd0, 3'd0, 5'(SET_W)};
  localparam int unsigned IRQ_CE = 0;
  localparam int unsigned IRQ_UE = 1;
  localparam int unsigned IRQ_CLEANALL = 2;
  localparam int unsigned IRQ_SETWAY = 3;

  // DUT
  logic                            clk;
  logic                            rst_n;
  logic                            init_done;
  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic          [ APB_ADDR_W-1:0] paddr;
  logic          [ APB_DATA_W-1:0] pwdata;
  logic          [ APB_DATA_W-1:0] prdata;
  logic                            pready;
  logic                            pslverr;
  logic                            search_disable;
  hash_mask_t    [     BANK_W-1:0] hash_mask;
  logic          [    SWEEP_W-1:0] sweep_interval;
  logic                            maint_valid;
  maint_req_t                      maint;
  logic                            maint_accept;
  logic                            maint_done_valid;
  maint_result_t                   maint_result;
  logic          [WBQ_ENTRIES-1:0] wbq_occupied;
  logic                            b_done_valid;
  wbq_idx_t                        b_done_idx;
  logic                            b_done_err;
  err_event_t    [ERR_SOURCES-1:0] err;
  logic                            irq;

  cml_csr u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_init_done       (init_done),
      .i_psel            (psel),
      .i_penable         (penable),
      .i_pwrite          (pwrite),
      .i_paddr           (paddr),
      .i_pwdata          (pwdata),
      .o_prdata          (prdata),
      .o_pready          (pready),
      .o_pslverr         (pslverr),
      .o_search_disable  (search_disable),
      .o_hash_mask       (hash_mask),
      .o_sweep_interval  (sweep_interval),
      .o_maint_valid     (maint_valid),
      .o_maint           (maint),
      .i_maint_accept    (maint_accept),
      .i_maint_done_valid(maint_done_valid),
      .i_maint_result    (maint_result),
      .i_wbq_occupied    (wbq_occupied),
      .i_wbq_b_done_valid(b_done_valid),
      .i_wbq_b_done_idx  (b_done_idx),
      .i_wbq_b_done_err  (b_done_err),
      .i_err             (err),
      .o_irq             (irq)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Everything is driven at the falling edge. The pass and WBQ model drives at +1, and the
  // register model checks and steps at +2, before the rising edge at +5.

  // RANDOM NUMBERS AND ERRORS
  int unsigned seed;
  int unsigned rng_state;
  int unsigned errors;
  string       first_error;
  int          cycle;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return (limit == 0) ? 0 : rand32() % limit;
  endfunction

  function automatic bit chance(int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  function automatic void fail(string what);
    if (errors == 0) first_error = what;
    errors++;
    if (errors <= LOG_LIMIT) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  // COVERAGE
  int unsigned cover_multi_event;
  int unsigned cover_event_on_log_clear;
  int unsigned cover_event_on_count_clear;
  int unsigned cover_saturated;
  int unsigned cover_set_and_clear;
  int unsigned cover_retry;
  int unsigned cover_optional_entry;
  int unsigned cover_fail_required;
  int unsigned cover_fail_ignored;
  int unsigned cover_fail_own;
  int unsigned cover_go_while_busy;
  int unsigned cover_slverr;
  int unsigned cover_pready_wait;

  // PASS AND WBQ MODEL

  typedef struct {
    int unsigned index;  // {set, way}
    int          due;
  } step_t;

  // knobs
  int unsigned accept_percent;
  int unsigned reserve_percent;
  int unsigned traffic_percent;
  int unsigned b_err_percent;
  int unsigned b_delay_max;
  int unsigned event_percent;
  bit aw_stall;
  bit force_reserved;  // every result is a retry
  bit block_reserve;  // some runs of eight steps meet reserved ways
  int error_step;  // the write-back of this step gets an error response

  step_t pending[$];
  int unsigned pending_done_index;  // step of the result driven this cycle
  int last_due;
  int reserved_until[int unsigned];
  bit dirty[STEPS];
  logic [WBQ_ENTRIES-1:0] wbq_busy;
  logic [WBQ_ENTRIES-1:0] wbq_busy_nxt;
  int b_cycle[WBQ_ENTRIES];
  bit b_err[WBQ_ENTRIES];
  bit own[WBQ_ENTRIES];  // written back by a maintenance step
  bit pulse_own;
  logic pulse_nxt;
  wbq_idx_t pulse_idx_nxt;
  logic pulse_err_nxt;
  maint_req_t offer_before;
  logic offer_valid_before;

  // A directed event set, driven in the access cycle of the next APB access
  logic access_arm;
  err_event_t [ERR_SOURCES-1:0] access_events;
  // A directed event set for the next cycle, from the test itself
  logic next_arm;
  err_event_t [ERR_SOURCES-1:0] next_events;

  function automatic err_event_t random_event();
    err_event_t event_value;
    event_value.valid = 1'b1;
    event_value.kind  = err_kind_e'(1 + rand_below(9));
    event_value.line  = line_addr_t'({rand32(), rand32()});
    event_value.way   = way_t'(rand_below(WAYS));
    return event_value;
  endfunction

  function automatic int unsigned free_entries();
    int unsigned count = 0;
    for (int e = 0; e < WBQ_ENTRIES; e++) if (!wbq_busy[e]) count++;
    return count;
  endfunction

  function automatic int lowest_free();
    for (int e = 0; e < WBQ_ENTRIES; e++) if (!wbq_busy[e]) return e;
    return -1;
  endfunction

  task automatic env_reset();
    pending.delete();
    reserved_until.delete();
    last_due           = 0;
    offer_valid_before = 1'b0;
    wbq_busy           = '0;
    wbq_busy_nxt       = '0;
    pulse_nxt          = 1'b0;
    for (int e = 0; e < WBQ_ENTRIES; e++) begin
      b_cycle[e] = 0;
      b_err[e]   = 1'b0;
      own[e]     = 1'b0;
    end
  endtask

  task automatic env_drive();
    int    alloc;
    int    handshake;
    int    done_index;
    step_t step;

    wbq_busy     = wbq_busy_nxt;
    wbq_occupied = wbq_busy;
    b_done_valid = pulse_nxt;
    b_done_idx   = pulse_idx_nxt;
    b_done_err   = pulse_err_nxt;
    pulse_own    = pulse_nxt && own[pulse_idx_nxt];
    if (pulse_nxt) own[pulse_idx_nxt] = 1'b0;
    pulse_nxt        = 1'b0;
    maint_accept     = 1'b0;
    maint_done_valid = 1'b0;
    maint_result     = '0;

    // events of the cycle
    for (int s = 0; s < ERR_SOURCES; s++) begin
      err[s] = random_event();
      err[s].valid = chance(event_percent);
    end
    if (next_arm) begin
      err      = next_events;
      next_arm = 1'b0;
    end
    if (access_arm && psel && penable) begin
      err        = access_events;
      access_arm = 1'b0;
    end

    if (!rst_n) begin
      env_reset();
      wbq_occupied = '0;
      b_done_valid = 1'b0;
      return;
    end

    // The step offer must hold until it is taken.
    if (offer_valid_before && !maint_valid) fail("step offer withdrawn before its accept");
    if (offer_valid_before && maint_valid && maint != offer_before)
      fail("step offer changed before its accept");

    // RESULT AT W, in pass order
    alloc = -1;
    done_index = -1;
    if (pending.size() > 0 && pending[0].due == cycle) begin
      step = pending.pop_front();
      done_index = int'(step.index);
      maint_done_valid = 1'b1;
      if (force_reserved || reserved_until.exists(
              step.index
          ) && reserved_until[step.index] > cycle) begin
        maint_result.retry = 1'b1;
      end else if (dirty[step.index]) begin
        maint_result.wrote_back = 1'b1;
        dirty[step.index] = 1'b0;
        alloc = lowest_free();
        if (alloc < 0) fail("test bench: no WBQ entry for a maintenance write-back");
      end
    end

    // ACCEPT AT I
    // A pass needs a free WBQ entry for itself and for every pass still in flight.
    if (maint_valid && chance(
            accept_percent
        ) && pending.size() < 2 && free_entries() > pending.size() + (alloc >= 0 ? 1 : 0)) begin
      maint_accept = 1'b1;
      step.index = int'({maint.set, maint.way});
      step.due = cycle + 3 + rand_below(3);
      if (step.due <= last_due) step.due = last_due + 1;
      last_due = step.due;
      pending.push_back(step);
      if (chance(reserve_percent)) begin
        if (!reserved_until.exists(step.index) || reserved_until[step.index] <= cycle)
          reserved_until[step.index] = cycle + 8 + rand_below(60);
      end
      // Misses in flight reserve several ways of one set at once.
      if (block_reserve && step.index % 512 == 100 && !reserved_until.exists(step.index)) begin
        for (int unsigned i = step.index; i < step.index + 8; i++)
        reserved_until[i] = cycle + 100 + rand_below(200);
      end
    end
    offer_valid_before = maint_valid && !maint_accept;
    offer_before       = maint;

    // ORDINARY WRITE-BACKS, one allocation per cycle
    if (alloc < 0 && chance(traffic_percent) && free_entries() > pending.size() + 1)
      alloc = lowest_free();

    // B HANDSHAKE, reported one cycle later
    handshake = -1;
    if (!aw_stall) begin
      for (int e = 0; e < WBQ_ENTRIES; e++) begin
        if (handshake < 0 && wbq_busy[e] && b_cycle[e] <= cycle) handshake = e;
      end
    end

    wbq_busy_nxt = wbq_busy;
    if (handshake >= 0) begin
      wbq_busy_nxt[handshake] = 1'b0;
      pulse_nxt               = 1'b1;
      pulse_idx_nxt           = wbq_idx_t'(handshake);
      pulse_err_nxt           = b_err[handshake];
    end
    if (alloc >= 0) begin
      own[alloc] = maint_result.wrote_back;
      wbq_busy_nxt[alloc] = 1'b1;
      b_cycle[alloc] = cycle + 2 + rand_below(b_delay_max);
      b_err[alloc] = chance(b_err_percent) || maint_result.wrote_back && done_index == error_step;
    end
  endtask

  // OPERATION TRACKER

  typedef enum {
    OP_IDLE,
    OP_RUN
  } op_phase_e;

  op_phase_e op_phase;
  bit op_cleanall;
  maint_req_t op_req;
  int op_final;  // cycle of the result that ended the steps, -1 before
  logic [WBQ_ENTRIES-1:0] op_required;
  logic [WBQ_ENTRIES-1:0] op_optional;
  logic [WBQ_ENTRIES-1:0] op_seen;
  bit op_required_err;
  bit op_optional_err;
  bit op_own_err;
  int op_last_b;
  int unsigned walk_next;
  bit walk_retry[STEPS];
  bit walk_completed[STEPS];
  int unsigned walk_count;

  // BUSY may read 0 once every recorded entry has reported its B.
  function automatic bit op_may_drop();
    if (op_phase == OP_IDLE) return 1'b1;
    if (op_final < 0 || cycle <= op_final) return 1'b0;
    return (op_required & ~op_seen) == '0;
  endfunction

  function automatic bit op_must_drop();
    if (op_final < 0 || cycle <= op_final + 2) return 1'b0;
    if (((op_required | op_optional) & ~op_seen) != '0) return 1'b0;
    return cycle > ((op_last_b > op_final + 2) ? op_last_b : op_final + 2) + DROP_LIMIT;
  endfunction

  task automatic op_start(input bit cleanall, input maint_req_t request);
    op_phase        = OP_RUN;
    op_cleanall     = cleanall;
    op_req          = request;
    op_final        = -1;
    op_required     = '0;
    op_optional     = '0;
    op_seen         = '0;
    op_required_err = 1'b0;
    op_optional_err = 1'b0;
    op_own_err      = 1'b0;
    op_last_b       = 0;
    walk_next       = 0;
    walk_count      = 0;
    for (int i = 0; i < STEPS; i++) begin
      walk_retry[i]     = 1'b0;
      walk_completed[i] = 1'b0;
    end
  endtask

  // Steps and results, seen in the cycle they are driven
  task automatic op_watch();
    int unsigned index;

    if (maint_valid && (op_phase == OP_IDLE || op_final >= 0))
      fail("step offered while no operation needs one");

    if (maint_accept) begin
      index = int'({maint.set, maint.way});
      if (!op_cleanall) begin
        if (maint != op_req) fail($sformatf("set/way step %p, expected %p", maint, op_req));
      end else if (maint.invalidate) begin
        fail("clean-all step with invalidate");
      end else if (index == walk_next) begin
        walk_next++;
      end else if (walk_retry[index]) begin
        walk_retry[index] = 1'b0;
      end else begin
        fail($sformatf("clean-all step %0d offered out of order (next %0d)", index, walk_next));
      end
    end

    if (maint_done_valid && op_phase == OP_RUN) begin
      index = pending_done_index;
      if (maint_result.retry) begin
        cover_retry++;
        if (op_cleanall) walk_retry[index] = 1'b1;
      end else if (!op_cleanall) begin
        if (op_final >= 0) fail("second result for a set/way operation");
        op_final = cycle;
      end else begin
        if (walk_completed[index]) fail($sformatf("clean-all step %0d done twice", index));
        walk_completed[index] = 1'b1;
        walk_count++;
        if (walk_count == STEPS) op_final = cycle;
      end
    end

    // The write-back of a step of the operation fails it, recorded or not.
    if (op_phase == OP_RUN && b_done_valid && b_done_err && pulse_own) op_own_err = 1'b1;

    // RECORDED ENTRIES
    if (op_phase == OP_RUN && op_final >= 0) begin
      if (b_done_valid && (op_required[b_done_idx] || op_optional[b_done_idx]) &&
          !op_seen[b_done_idx]) begin
        op_seen[b_done_idx] = 1'b1;
        op_last_b = cycle;
        if (b_done_err && op_required[b_done_idx]) op_required_err = 1'b1;
        if (b_done_err && op_optional[b_done_idx]) op_optional_err = 1'b1;
      end
      if (cycle == op_final + 1) op_required = wbq_occupied;
      if (cycle == op_final + 2) begin
        op_optional = wbq_occupied & ~op_required;
        if (op_optional != '0) cover_optional_entry++;
      end
    end
  endtask

  // REGISTER MODEL

  logic                     m_search_disable;
  logic       [SWEEP_W-1:0] m_sweep;
  hash_mask_t [ BANK_W-1:0] m_hash;
  logic       [        3:0] m_irq_status;
  logic       [        3:0] m_irq_known;
  logic       [        3:0] m_irq_enable;
  logic                     m_irq;
  logic                     m_irq_sure;
  logic                     m_log_valid;
  logic                     m_log_overflow;
  err_kind_e                m_log_kind;
  way_t                     m_log_way;
  line_addr_t               m_log_line;
  logic       [       15:0] m_ce;
  logic       [       15:0] m_ue;
  logic       [  SET_W-1:0] m_sw_set;
  way_t                     m_sw_way;
  logic                     m_sw_inv;
  logic                     m_sw_fail;
  logic                     m_sw_fail_sure;
  logic                     m_ca_fail;
  logic                     m_ca_fail_sure;
  logic                     m_ca_done;
  logic                     m_ca_done_sure;

  function automatic bit is_correctable(input err_kind_e kind);
    return kind == ERR_TAG_CE || kind == ERR_DATA_CE || kind == ERR_WB_CE;
  endfunction

  function automatic bit mapped(input logic [APB_ADDR_W-1:0] address);
    logic [APB_ADDR_W-1:0] word = {address[APB_ADDR_W-1:2], 2'b00};
    if (word <= 12'h008 || (word >= 12'h010 && word <= 12'h024)) return 1'b1;
    return word >= 12'h030 && word <= 12'h07C;
  endfunction

  task automatic model_reset();
    m_search_disable = 1'b0;
    m_sweep          = SWEEP_W'(SWEEP_RESET);
    for (int n = 0; n < BANK_W; n++) begin
      m_hash[n] = '0;
      m_hash[n][11+n] = 1'b1;
      m_hash[n][19+n] = 1'b1;
    end
    m_irq_status   = '0;
    m_irq_known    = '1;
    m_irq_enable   = '0;
    m_irq          = 1'b0;
    m_irq_sure     = 1'b1;
    m_log_valid    = 1'b0;
    m_log_overflow = 1'b0;
    m_log_kind     = ERR_NONE;
    m_log_way      = '0;
    m_log_line     = '0;
    m_ce           = '0;
    m_ue           = '0;
    m_sw_set       = '0;
    m_sw_way       = '0;
    m_sw_inv       = 1'b0;
    m_sw_fail      = 1'b0;
    m_sw_fail_sure = 1'b1;
    m_ca_fail      = 1'b0;
    m_ca_fail_sure = 1'b1;
    m_ca_done      = 1'b0;
    m_ca_done_sure = 1'b1;
    op_phase       = OP_IDLE;
    op_final       = -1;
  endtask

  // Read value and the bits of it that the model is sure of
  task automatic model_read(input logic [APB_ADDR_W-1:0] address, output logic [31:0] value,
                            output logic [31:0] sure);
    logic [APB_ADDR_W-1:0] word = {address[APB_ADDR_W-1:2], 2'b00};
    bit sw_running = op_phase == OP_RUN && !op_cleanall;
    bit ca_running = op_phase == OP_RUN && op_cleanall;
    value = '0;
    sure  = '1;
    case (word)
      REG_ID:          value = ID_VALUE;
      REG_CTRL:        value[0] = m_search_disable;
      REG_SWEEP:       value[SWEEP_W-1:0] = m_sweep;
      REG_SETWAY_CTRL: begin
        value[SET_W-1:0] = m_sw_set;
        value[19:16]     = m_sw_way;
        value[24]        = m_sw_inv;
      end
      REG_SETWAY_STATUS: begin
        value[0] = sw_running;
        sure[0]  = !(sw_running && op_may_drop());
        value[1] = m_sw_fail;
        sure[1]  = m_sw_fail_sure && !sw_running;
      end
      REG_CLEANALL_STATUS: begin
        value[0] = ca_running;
        sure[0]  = !(ca_running && op_may_drop());
        value[1] = m_ca_done;
        sure[1]  = m_ca_done_sure && !(ca_running && op_may_drop());
        value[2] = m_ca_fail;
        sure[2]  = m_ca_fail_sure && !ca_running;
      end
      REG_IRQ_STATUS: begin
        value[3:0] = m_irq_status;
        sure[3:0]  = m_irq_known;
      end
      REG_IRQ_ENABLE:  value[3:0] = m_irq_enable;
      REG_ERR_INFO: begin
        value[0]    = m_log_valid;
        value[1]    = m_log_overflow;
        value[7:4]  = m_log_kind;
        value[11:8] = m_log_way;
      end
      REG_ERR_LINE_LO: value = m_log_line[31:0];
      REG_ERR_LINE_HI: value[7:0] = m_log_line[LINE_W-1:32];
      REG_ERR_COUNT:   value = {m_ue, m_ce};
      default: begin
        if (word >= 12'h040 && word <= 12'h07C) begin
          if (word[2]) value[MASK_W-33:0] = m_hash[word[5:3]][MASK_W-1:32];
          else value = m_hash[word[5:3]][31:0];
        end
      end
    endcase
  endtask

  // One cycle: check the outputs against the model, then take the edge.
  task automatic model_step();
    logic                         access;
    logic                         write;
    logic        [APB_ADDR_W-1:0] word;
    logic        [          31:0] expect_value;
    logic        [          31:0] expect_sure;
    logic                         clear_log;
    logic                         clear_count;
    int unsigned                  ce_events;
    int unsigned                  ue_events;
    int                           first;
    logic        [           3:0] status_next;
    logic        [           3:0] known_next;
    logic        [          16:0] sum;
    bit                           end_seen;

    // REGISTERED OUTPUTS
    if (pready !== init_done) fail($sformatf("PREADY %b with init done %b", pready, init_done));
    if (search_disable !== m_search_disable) fail("o_search_disable differs from CTRL");
    if (sweep_interval !== m_sweep) fail("o_sweep_interval differs from SWEEP");
    if (hash_mask !== m_hash) fail("o_hash_mask differs from the mask registers");
    if (m_irq_sure && irq !== m_irq) fail($sformatf("o_irq %b, expected %b", irq, m_irq));
    if (!rst_n) begin
      model_reset();
      return;
    end

    op_watch();

    // APB ACCESS
    end_seen = 1'b0;
    access = psel && penable && pready;
    write = access && pwrite;
    word = {paddr[APB_ADDR_W-1:2], 2'b00};
    if (psel && penable && !pready) cover_pready_wait++;
    if (access) begin
      if (pslverr !== !mapped(paddr))
        fail($sformatf("PSLVERR %b for offset 0x%03h", pslverr, paddr));
      if (!mapped(paddr)) cover_slverr++;
      if (!pwrite) begin
        model_read(paddr, expect_value, expect_sure);
        if (!mapped(paddr)) expect_value = '0;
        if (((prdata ^ expect_value) & expect_sure) != '0)
          fail($sformatf(
               "read 0x%03h gave 0x%08h, expected 0x%08h (mask 0x%08h)",
               paddr,
               prdata,
               expect_value,
               expect_sure
               ));
        // A read that shows the end of an operation makes its results certain.
        if (word == REG_SETWAY_STATUS && op_phase == OP_RUN && !op_cleanall && !prdata[0])
          end_seen = op_check_end(prdata[1]);
        if (word == REG_CLEANALL_STATUS && op_phase == OP_RUN && op_cleanall && !prdata[0])
          end_seen = op_check_end(prdata[2]);
      end
    end

    // ERROR EVENTS
    ce_events = 0;
    ue_events = 0;
    first     = -1;
    for (int s = ERR_SOURCES - 1; s >= 0; s--) begin
      if (err[s].valid && err[s].kind != ERR_NONE) begin
        first = s;
        if (is_correctable(err[s].kind)) ce_events++;
        else ue_events++;
      end
    end
    if (ce_events + ue_events > 1) cover_multi_event++;

    clear_log   = write && word == REG_ERR_INFO && pwdata[0];
    clear_count = write && word == REG_ERR_COUNT;
    if (clear_log && first >= 0) cover_event_on_log_clear++;
    if (clear_count && first >= 0) cover_event_on_count_clear++;

    // IRQ, registered from the state before this edge
    m_irq       = |(m_irq_status & m_irq_enable & m_irq_known);
    m_irq_sure  = (m_irq_enable & ~m_irq_known) == '0 || m_irq;

    // REGISTER WRITES
    status_next = m_irq_status;
    known_next  = m_irq_known;
    if (write) begin
      case (word)
        REG_CTRL: m_search_disable = pwdata[0];
        REG_SWEEP: m_sweep = pwdata[SWEEP_W-1:0];
        REG_IRQ_ENABLE: m_irq_enable = pwdata[3:0];
        REG_IRQ_STATUS: begin
          status_next = m_irq_status & ~pwdata[3:0];
          known_next  = m_irq_known | pwdata[3:0];
        end
        REG_SETWAY_CTRL: begin
          if (op_phase == OP_RUN) begin
            cover_go_while_busy++;
          end else begin
            m_sw_set = pwdata[SET_W-1:0];
            m_sw_way = pwdata[19:16];
            m_sw_inv = pwdata[24];
            if (pwdata[31]) begin
              op_start(1'b0,
                       '{invalidate: pwdata[24], set: pwdata[SET_W-1:0], way: pwdata[19:16]});
              m_sw_fail      = 1'b0;
              m_sw_fail_sure = 1'b1;
            end
          end
        end
        REG_CLEANALL_CTRL: begin
          if (op_phase == OP_RUN) begin
            if (pwdata[0]) cover_go_while_busy++;
          end else if (pwdata[0]) begin
            op_start(1'b1, '0);
            m_ca_done      = 1'b0;
            m_ca_done_sure = 1'b1;
            m_ca_fail      = 1'b0;
            m_ca_fail_sure = 1'b1;
          end
        end
        default: begin
          if (word >= 12'h040 && word <= 12'h07C) begin
            if (word[2]) m_hash[word[5:3]][MASK_W-1:32] = pwdata[MASK_W-33:0];
            else m_hash[word[5:3]][31:0] = pwdata;
          end
        end
      endcase
    end

    // ERROR LOG AND COUNTS
    if (clear_log) begin
      m_log_valid    = 1'b0;
      m_log_overflow = 1'b0;
      m_log_kind     = ERR_NONE;
      m_log_way      = '0;
      m_log_line     = '0;
    end
    if (first >= 0) begin
      if (!m_log_valid) begin
        m_log_valid    = 1'b1;
        m_log_overflow = ce_events + ue_events > 1;
        m_log_kind     = err[first].kind;
        m_log_way      = err[first].way;
        m_log_line     = err[first].line;
      end else begin
        m_log_overflow = 1'b1;
      end
    end
    sum  = (clear_count ? 17'd0 : {1'b0, m_ce}) + 17'(ce_events);
    m_ce = sum[16] ? 16'hFFFF : sum[15:0];
    sum  = (clear_count ? 17'd0 : {1'b0, m_ue}) + 17'(ue_events);
    m_ue = sum[16] ? 16'hFFFF : sum[15:0];
    if (m_ce == 16'hFFFF || m_ue == 16'hFFFF) cover_saturated++;

    if (ce_events > 0) begin
      if (write && word == REG_IRQ_STATUS && pwdata[IRQ_CE]) cover_set_and_clear++;
      status_next[IRQ_CE] = 1'b1;
      known_next[IRQ_CE]  = 1'b1;
    end
    if (ue_events > 0) begin
      status_next[IRQ_UE] = 1'b1;
      known_next[IRQ_UE]  = 1'b1;
    end

    // END OF AN OPERATION
    if (op_phase == OP_RUN && op_may_drop()) begin
      known_next[op_cleanall?IRQ_CLEANALL : IRQ_SETWAY] = 1'b0;
      if (op_cleanall) m_ca_done_sure = 1'b0;
    end
    // The end is certain once a read saw it, or once the drop limit has passed. A read after
    // that limit that still sees BUSY fails against the model.
    if (op_phase == OP_RUN && (end_seen || op_must_drop())) begin
      op_finish();
      status_next[op_cleanall?IRQ_CLEANALL : IRQ_SETWAY] = 1'b1;
      known_next[op_cleanall?IRQ_CLEANALL : IRQ_SETWAY]  = 1'b1;
    end
    m_irq_status = status_next;
    m_irq_known  = known_next;
  endtask

  // The operation ended. FAIL must match the recorded entries and its own write-backs.
  function automatic bit op_check_end(input logic fail_bit);
    if (!op_may_drop()) begin
      fail("BUSY fell before every recorded write-back had its B");
      return 1'b0;
    end
    if (op_optional_err && !op_expected_fail()) begin
      cover_fail_ignored++;
    end else if (fail_bit !== op_expected_fail()) begin
      fail($sformatf("FAIL %b, expected %b", fail_bit, op_expected_fail()));
    end
    if (op_required_err) cover_fail_required++;
    if (op_own_err && !op_required_err) cover_fail_own++;
    return 1'b1;
  endfunction

  // FAIL covers the recorded entries and every write-back of the operation's own steps.
  function automatic bit op_expected_fail();
    return op_required_err || op_own_err;
  endfunction

  task automatic op_finish();
    if (op_cleanall) begin
      m_ca_fail      = op_expected_fail();
      m_ca_fail_sure = !(op_optional_err && !op_expected_fail());
      m_ca_done      = 1'b1;
      m_ca_done_sure = 1'b1;
    end else begin
      m_sw_fail      = op_expected_fail();
      m_sw_fail_sure = !(op_optional_err && !op_expected_fail());
    end
    op_phase = OP_IDLE;
  endtask

  // PER-CYCLE PROCESS
  always @(negedge clk) begin
    cycle++;
    #1;
    if (rst_n && pending.size() > 0 && pending[0].due == cycle) begin
      pending_done_index = pending[0].index;
    end
    env_drive();
    #1;
    model_step();
  end

  // APB TASKS

  task automatic apb_access(input bit is_write, input logic [APB_ADDR_W-1:0] address,
                            input logic [31:0] data, output logic [31:0] read_data,
                            output logic error);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = is_write;
    paddr   = address;
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    forever begin
      #3;
      if (pready) break;
      @(negedge clk);
    end
    read_data = prdata;
    error     = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'(rand32());
    pwdata  = rand32();
  endtask

  task automatic reg_write(input logic [APB_ADDR_W-1:0] address, input logic [31:0] data);
    logic [31:0] unused_data;
    logic        unused_error;
    apb_access(1'b1, address, data, unused_data, unused_error);
  endtask

  task automatic reg_read(input logic [APB_ADDR_W-1:0] address, output logic [31:0] data);
    logic unused_error;
    apb_access(1'b0, address, '0, data, unused_error);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic read_all();
    logic [31:0] data;
    for (int unsigned offset = 0; offset < 12'h080; offset += 4) reg_read(12'(offset), data);
  endtask

  task automatic do_reset(input int unsigned init_cycles);
    @(negedge clk);
    rst_n     = 1'b0;
    init_done = 1'b0;
    idle(2 + rand_below(3));
    rst_n = 1'b1;
    idle(init_cycles);
    init_done = 1'b1;
  endtask

  // Polls a status register until BUSY reads 0, within a limit of cycles.
  task automatic wait_not_busy(input logic [APB_ADDR_W-1:0] address, input int unsigned limit);
    logic [31:0] data;
    int          start = cycle;
    do begin
      reg_read(address, data);
      if (cycle - start > limit) begin
        fail($sformatf("BUSY of 0x%03h still set after %0d cycles", address, limit));
        return;
      end
    end while (data[0]);
    if (op_phase != OP_IDLE) fail("BUSY read 0 while the operation had not ended");
  endtask

  // TESTS

  task automatic set_knobs_quiet();
    accept_percent  = 60;
    reserve_percent = 0;
    traffic_percent = 0;
    b_err_percent   = 0;
    b_delay_max     = 20;
    event_percent   = 0;
    aw_stall        = 1'b0;
    force_reserved  = 1'b0;
    block_reserve   = 1'b0;
    error_step      = -1;
  endtask

  // PREADY waits for the initialization, and the access then completes at once.
  task automatic test_reset_and_init();
    logic [31:0] data;
    logic        error;
    do_reset(0);
    init_done = 1'b0;
    fork
      apb_access(1'b0, REG_ID, '0, data, error);
      begin
        idle(6);
        init_done = 1'b1;
      end
    join
    if (data !== ID_VALUE) fail("ID read across the end of the initialization");
    read_all();
  endtask

  task automatic test_unmapped();
    logic [          31:0] data;
    logic                  error;
    logic [APB_ADDR_W-1:0] holes [] = '{12'h00C, 12'h028, 12'h02C, 12'h080, 12'h084, 12'hFFC};
    foreach (holes[i]) begin
      apb_access(1'b1, holes[i], rand32(), data, error);
      apb_access(1'b0, holes[i], '0, data, error);
    end
    repeat (40) begin
      apb_access(chance(50), 12'(32'h080 + rand_below(32'hF80)), rand32(), data, error);
    end
    read_all();
  endtask

  task automatic test_read_write();
    logic [APB_ADDR_W-1:0] address;
    logic [31:0] data;
    logic [APB_ADDR_W-1:0] targets[] = '{
        REG_ID,
        REG_CTRL,
        REG_SWEEP,
        REG_SETWAY_CTRL,
        REG_SETWAY_STATUS,
        REG_CLEANALL_STATUS,
        REG_IRQ_ENABLE,
        REG_ERR_LINE_LO,
        REG_ERR_LINE_HI
    };
    repeat (200) begin
      if (chance(50)) address = targets[rand_below(targets.size())];
      else if (chance(50)) address = REG_HASH_LO + 12'(8 * rand_below(BANK_W));
      else address = REG_HASH_HI + 12'(8 * rand_below(BANK_W));
      // PADDR[1:0] are ignored
      address[1:0] = 2'(rand_below(4));
      data = rand32();
      if (address[11:2] == REG_SETWAY_CTRL[11:2]) data[31] = 1'b0;
      reg_write(address, data);
      reg_read(address, data);
    end
    read_all();
  endtask

  task automatic test_error_log();
    logic [31:0] data;
    set_knobs_quiet();

    // one event, then one while the log is held
    next_events = '0;
    next_events[2] = random_event();
    next_arm = 1'b1;
    idle(2);
    read_all();
    next_events = '0;
    next_events[0] = random_event();
    next_arm = 1'b1;
    idle(2);
    read_all();

    // clear, and several events in one cycle with the log empty
    reg_write(REG_ERR_INFO, 32'h1);
    next_events = '0;
    for (int s = 1; s < ERR_SOURCES; s++) next_events[s] = random_event();
    next_arm = 1'b1;
    idle(2);
    read_all();

    // an event in the cycle of the clear is logged
    for (int s = 0; s < ERR_SOURCES; s++) begin
      access_events = '0;
      access_events[s] = random_event();
      access_arm = 1'b1;
      reg_write(REG_ERR_INFO, 32'h1);
      read_all();
    end
    access_events = '0;
    access_events[3] = random_event();
    access_events[1] = random_event();
    access_arm = 1'b1;
    reg_write(REG_ERR_INFO, 32'hFFFF_FFFF);
    reg_read(REG_ERR_INFO, data);

    // a write of 0 clears nothing
    reg_write(REG_ERR_INFO, 32'h0);
    read_all();

    // four events in one cycle are all counted, also in the cycle of a count clear
    reg_write(REG_ERR_COUNT, 32'h0);
    for (int s = 0; s < ERR_SOURCES; s++) next_events[s] = random_event();
    next_arm = 1'b1;
    idle(2);
    reg_read(REG_ERR_COUNT, data);
    for (int s = 0; s < ERR_SOURCES; s++) access_events[s] = random_event();
    access_arm = 1'b1;
    reg_write(REG_ERR_COUNT, 32'h1234_5678);
    reg_read(REG_ERR_COUNT, data);

    // saturation of both counts
    event_percent = 100;
    idle(52_000);
    event_percent = 0;
    idle(2);
    read_all();
    reg_write(REG_ERR_COUNT, 32'h0);
    read_all();
  endtask

  task automatic test_interrupt();
    logic [31:0] data;
    set_knobs_quiet();
    reg_write(REG_IRQ_STATUS, 32'hF);
    reg_write(REG_ERR_INFO, 32'h1);
    for (int round = 0; round < 40; round++) begin
      reg_write(REG_IRQ_ENABLE, 32'(rand_below(16)));
      next_events = '0;
      next_events[rand_below(ERR_SOURCES)] = random_event();
      next_arm = 1'b1;
      idle(1 + rand_below(3));
      reg_read(REG_IRQ_STATUS, data);
      // a set and a write-1-clear in one cycle leave the bit set
      access_events = '0;
      access_events[rand_below(ERR_SOURCES)] = random_event();
      access_arm = 1'b1;
      reg_write(REG_IRQ_STATUS, 32'hF);
      reg_read(REG_IRQ_STATUS, data);
      reg_write(REG_IRQ_STATUS, 32'(rand_below(16)));
      idle(rand_below(4));
    end
    reg_write(REG_IRQ_STATUS, 32'hF);
    reg_write(REG_IRQ_ENABLE, 32'h0);
    read_all();
  endtask

  task automatic setway_op(input logic [SET_W-1:0] set, input way_t way, input bit invalidate,
                           input bit make_dirty);
    logic [31:0] data;
    int unsigned index = int'({set, way});
    dirty[index] = make_dirty;
    reg_write(REG_SETWAY_CTRL, {1'b1, 6'd0, invalidate, 4'd0, 4'(way), 16'(set)});
    reg_read(REG_SETWAY_STATUS, data);
    if (!data[0]) fail("set/way BUSY not set after GO");
    wait_not_busy(REG_SETWAY_STATUS, 2000);
    reg_read(REG_IRQ_STATUS, data);
    if (!data[IRQ_SETWAY]) fail("SETWAY_DONE not set at the end of the operation");
  endtask

  task automatic test_setway();
    logic [31:0] data;
    set_knobs_quiet();
    reg_write(REG_IRQ_STATUS, 32'hF);
    reg_write(REG_IRQ_ENABLE, 32'h8);

    // plain clean and clean-and-invalidate, dirty and clean ways
    for (int i = 0; i < 8; i++) begin
      setway_op(SET_W'(rand32()), way_t'(rand32()), i[0], i[1]);
      reg_write(REG_IRQ_STATUS, 32'h8);
    end

    // retries on a reserved way
    force_reserved = 1'b1;
    fork
      setway_op(SET_W'(rand32()), way_t'(rand32()), 1'b1, 1'b1);
      begin
        idle(50);
        force_reserved = 1'b0;
      end
    join

    // write-backs of ordinary traffic with long B delays, some with error responses
    traffic_percent = 30;
    b_delay_max     = 200;
    b_err_percent   = 40;
    for (int i = 0; i < 20; i++) begin
      setway_op(SET_W'(rand32()), way_t'(rand32()), chance(50), chance(50));
      reg_write(REG_IRQ_STATUS, 32'h8);
    end

    // Write-backs with error responses that end while the step is still retried are not
    // recorded, so FAIL stays clear.
    traffic_percent = 0;
    wait (wbq_busy == '0);
    traffic_percent = 40;
    b_err_percent   = 100;
    b_delay_max     = 10;
    force_reserved  = 1'b1;
    dirty[0]        = 1'b1;
    reg_write(REG_SETWAY_CTRL, {1'b1, 31'd0});
    idle(100);
    traffic_percent = 0;
    b_err_percent   = 0;
    idle(60);
    force_reserved = 1'b0;
    wait_not_busy(REG_SETWAY_STATUS, 2000);
    reg_read(REG_SETWAY_STATUS, data);
    if (data[1]) fail("set/way FAIL set by a write-back it did not record");
    traffic_percent = 30;
    b_delay_max     = 200;
    b_err_percent   = 40;

    // AWREADY held low across the completion
    aw_stall        = 1'b1;
    dirty[0]        = 1'b1;
    reg_write(REG_SETWAY_CTRL, {1'b1, 31'd0});
    idle(40);
    reg_read(REG_SETWAY_STATUS, data);
    if (!data[0]) fail("set/way BUSY fell while its write-back waits for AWREADY");

    // a GO and a field write while busy are ignored
    reg_write(REG_SETWAY_CTRL, {1'b1, 6'd0, 1'b1, 4'd0, 4'hF, 16'h00FF});
    reg_write(REG_CLEANALL_CTRL, 32'h1);
    reg_read(REG_SETWAY_CTRL, data);
    aw_stall = 1'b0;
    wait_not_busy(REG_SETWAY_STATUS, 2000);
    traffic_percent = 0;
    b_err_percent   = 0;
    idle(300);

    // A failed set/way operation keeps its FAIL through a later clean-all.
    wait (wbq_busy == '0);
    b_err_percent = 100;
    setway_op(SET_W'(rand32()), way_t'(rand32()), 1'b0, 1'b1);
    b_err_percent = 0;
    reg_read(REG_SETWAY_STATUS, data);
    if (!data[1]) fail("set/way FAIL clear after its own write-back got an error");
    read_all();
  endtask

  task automatic test_cleanall(input bit stress);
    logic [31:0] data;
    set_knobs_quiet();
    for (int i = 0; i < STEPS; i++) dirty[i] = chance(30);
    if (stress) begin
      accept_percent  = 40;
      reserve_percent = 3;
      block_reserve   = 1'b1;
      traffic_percent = 10;
      b_err_percent   = 10;
      b_delay_max     = 100;
      event_percent   = 2;
    end
    // An early write-back of the walk fails, long before the walk ends.
    if (!stress) begin
      error_step        = 40;
      dirty[error_step] = 1'b1;
    end
    reg_write(REG_IRQ_STATUS, 32'h4);
    reg_write(REG_IRQ_ENABLE, 32'h4);
    reg_write(REG_CLEANALL_CTRL, 32'h1);
    reg_read(REG_CLEANALL_STATUS, data);
    if (!data[0] || data[1]) fail("clean-all BUSY or DONE wrong after GO");
    // set/way GO during the walk is ignored
    reg_write(REG_SETWAY_CTRL, {1'b1, 31'd5});
    wait_not_busy(REG_CLEANALL_STATUS, 20 * STEPS);
    for (int i = 0; i < STEPS; i++) begin
      if (!walk_completed[i]) begin
        fail($sformatf("clean-all ended without step %0d", i));
        break;
      end
    end
    reg_read(REG_CLEANALL_STATUS, data);
    if (!data[1]) fail("clean-all DONE not set");
    idle(4);
    if (!irq) fail("o_irq low after an enabled clean-all end");
    event_percent   = 0;
    traffic_percent = 0;
    idle(300);
    read_all();
  endtask

  // A reset in the middle of a clean-all stops it and clears every register.
  task automatic test_reset_mid_operation();
    logic [31:0] data;
    set_knobs_quiet();
    traffic_percent = 10;
    for (int i = 0; i < STEPS; i++) dirty[i] = chance(50);
    reg_write(REG_CLEANALL_CTRL, 32'h1);
    idle(100 + rand_below(200));
    do_reset(3);
    reg_read(REG_CLEANALL_STATUS, data);
    read_all();
    idle(20);
    traffic_percent = 0;
  endtask

  task automatic test_random(input int unsigned accesses);
    logic [APB_ADDR_W-1:0] address;
    logic [          31:0] data;
    logic                  error;
    set_knobs_quiet();
    event_percent   = 3;
    traffic_percent = 5;
    b_err_percent   = 10;
    b_delay_max     = 60;
    repeat (accesses) begin
      if (chance(90)) address = 12'(4 * rand_below(32));
      else address = 12'(rand32());
      data = rand32();
      // No set/way or clean-all start here, and the done bits stay set until the end.
      if (address[11:2] == REG_SETWAY_CTRL[11:2] || address[11:2] == REG_CLEANALL_CTRL[11:2]) begin
        data[31] = 1'b0;
        data[0]  = address[11:2] == REG_SETWAY_CTRL[11:2] ? data[0] : 1'b0;
      end
      if (address[11:2] == REG_IRQ_STATUS[11:2]) data[3:2] = 2'b00;
      apb_access(rand_below(3) == 0, address, data, data, error);
      if (chance(10)) idle(rand_below(5));
    end
    event_percent   = 0;
    traffic_percent = 0;
    idle(200);
    read_all();
  endtask

  // MAIN

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state          = (seed == 0) ? 32'h1234_5678 : seed * 32'h9e37_79b9 + 1;
    errors             = 0;
    cycle              = 0;
    rst_n              = 1'b0;
    init_done          = 1'b0;
    psel               = 1'b0;
    penable            = 1'b0;
    pwrite             = 1'b0;
    paddr              = '0;
    pwdata             = '0;
    access_arm         = 1'b0;
    next_arm           = 1'b0;
    pending_done_index = 0;
    offer_valid_before = 1'b0;
    offer_before       = '0;
    for (int i = 0; i < STEPS; i++) dirty[i] = 1'b0;
    env_reset();
    model_reset();
    set_knobs_quiet();

    test_reset_and_init();
    test_unmapped();
    test_read_write();
    test_error_log();
    test_interrupt();
    test_setway();
    test_cleanall(1'b0);
    test_cleanall(1'b1);
    test_reset_mid_operation();
    test_random(3000);
    do_reset(5);
    read_all();

    if (cover_multi_event == 0 || cover_event_on_log_clear == 0 || cover_event_on_count_clear == 0
        || cover_saturated == 0 || cover_set_and_clear == 0 || cover_retry == 0 ||
        cover_go_while_busy == 0 || cover_slverr == 0 || cover_pready_wait == 0 ||
        cover_fail_required == 0 || cover_fail_own == 0)
      fail($sformatf(
           {
             "a case was never reached: multi %0d, log clear %0d, count clear %0d, ",
             "saturated %0d, set and clear %0d, retry %0d, go busy %0d, slverr %0d, ",
             "pready %0d, fail %0d, own fail %0d"
           },
           cover_multi_event,
           cover_event_on_log_clear,
           cover_event_on_count_clear,
           cover_saturated,
           cover_set_and_clear,
           cover_retry,
           cover_go_while_busy,
           cover_slverr,
           cover_pready_wait,
           cover_fail_required,
           cover_fail_own
           ));
    $display("cml_csr_tb: %0d cycles, %0d retries, %0d optional entries, %0d ignored FAIL cases",
             cycle, cover_retry, cover_optional_entry, cover_fail_ignored);
    if (errors != 0) begin
      $display("FAIL cml_csr_tb: %0d errors, first: %s", errors, first_error);
      $fatal(1);
    end
    $display("PASS cml_csr_tb");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL cml_csr_tb: watchdog expired at cycle %0d", cycle);
    $fatal(1);
  end

endmodule
