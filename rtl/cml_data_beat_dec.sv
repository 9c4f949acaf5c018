// SECDED check and correction of one stored beat.
module cml_data_beat_dec
  import cml_pkg::*;
(
    input  logic         [BEAT_ECC_W-1:0] i_beat,
    output logic         [    BEAT_W-1:0] o_data,
    output beat_poison_t                  o_ce,
    output beat_poison_t                  o_ue
);

  localparam int unsigned CODE_W = WORD_W + WORD_CHECK_W;

  for (genvar w = 0; w < WORDS_PER_BEAT; w++) begin : g_word
    logic unused_error;

    cml_secded_dec #(
        .DATA_W(WORD_W)
    ) u_dec (
        .i_data (i_beat[w*CODE_W+:WORD_W]),
        .i_check(i_beat[w*CODE_W+WORD_W+:WORD_CHECK_W]),
        .o_data (o_data[w*WORD_W+:WORD_W]),
        .o_error(unused_error),
        .o_ce   (o_ce[w]),
        .o_ue   (o_ue[w])
    );
  end

endmodule
