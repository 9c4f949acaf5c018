// APB registers, maintenance sequencer, error log and interrupt.
module cml_csr
  import cml_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_init_done,

  // APB
  input  logic                             i_psel,
  input  logic                             i_penable,
  input  logic                             i_pwrite,
  input  logic [APB_ADDR_W-1:0]            i_paddr,
  input  logic [APB_DATA_W-1:0]            i_pwdata,
  output logic [APB_DATA_W-1:0]            o_prdata,
  output logic                             o_pready,
  output logic                             o_pslverr,

  // CONFIGURATION
  output logic                             o_search_disable,
  output hash_mask_t [BANK_W-1:0]          o_hash_mask,
  output logic [SWEEP_W-1:0]               o_sweep_interval,

  // MAINTENANCE
  output logic                             o_maint_valid,
  output maint_req_t                       o_maint,
  input  logic                             i_maint_accept,
  input  logic                             i_maint_done_valid,
  input  maint_result_t                    i_maint_result,
  input  logic [WBQ_ENTRIES-1:0]           i_wbq_occupied,
  input  logic                             i_wbq_b_done_valid,
  input  wbq_idx_t                         i_wbq_b_done_idx,
  input  logic                             i_wbq_b_done_err,

  // ERRORS AND INTERRUPT
  input  err_event_t [ERR_SOURCES-1:0]     i_err,
  output logic                             o_irq
);

endmodule
