// Samples pass order, completions, tracker inputs and W-stage results for the victim checker.
module cml_victim_mon
  import cml_pkg::*;
  import cml_tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // PASS ISSUE
    input logic  i_pass_valid,
    input logic  i_slot_free,
    input pass_t i_pass,

    // MSHR COMPLETION
    input logic     i_stream_valid,
    input set_t     i_stream_set,
    input logic     i_mshr_op_valid,
    input data_op_t i_mshr_op,

    // W STAGE
    input logic                i_alloc_valid,
    input mshr_alloc_t         i_alloc,
    input logic                i_attach_valid,
    input logic                i_wbq_alloc_valid,
    input line_addr_t          i_wbq_alloc_line,
    input logic          [1:0] i_op_valid,
    input data_op_t      [1:0] i_op,
    input logic                i_track_valid,
    input bank_t               i_track_bank,
    input logic                i_maint_done_valid,
    input maint_result_t       i_maint_result,

    // HINT SIDEBAND
    input logic                         i_hint_valid,
    input bank_t                        i_hint_bank,
    input logic          [   PEERS-1:0] i_peer_valid,
    input bank_t         [   PEERS-1:0] i_peer_bank,
    input logic          [CHANNELS-1:0] i_clear_valid,
    input channel_bank_t [CHANNELS-1:0] i_clear_bank,

    // CONFIGURATION
    input logic                     i_search_disable,
    input hash_mask_t [ BANK_W-1:0] i_hash_mask,
    input logic       [SWEEP_W-1:0] i_sweep_interval
);

  cml_victim_model vm = new();
  victim_sample_t  s;

  // Unit signals are taken after the falling edge, once they have settled for the cycle.
  function automatic void capture();
    s.pass_taken = i_pass_valid && i_slot_free;
    s.pass = i_pass;
    s.stream_valid = i_stream_valid;
    s.stream_set = i_stream_set;
    s.mshr_op_valid = i_mshr_op_valid;
    s.mshr_op = i_mshr_op;
    s.alloc_valid = i_alloc_valid;
    s.alloc = i_alloc;
    s.attach_valid = i_attach_valid;
    s.wbq_alloc_valid = i_wbq_alloc_valid;
    s.wbq_alloc_line = i_wbq_alloc_line;
    s.op_valid = i_op_valid;
    for (int i = 0; i < 2; i++) s.op[i] = i_op[i];
    s.track_valid = i_track_valid;
    s.track_bank = i_track_bank;
    s.hint_valid = i_hint_valid;
    s.hint_bank = i_hint_bank;
    s.maint_done_valid = i_maint_done_valid;
    s.maint_result = i_maint_result;
    s.search_disable = i_search_disable;
    for (int b = 0; b < BANK_W; b++) s.masks[b] = i_hash_mask[b];
    s.sweep_interval = i_sweep_interval;
  endfunction

  // Reset and hint inputs are taken at the rising edge, as the slice takes them, because
  // testbenches drive some of them at the falling edge.
  function automatic void step();
    s.rst_n = i_rst_n;
    s.peer_valid = i_peer_valid;
    for (int p = 0; p < PEERS; p++) s.peer_bank[p] = i_peer_bank[p];
    s.clear_valid = i_clear_valid;
    for (int c = 0; c < CHANNELS; c++) s.clear_bank[c] = i_clear_bank[c];
    vm.step(s);
  endfunction

endmodule
