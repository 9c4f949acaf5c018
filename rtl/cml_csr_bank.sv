// Search disable, sweep interval and hash-mask registers with their APB write and read-back.
module cml_csr_bank
  import cml_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB
    input  logic                  i_write,       // access phase of a write
    input  logic [APB_ADDR_W-1:0] i_word_addr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W-1:0] i_csr_rdata,   // zero unless another register is addressed
    input  logic                  i_csr_mapped,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_mapped,

    // CONFIGURATION
    output logic                     o_search_disable,
    output hash_mask_t [ BANK_W-1:0] o_hash_mask,
    output logic       [SWEEP_W-1:0] o_sweep_interval
);

  // REGISTER OFFSETS
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_SWEEP = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_HASH_FIRST = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_HASH_LAST = 12'h07C;

  // STATE
  logic                     search_disable_r;
  logic       [SWEEP_W-1:0] sweep_interval_r;
  hash_mask_t [ BANK_W-1:0] hash_mask_r;

  // DECODE
  logic                     hash_access;
  logic       [        2:0] hash_index;
  logic                     hash_high;

  assign hash_access = (i_word_addr >= ADDR_HASH_FIRST) && (i_word_addr <= ADDR_HASH_LAST);
  assign hash_index  = i_word_addr[5:3];
  assign hash_high   = i_word_addr[2];

  // READ BACK
  // One-hot AND-OR over the registers, which maps to fewer cells than a mux tree
  logic [APB_DATA_W-1:0] rdata;
  logic                  mapped;
  logic                  ctrl_read;
  logic                  sweep_read;
  logic [    BANK_W-1:0] low_read;
  logic [    BANK_W-1:0] high_read;

  assign ctrl_read  = i_word_addr == ADDR_CTRL;
  assign sweep_read = i_word_addr == ADDR_SWEEP;

  always_comb begin
    low_read = '0;
    high_read = '0;
    low_read[hash_index] = hash_access && !hash_high;
    high_read[hash_index] = hash_access && hash_high;
  end

  always_comb begin
    rdata = {31'b0, ctrl_read && search_disable_r};
    rdata |= {{(APB_DATA_W - SWEEP_W) {1'b0}}, sweep_interval_r & {SWEEP_W{sweep_read}}};
    for (int n = 0; n < BANK_W; n++) begin
      rdata |= hash_mask_r[n][31:0] & {32{low_read[n]}};
      rdata |= APB_DATA_W'(hash_mask_r[n][MASK_W-1:32] & {2{high_read[n]}});
    end
  end

  assign mapped   = ctrl_read || sweep_read || hash_access;
  assign o_prdata = i_csr_rdata | rdata;
  assign o_mapped = i_csr_mapped || mapped;

  // WRITE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_disable_r <= 1'b0;
      sweep_interval_r <= SWEEP_W'(SWEEP_RESET);
      for (int n = 0; n < BANK_W; n++) hash_mask_r[n] <= hash_mask_reset(n);
    end else begin
      if (i_write && i_word_addr == ADDR_CTRL) search_disable_r <= i_pwdata[0];
      if (i_write && i_word_addr == ADDR_SWEEP) sweep_interval_r <= i_pwdata[SWEEP_W-1:0];
      if (i_write && hash_access) begin
        if (hash_high) hash_mask_r[hash_index][MASK_W-1:32] <= i_pwdata[MASK_W-33:0];
        else hash_mask_r[hash_index][31:0] <= i_pwdata;
      end
    end
  end

  assign o_search_disable = search_disable_r;
  assign o_hash_mask      = hash_mask_r;
  assign o_sweep_interval = sweep_interval_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_register :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_csr_mapped && mapped));

  a_read_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_csr_mapped |-> i_csr_rdata == '0);
`endif

endmodule
