// AXI4 slave front end, write data buffer and pass issue.
module cml_req_in
  import cml_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_init_done,

  // AXI4 SLAVE AW
  input  logic                             i_s_awvalid,
  output logic                             o_s_awready,
  input  axi_id_t                          i_s_awid,
  input  logic [ADDR_W-1:0]                i_s_awaddr,
  input  logic [LEN_W-1:0]                 i_s_awlen,
  input  logic [2:0]                       i_s_awsize,
  input  logic [1:0]                       i_s_awburst,

  // AXI4 SLAVE W
  input  logic                             i_s_wvalid,
  output logic                             o_s_wready,
  input  logic [AXI_DATA_W-1:0]            i_s_wdata,
  input  logic [STRB_W-1:0]                i_s_wstrb,
  input  logic                             i_s_wlast,

  // AXI4 SLAVE B
  output logic                             o_s_bvalid,
  input  logic                             i_s_bready,
  output axi_id_t                          o_s_bid,
  output logic [1:0]                       o_s_bresp,

  // AXI4 SLAVE AR
  input  logic                             i_s_arvalid,
  output logic                             o_s_arready,
  input  axi_id_t                          i_s_arid,
  input  logic [ADDR_W-1:0]                i_s_araddr,
  input  logic [LEN_W-1:0]                 i_s_arlen,
  input  logic [2:0]                       i_s_arsize,
  input  logic [1:0]                       i_s_arburst,

  // PASS ISSUE
  input  logic                             i_slot_free,
  output logic                             o_pass_valid,
  output pass_t                            o_pass,

  // HOLDS
  input  logic [BUSY_SLOTS-1:0]            i_busy_valid,
  input  set_t [BUSY_SLOTS-1:0]            i_busy_set,
  input  logic                             i_stream_valid,
  input  set_t                             i_stream_set,
  output line_addr_t                       o_mshr_check_line,
  input  logic                             i_mshr_merge_full,
  input  logic                             i_mshr_set_full,
  input  logic                             i_rd_miss_valid,
  input  axi_id_t                          i_rd_miss_id,
  input  logic                             i_id_release_valid,
  input  axi_id_t                          i_id_release_id,

  // CREDITS
  input  logic [MSHR_W:0]                  i_mshr_free,
  input  logic [WBQ_W:0]                   i_wbq_free,
  input  logic [OPQ_W:0]                   i_opq_free,

  // B FROM THE W STAGE
  input  logic                             i_b_valid,
  input  axi_id_t                          i_b_id,
  input  logic [1:0]                       i_b_resp,

  // WDB READ PORT
  input  wdb_idx_t                         i_wdb_rd_idx,
  output logic [LINE_DATA_W-1:0]           o_wdb_rd_data,
  output logic [LINE_BYTES-1:0]            o_wdb_rd_mask,
  input  logic                             i_wdb_release_valid,
  input  wdb_idx_t                         i_wdb_release_idx,

  // MAINTENANCE STEPS
  input  logic                             i_maint_valid,
  input  maint_req_t                       i_maint,
  output logic                             o_maint_accept
);

endmodule
