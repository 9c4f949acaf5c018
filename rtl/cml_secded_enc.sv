// SECDED check bits: extended Hamming code over DATA_W bits.
module cml_secded_enc #(
  parameter  int unsigned DATA_W  = 64,
  localparam int unsigned CHECK_W = cml_pkg::secded_check_w(DATA_W)
) (
  input  logic [DATA_W-1:0]  i_data,
  output logic [CHECK_W-1:0] o_check
);

  localparam int unsigned HAMMING_W = CHECK_W - 1;

  // Codeword position of data bit, skipping the powers of two.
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

  logic [HAMMING_W-1:0] hamming;

  always_comb begin
    hamming = '0;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      for (int unsigned j = 0; j < HAMMING_W; j++) begin
        if (((data_position(i) >> j) & 1) != 0) hamming[j] = hamming[j] ^ i_data[i];
      end
    end
  end

  assign o_check = {(^i_data) ^ (^hamming), hamming};

endmodule
