// Single-port RAM wrapper with one read or one write per cycle.
module cml_sram_1p #(
  parameter  int unsigned DEPTH  = 256,
  parameter  int unsigned WIDTH  = 64,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata  // valid the cycle after a read, held until the next read
);

  // BEHAVIOURAL MODEL
  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) memory[i_addr] <= i_wdata;
      else o_rdata <= memory[i_addr];
    end
  end

endmodule
