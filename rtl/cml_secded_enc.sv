// SECDED check bits: extended Hamming code over DATA_W bits.
module cml_secded_enc #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = cml_pkg::secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    output logic [CHECK_W-1:0] o_check
);

  localparam int unsigned HAMMING_W = CHECK_W - 1;

  typedef logic [HAMMING_W-1:0][DATA_W-1:0] taps_t;

  // Data bits covered by each Hamming check bit. Data bit i sits at the i-th
  // codeword position that is not a power of two.
  function automatic taps_t tap_masks();
    taps_t       taps;
    int unsigned data_bit;
    taps    = '0;
    data_bit = 0;
    for (int unsigned position = 1; data_bit < DATA_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        for (int unsigned j = 0; j < HAMMING_W; j++) begin
          taps[j][data_bit] = ((position >> j) & 1) != 0;
        end
        data_bit++;
      end
    end
    return taps;
  endfunction

  localparam taps_t TAPS = tap_masks();

  logic [HAMMING_W-1:0] hamming;

  always_comb begin
    for (int unsigned j = 0; j < HAMMING_W; j++) hamming[j] = ^(i_data & TAPS[j]);
  end

  assign o_check = {(^i_data) ^ (^hamming), hamming};

endmodule
