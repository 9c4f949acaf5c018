// Miss trackers, waiting lists, line fills and completion.
module cml_mshr
  import cml_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  // ISSUE CHECK
  input  line_addr_t                       i_check_line,
  output logic                             o_check_merge_full,
  output logic                             o_check_set_full,
  output logic [MSHR_W:0]                  o_free_count,

  // LOOKUP AT T1
  input  line_addr_t                       i_cam_line,
  output logic                             o_cam_hit,
  output mshr_idx_t                        o_cam_idx,
  output way_t                             o_cam_way,
  output logic [WAYS-1:0]                  o_resv_mask,

  // ALLOCATE AND ATTACH AT W
  output mshr_idx_t                        o_alloc_idx,
  input  logic                             i_alloc_valid,
  input  mshr_alloc_t                      i_alloc,
  input  logic                             i_attach_valid,
  input  mshr_idx_t                        i_attach_idx,
  input  mshr_req_t                        i_attach_req,

  // PASSES IN FLIGHT AND OP QUEUE SPACE
  input  logic [BUSY_SLOTS-1:0]            i_busy_valid,
  input  set_t [BUSY_SLOTS-1:0]            i_busy_set,
  input  logic [OPQ_W:0]                   i_opq_free,

  // COMPLETION
  output logic                             o_stream_valid,
  output set_t                             o_stream_set,
  output logic                             o_op_valid,
  output data_op_t                         o_op,
  output logic                             o_id_release_valid,
  output axi_id_t                          o_id_release_id,

  // VICTIM OP RETIRE
  input  logic                             i_vop_retire_valid,
  input  mshr_idx_t                        i_vop_retire_idx,

  // FILL BEAT WRITES
  output logic                             o_fill_valid,
  output fill_beat_t                       o_fill,
  input  logic                             i_fill_ready,

  // WBQ FORWARD
  input  logic [WBQ_ENTRIES-1:0]           i_wbq_landed,
  output logic                             o_fwd_valid,
  output wbq_idx_t                         o_fwd_idx,
  output logic                             o_fwd_beat,
  input  logic                             i_fwd_ready,
  input  logic                             i_fwd_rvalid,
  input  logic [BEAT_W-1:0]                i_fwd_rdata,
  input  beat_poison_t                     i_fwd_rpoison,
  output logic                             o_unpin_valid,
  output wbq_idx_t                         o_unpin_idx,

  // AXI4 MASTER AR
  output logic                             o_m_arvalid,
  input  logic                             i_m_arready,
  output logic [M_ID_W-1:0]                o_m_arid,
  output logic [ADDR_W-1:0]                o_m_araddr,
  output logic [LEN_W-1:0]                 o_m_arlen,
  output logic [2:0]                       o_m_arsize,
  output logic [1:0]                       o_m_arburst,

  // AXI4 MASTER R
  input  logic                             i_m_rvalid,
  output logic                             o_m_rready,
  input  logic [M_ID_W-1:0]                i_m_rid,
  input  logic [AXI_DATA_W-1:0]            i_m_rdata,
  input  logic [1:0]                       i_m_rresp,
  input  logic                             i_m_rlast,
  input  beat_poison_t                     i_m_ruser,

  // ERRORS
  output err_event_t                       o_err
);

endmodule
