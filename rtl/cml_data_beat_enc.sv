// SECDED encoding of one beat, with an optional poison code per word.
module cml_data_beat_enc
  import cml_pkg::*;
(
    input  logic         [    BEAT_W-1:0] i_data,
    input  beat_poison_t                  i_poison,
    output logic         [BEAT_ECC_W-1:0] o_beat
);

  localparam int unsigned CODE_W = WORD_W + WORD_CHECK_W;

  // Word w of a stored beat sits at bits [w*CODE_W +: CODE_W] as {check, data}.
  for (genvar w = 0; w < WORDS_PER_BEAT; w++) begin : g_word
    logic [WORD_CHECK_W-1:0] check;

    cml_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .i_data (i_data[w*WORD_W+:WORD_W]),
        .o_check(check)
    );

    assign o_beat[w*CODE_W+:CODE_W] = {
      check ^ (i_poison[w] ? POISON_FLIP : '0), i_data[w*WORD_W+:WORD_W]
    };
  end

endmodule
