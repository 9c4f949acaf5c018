// Tag pipeline: lookup, hit and miss decision, allocation and row update.
module cml_tag_pipe
  import cml_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  output logic                             o_init_done,

  // PASS ISSUE
  output logic                             o_slot_free,
  input  logic                             i_pass_valid,
  input  pass_t                            i_pass,
  output logic [BUSY_SLOTS-1:0]            o_busy_valid,
  output set_t [BUSY_SLOTS-1:0]            o_busy_set,

  // READ ID HOLD AND B
  output logic                             o_rd_miss_valid,
  output axi_id_t                          o_rd_miss_id,
  output logic                             o_b_valid,
  output axi_id_t                          o_b_id,
  output logic [1:0]                       o_b_resp,

  // MSHR LOOKUP AT T1
  output line_addr_t                       o_mshr_cam_line,
  input  logic                             i_mshr_cam_hit,
  input  mshr_idx_t                        i_mshr_cam_idx,
  input  way_t                             i_mshr_cam_way,
  input  logic [WAYS-1:0]                  i_mshr_resv_mask,

  // MSHR ALLOCATE AND ATTACH AT W
  input  mshr_idx_t                        i_mshr_alloc_idx,
  output logic                             o_mshr_alloc_valid,
  output mshr_alloc_t                      o_mshr_alloc,
  output logic                             o_mshr_attach_valid,
  output mshr_idx_t                        o_mshr_attach_idx,
  output mshr_req_t                        o_mshr_attach_req,

  // WBQ LOOKUP AND PIN AT T1
  output line_addr_t                       o_wbq_cam_line,
  input  logic                             i_wbq_cam_hit,
  input  wbq_idx_t                         i_wbq_cam_idx,
  output logic                             o_wbq_pin_valid,
  output wbq_idx_t                         o_wbq_pin_idx,

  // WBQ ALLOCATE AT W
  input  wbq_idx_t                         i_wbq_alloc_idx,
  output logic                             o_wbq_alloc_valid,
  output line_addr_t                       o_wbq_alloc_line,

  // DATA OPS AT W
  output logic [1:0]                       o_op_valid,
  output data_op_t [1:0]                   o_op,

  // BANK TRACKER
  input  logic [BANKS-1:0]                 i_tracker,
  output logic                             o_track_set_valid,
  output bank_t                            o_track_set_bank,

  // CONFIGURATION
  input  logic                             i_search_disable,
  input  hash_mask_t [BANK_W-1:0]          i_hash_mask,

  // MAINTENANCE RESULT
  output logic                             o_maint_done_valid,
  output maint_result_t                    o_maint_result,

  // ERRORS
  output err_event_t                       o_err
);

endmodule
