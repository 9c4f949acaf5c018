// Maintenance sequencer for set/way operations and clean-all.
module cml_csr_maint
  import cml_pkg::*;
#(
    parameter int unsigned WBQ_SIZE   = WBQ_ENTRIES,
    parameter int unsigned WALK_STEPS = SETS * WAYS
) (
    input logic i_clk,
    input logic i_rst_n,

    // REQUESTS FROM THE REGISTERS
    input logic       i_setway_go,
    input maint_req_t i_setway,
    input logic       i_cleanall_go,

    // STATUS
    output logic o_setway_busy,
    output logic o_setway_fail,
    output logic o_setway_done,    // one-cycle pulse
    output logic o_cleanall_busy,
    output logic o_cleanall_fail,
    output logic o_cleanall_done,  // one-cycle pulse

    // MAINTENANCE STEPS
    output logic          o_maint_valid,
    output maint_req_t    o_maint,
    input  logic          i_maint_accept,
    input  logic          i_maint_done_valid,
    input  maint_result_t i_maint_result,

    // WRITE-BACK COMPLETION
    input logic     [WBQ_ENTRIES-1:0] i_wbq_occupied,
    input logic                       i_wbq_b_done_valid,
    input wbq_idx_t                   i_wbq_b_done_idx,
    input logic                       i_wbq_b_done_err
);

  localparam int unsigned STEP_W = SET_W + WAY_W;
  localparam int unsigned STEP_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(STEP_DEPTH + 1);

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_STEPS,
    SEQ_SNAPSHOT,
    SEQ_DRAIN
  } seq_state_e;

  // STATE
  seq_state_e                state_r;
  logic                      cleanall_r;  // running operation is a clean-all
  logic                      invalidate_r;
  logic       [  STEP_W-1:0] next_step_r;  // next {set, way} of the walk
  logic                      walk_done_r;  // every step of the walk has been offered once
  logic                      offer_valid_r;
  logic       [  STEP_W-1:0] offer_step_r;
  logic       [WBQ_SIZE-1:0] wait_b_r;
  logic       [WBQ_SIZE-1:0] own_b_r;  // write-backs of this operation's own steps
  logic       [WBQ_SIZE-1:0] occupied_r;
  logic                      wrote_back_r;
  logic                      setway_fail_r;
  logic                      cleanall_fail_r;

  // Steps are recorded in issue order so a retry result can be matched to its set and way,
  // because results come back in pass order.
  logic                      step_push;
  logic                      step_pop;
  logic       [  STEP_W-1:0] step_head;
  logic                      step_empty;
  logic       [ COUNT_W-1:0] step_count;
  logic                      step_full;
  logic                      retry_full;

  logic                      retry_push;
  logic                      retry_pop;
  logic       [  STEP_W-1:0] retry_head;
  logic                      retry_empty;
  logic       [ COUNT_W-1:0] retry_count;

  logic                      start;
  logic                      load;
  logic                      load_from_retry;
  logic                      steps_finished;
  logic                      drained;
  logic       [WBQ_SIZE-1:0] b_done_mask;
  logic                      b_error;

  assign start = (state_r == SEQ_IDLE) && (i_setway_go || i_cleanall_go);

  // STEP OFFER
  // Every accepted step can come back as a retry, so a new step is offered only while the
  // retry queue has room for all of them. A retried step is already counted.
  assign load_from_retry = !retry_empty;
  assign load = (state_r == SEQ_STEPS) && !offer_valid_r &&
      (load_from_retry || !walk_done_r && 32'(step_count) + 32'(retry_count) < STEP_DEPTH);

  assign o_maint_valid = offer_valid_r;
  assign o_maint = '{
          invalidate: invalidate_r,
          set: offer_step_r[WAY_W+:SET_W],
          way: offer_step_r[WAY_W-1:0]
      };

  assign step_push = offer_valid_r && i_maint_accept;
  assign step_pop = i_maint_done_valid && !step_empty;
  assign retry_push = step_pop && i_maint_result.retry;
  assign retry_pop = load && load_from_retry;

  cml_fifo #(
      .WIDTH(STEP_W),
      .DEPTH(STEP_DEPTH)
  ) u_step_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (step_push),
      .i_data (offer_step_r),
      .i_pop  (step_pop),
      .o_data (step_head),
      .o_empty(step_empty),
      .o_full (step_full),
      .o_count(step_count)
  );

  cml_fifo #(
      .WIDTH(STEP_W),
      .DEPTH(STEP_DEPTH)
  ) u_retry_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (retry_push),
      .i_data (step_head),
      .i_pop  (retry_pop),
      .o_data (retry_head),
      .o_empty(retry_empty),
      .o_full (retry_full),
      .o_count(retry_count)
  );

  // SEQUENCE
  assign steps_finished = walk_done_r && !offer_valid_r && retry_empty && step_empty && !retry_push;
  assign b_done_mask = WBQ_SIZE'(i_wbq_b_done_valid) << i_wbq_b_done_idx;
  assign drained = (wait_b_r & ~b_done_mask) == '0;

  // A write-back error fails the operation when the entry is one the operation recorded, or
  // one that its own step filled. The step's entry is the one that became occupied in the cycle
  // after its result, because the WBQ allocates once per W.
  assign b_error = i_wbq_b_done_valid && i_wbq_b_done_err &&
      (own_b_r[i_wbq_b_done_idx] || state_r == SEQ_DRAIN && wait_b_r[i_wbq_b_done_idx]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= SEQ_IDLE;
      cleanall_r      <= 1'b0;
      invalidate_r    <= 1'b0;
      next_step_r     <= '0;
      walk_done_r     <= 1'b0;
      offer_valid_r   <= 1'b0;
      offer_step_r    <= '0;
      wait_b_r        <= '0;
      own_b_r         <= '0;
      occupied_r      <= '0;
      wrote_back_r    <= 1'b0;
      setway_fail_r   <= 1'b0;
      cleanall_fail_r <= 1'b0;
    end else begin
      // step offer held until accepted
      if (load) begin
        offer_valid_r <= 1'b1;
        offer_step_r  <= load_from_retry ? retry_head : next_step_r;
        if (!load_from_retry) begin
          if (!cleanall_r || next_step_r == STEP_W'(WALK_STEPS - 1)) walk_done_r <= 1'b1;
          else next_step_r <= next_step_r + 1'b1;
        end
      end else if (step_push) begin
        offer_valid_r <= 1'b0;
      end

      unique case (state_r)
        SEQ_IDLE: begin
          if (start) begin
            state_r      <= SEQ_STEPS;
            cleanall_r   <= !i_setway_go;
            invalidate_r <= i_setway_go && i_setway.invalidate;
            next_step_r  <= i_setway_go ? {i_setway.set, i_setway.way} : '0;
            walk_done_r  <= 1'b0;
            // each FAIL bit is cleared only by a GO of its own kind
            if (i_setway_go) setway_fail_r <= 1'b0;
            else cleanall_fail_r <= 1'b0;
          end
        end

        SEQ_STEPS: begin
          if (steps_finished) state_r <= SEQ_SNAPSHOT;
        end

        // The last step's write-back entry shows in the occupancy one cycle after its W.
        SEQ_SNAPSHOT: begin
          wait_b_r <= i_wbq_occupied[WBQ_SIZE-1:0];
          state_r  <= SEQ_DRAIN;
        end

        SEQ_DRAIN: begin
          if (i_wbq_b_done_valid) wait_b_r[i_wbq_b_done_idx] <= 1'b0;
          if (drained) state_r <= SEQ_IDLE;
        end

        default: state_r <= SEQ_IDLE;
      endcase

      // OWN WRITE-BACKS
      occupied_r   <= i_wbq_occupied[WBQ_SIZE-1:0];
      wrote_back_r <= i_maint_done_valid && i_maint_result.wrote_back;
      if (start) begin
        own_b_r <= '0;
      end else begin
        own_b_r <= (own_b_r | (wrote_back_r ? i_wbq_occupied[WBQ_SIZE-1:0] & ~occupied_r : '0)) &
            ~b_done_mask;
      end

      if (b_error) begin
        if (cleanall_r) cleanall_fail_r <= 1'b1;
        else setway_fail_r <= 1'b1;
      end
    end
  end

  // STATUS
  assign o_setway_busy   = (state_r != SEQ_IDLE) && !cleanall_r;
  assign o_cleanall_busy = (state_r != SEQ_IDLE) && cleanall_r;
  assign o_setway_done   = (state_r == SEQ_DRAIN) && drained && !cleanall_r;
  assign o_cleanall_done = (state_r == SEQ_DRAIN) && drained && cleanall_r;
  assign o_setway_fail   = setway_fail_r;
  assign o_cleanall_fail = cleanall_fail_r;

  logic unused_full;
  assign unused_full = ^{step_full, retry_full};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic       [WBQ_SIZE-1:0] occupied;
  logic       [WBQ_SIZE-1:0] at_go_r;  // occupied when the operation started, B not yet seen
  logic       [WBQ_SIZE-1:0] recorded_r;  // recorded after the last step, B not yet seen
  logic       [WBQ_SIZE-1:0] started_r;  // write-backs of the operation's own steps, B not yet seen
  logic       [WBQ_SIZE-1:0] seen_before_r;
  logic                      result_wrote_r;
  logic                      running;
  logic                      done;
  logic                      bad_b;
  logic                      bad_b_r;  // an error B on a waited-for entry since the start
  logic                      done_r;
  logic                      done_cleanall_r;
  logic                      offer_hold_r;
  maint_req_t                offer_held_r;
  logic                      setway_fail_r_prev;
  logic                      cleanall_fail_r_prev;
  logic                      setway_running_r;
  logic                      cleanall_running_r;
  logic       [WBQ_SIZE-1:0] new_entries;

  assign occupied = i_wbq_occupied[WBQ_SIZE-1:0];
  assign running = o_setway_busy || o_cleanall_busy;
  assign done = o_setway_done || o_cleanall_done;
  assign new_entries = occupied & ~seen_before_r;
  assign bad_b = running && i_wbq_b_done_valid && i_wbq_b_done_err &&
      (started_r[i_wbq_b_done_idx] || recorded_r[i_wbq_b_done_idx]);

  // Shadow of what the operation waits for
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      at_go_r            <= '0;
      recorded_r         <= '0;
      started_r          <= '0;
      seen_before_r      <= '0;
      result_wrote_r     <= 1'b0;
      bad_b_r            <= 1'b0;
      done_r             <= 1'b0;
      done_cleanall_r    <= 1'b0;
      offer_hold_r       <= 1'b0;
      setway_running_r   <= 1'b0;
      cleanall_running_r <= 1'b0;
    end else begin
      seen_before_r      <= occupied;
      result_wrote_r     <= i_maint_done_valid && i_maint_result.wrote_back;
      done_r             <= done;
      done_cleanall_r    <= o_cleanall_done;
      offer_hold_r       <= o_maint_valid && !i_maint_accept;
      setway_running_r   <= o_setway_busy;
      cleanall_running_r <= o_cleanall_busy;
      if (start) begin
        at_go_r    <= occupied & ~b_done_mask;
        recorded_r <= '0;
        started_r  <= '0;
        bad_b_r    <= 1'b0;
      end else begin
        at_go_r   <= at_go_r & ~b_done_mask;
        started_r <= (started_r | (result_wrote_r ? new_entries : '0)) & ~b_done_mask;
        if (state_r == SEQ_SNAPSHOT) recorded_r <= occupied;
        else recorded_r <= recorded_r & ~b_done_mask;
        if (bad_b) bad_b_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    offer_held_r         <= o_maint;
    setway_fail_r_prev   <= o_setway_fail;
    cleanall_fail_r_prev <= o_cleanall_fail;
  end

  // Steps
  a_maint_hold :
  assert property (@(posedge i_clk)
    !i_rst_n || !offer_hold_r || (o_maint_valid && o_maint == offer_held_r));
  a_own_entry :
  assert property (@(posedge i_clk)
    !i_rst_n || !result_wrote_r || (new_entries != '0 && (new_entries & (new_entries - 1'b1)) == '0));
  a_result_expected :
  assert property (@(posedge i_clk) !i_rst_n || !i_maint_done_valid || !step_empty);
  a_no_overflow :
  assert property (@(posedge i_clk) !i_rst_n || 32'(step_count) + 32'(retry_count) <= STEP_DEPTH);

  // End of an operation
  a_one_kind :
  assert property (@(posedge i_clk) !i_rst_n || !(o_setway_busy && o_cleanall_busy));
  a_done_while_busy :
  assert property (@(posedge i_clk)
    !i_rst_n || (!o_setway_done || o_setway_busy) && (!o_cleanall_done || o_cleanall_busy));
  a_idle_after_done :
  assert property (@(posedge i_clk) !i_rst_n || !done_r || !running);
  a_done_after_recorded_b :
  assert property (@(posedge i_clk) !i_rst_n || !done || (recorded_r & ~b_done_mask) == '0);
  a_done_after_started_b :
  assert property (@(posedge i_clk) !i_rst_n || !done || (started_r & ~b_done_mask) == '0);
  a_done_after_go_b :
  assert property (@(posedge i_clk) !i_rst_n || !done || (at_go_r & ~b_done_mask) == '0);

  // FAIL reads as the outcome once BUSY is low, and only a GO of its own kind clears it
  a_fail_outcome :
  assert property (@(posedge i_clk)
    !i_rst_n || !done_r || (done_cleanall_r ? o_cleanall_fail : o_setway_fail) == bad_b_r);
  a_setway_fail_kept :
  assert property (@(posedge i_clk)
    !i_rst_n || !cleanall_running_r || o_setway_fail == setway_fail_r_prev);
  a_cleanall_fail_kept :
  assert property (@(posedge i_clk)
    !i_rst_n || !setway_running_r || o_cleanall_fail == cleanall_fail_r_prev);
`endif

endmodule
