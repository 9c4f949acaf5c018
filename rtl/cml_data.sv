// Data array: two beat banks, the data-op queue and the R output.
module cml_data
  import cml_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,

  // OP QUEUE
  input  logic [1:0]                       i_pipe_op_valid,
  input  data_op_t [1:0]                   i_pipe_op,
  input  logic                             i_mshr_op_valid,
  input  data_op_t                         i_mshr_op,
  output logic [OPQ_W:0]                   o_opq_free,

  // FILL BEATS AND VICTIM OP RETIRE
  input  logic                             i_fill_valid,
  input  fill_beat_t                       i_fill,
  output logic                             o_fill_ready,
  output logic                             o_vop_retire_valid,
  output mshr_idx_t                        o_vop_retire_idx,

  // WDB READ PORT
  output wdb_idx_t                         o_wdb_rd_idx,
  input  logic [LINE_DATA_W-1:0]           i_wdb_rd_data,
  input  logic [LINE_BYTES-1:0]            i_wdb_rd_mask,
  output logic                             o_wdb_release_valid,
  output wdb_idx_t                         o_wdb_release_idx,

  // VICTIM DATA TO THE WBQ
  output logic                             o_evict_valid,
  output wbq_idx_t                         o_evict_idx,
  output logic                             o_evict_beat,
  output logic [BEAT_ECC_W-1:0]            o_evict_data,

  // AXI4 SLAVE R
  output logic                             o_s_rvalid,
  input  logic                             i_s_rready,
  output axi_id_t                          o_s_rid,
  output logic [AXI_DATA_W-1:0]            o_s_rdata,
  output logic [1:0]                       o_s_rresp,
  output logic                             o_s_rlast,

  // ERRORS
  output err_event_t                       o_err
);

endmodule
