// SECDED check and correction for codewords from cml_secded_enc.
module cml_secded_dec #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = cml_pkg::secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    input  logic [CHECK_W-1:0] i_check,
    output logic [ DATA_W-1:0] o_data,
    output logic               o_error,  // any nonzero syndrome or parity
    output logic               o_ce,
    output logic               o_ue
);

  localparam int unsigned HAMMING_W = CHECK_W - 1;
  localparam int unsigned LAST_POSITION = DATA_W + HAMMING_W;

  typedef logic [HAMMING_W-1:0][DATA_W-1:0] taps_t;
  typedef logic [DATA_W-1:0][HAMMING_W-1:0] position_t;

  // Codeword position of each data bit, skipping the powers of two
  function automatic position_t data_positions();
    position_t   positions;
    int unsigned data_bit;
    positions = '0;
    data_bit  = 0;
    for (int unsigned position = 1; data_bit < DATA_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        positions[data_bit] = HAMMING_W'(position);
        data_bit++;
      end
    end
    return positions;
  endfunction

  localparam position_t POSITION = data_positions();

  function automatic taps_t tap_masks();
    taps_t taps;
    for (int unsigned j = 0; j < HAMMING_W; j++) begin
      for (int unsigned i = 0; i < DATA_W; i++) taps[j][i] = POSITION[i][j];
    end
    return taps;
  endfunction

  localparam taps_t TAPS = tap_masks();

  logic [HAMMING_W-1:0] syndrome;
  logic                 parity;

  always_comb begin
    for (int unsigned j = 0; j < HAMMING_W; j++) begin
      syndrome[j] = i_check[j] ^ (^(i_data & TAPS[j]));
    end
  end

  // An odd error count whose syndrome points past the codeword is three or
  // more flips, so it is reported as uncorrectable rather than as a CE.
  assign parity  = (^i_data) ^ (^i_check);
  assign o_error = (syndrome != '0) || parity;
  assign o_ce    = parity && (syndrome <= HAMMING_W'(LAST_POSITION));
  assign o_ue    = o_error && !o_ce;

  // CORRECTION
  always_comb begin
    for (int unsigned i = 0; i < DATA_W; i++) begin
      o_data[i] = i_data[i] ^ (parity && (syndrome == POSITION[i]));
    end
  end

endmodule
