// XOR bank hash: each bank bit is the parity of the masked line address.
module cml_bank_hash
  import cml_pkg::*;
(
    input  logic       [MASK_W-1:0] i_addr,  // PA[HASH_MSB:6]
    input  hash_mask_t [BANK_W-1:0] i_mask,
    output bank_t                   o_bank
);

  always_comb begin
    for (int unsigned b = 0; b < BANK_W; b++) o_bank[b] = ^(i_addr & i_mask[b]);
  end

endmodule
