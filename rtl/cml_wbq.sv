// Write-back buffer and AXI4 write master.
module cml_wbq
  import cml_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  output logic [WBQ_W:0]                   o_free_count,

  // LOOKUP AND PIN AT T1
  input  line_addr_t                       i_cam_line,
  output logic                             o_cam_hit,
  output wbq_idx_t                         o_cam_idx,
  input  logic                             i_pin_valid,
  input  wbq_idx_t                         i_pin_idx,

  // ALLOCATE AT W
  output wbq_idx_t                         o_alloc_idx,
  input  logic                             i_alloc_valid,
  input  line_addr_t                       i_alloc_line,

  // VICTIM DATA
  input  logic                             i_evict_valid,
  input  wbq_idx_t                         i_evict_idx,
  input  logic                             i_evict_beat,
  input  logic [BEAT_ECC_W-1:0]            i_evict_data,

  // FORWARD TO MSHR FILLS
  output logic [WBQ_ENTRIES-1:0]           o_landed,
  input  logic                             i_fwd_valid,
  input  wbq_idx_t                         i_fwd_idx,
  input  logic                             i_fwd_beat,
  output logic                             o_fwd_ready,
  output logic                             o_fwd_rvalid,
  output logic [BEAT_W-1:0]                o_fwd_rdata,
  output beat_poison_t                     o_fwd_rpoison,
  input  logic                             i_unpin_valid,
  input  wbq_idx_t                         i_unpin_idx,

  // AXI4 MASTER AW
  output logic                             o_m_awvalid,
  input  logic                             i_m_awready,
  output logic [M_ID_W-1:0]                o_m_awid,
  output logic [ADDR_W-1:0]                o_m_awaddr,
  output logic [LEN_W-1:0]                 o_m_awlen,
  output logic [2:0]                       o_m_awsize,
  output logic [1:0]                       o_m_awburst,

  // AXI4 MASTER W
  output logic                             o_m_wvalid,
  input  logic                             i_m_wready,
  output logic [AXI_DATA_W-1:0]            o_m_wdata,
  output logic [STRB_W-1:0]                o_m_wstrb,
  output logic                             o_m_wlast,
  output beat_poison_t                     o_m_wuser,

  // AXI4 MASTER B
  input  logic                             i_m_bvalid,
  output logic                             o_m_bready,
  input  logic [M_ID_W-1:0]                i_m_bid,
  input  logic [1:0]                       i_m_bresp,

  // MAINTENANCE TRACKING
  output logic [WBQ_ENTRIES-1:0]           o_occupied,
  output logic                             o_b_done_valid,
  output wbq_idx_t                         o_b_done_idx,
  output logic                             o_b_done_err,

  // ERRORS
  output err_event_t                       o_err
);

endmodule
