// SECDED check and correction for codewords from cml_secded_enc.
module cml_secded_dec #(
  parameter  int unsigned DATA_W  = 64,
  localparam int unsigned CHECK_W = cml_pkg::secded_check_w(DATA_W)
) (
  input  logic [DATA_W-1:0]  i_data,
  input  logic [CHECK_W-1:0] i_check,
  output logic [DATA_W-1:0]  o_data,
  output logic               o_error,  // any nonzero syndrome or parity
  output logic               o_ce,
  output logic               o_ue
);

  localparam int unsigned HAMMING_W = CHECK_W - 1;

  function automatic int unsigned data_position(input int unsigned data_bit);
    int unsigned position;
    int unsigned count;
    position = 0;
    count = 0;
    for (int unsigned p = 1; p < (1 << HAMMING_W); p++) begin
      if ((p & (p - 1)) != 0) begin
        if (count == data_bit) position = p;
        count++;
      end
    end
    return position;
  endfunction

  logic [HAMMING_W-1:0] syndrome;
  logic                 parity;

  always_comb begin
    syndrome = i_check[HAMMING_W-1:0];
    for (int unsigned i = 0; i < DATA_W; i++) begin
      for (int unsigned j = 0; j < HAMMING_W; j++) begin
        if (((data_position(i) >> j) & 1) != 0) syndrome[j] = syndrome[j] ^ i_data[i];
      end
    end
  end

  assign parity  = (^i_data) ^ (^i_check);
  assign o_error = (syndrome != '0) || parity;
  assign o_ce    = parity;
  assign o_ue    = !parity && (syndrome != '0);

  // CORRECTION
  always_comb begin
    o_data = i_data;
    if (parity) begin
      for (int unsigned i = 0; i < DATA_W; i++) begin
        if (syndrome == HAMMING_W'(data_position(i))) o_data[i] = !i_data[i];
      end
    end
  end

endmodule
