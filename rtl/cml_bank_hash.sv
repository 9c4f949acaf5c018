// XOR bank hash: each bank bit is the parity of the masked line address.
module cml_bank_hash
  import cml_pkg::*;
#(
    parameter int unsigned ADDR_BITS = MASK_W  // hashed address bits, gathered by the caller
) (
    input  logic  [ADDR_BITS-1:0]                i_addr,
    input  logic  [   BANK_W-1:0][ADDR_BITS-1:0] i_mask,
    output bank_t                                o_bank
);

  always_comb begin
    for (int unsigned b = 0; b < BANK_W; b++) o_bank[b] = ^(i_addr & i_mask[b]);
  end

endmodule
