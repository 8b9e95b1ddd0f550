// Sum of 16-bit header words

module gdr_word_sum #(
    parameter  int WORDS = 24,
    localparam int WORD  = 16,
    localparam int SUM_W = WORD + $clog2(WORDS)
) (
    input  logic [WORDS-1:0][WORD-1:0] words,
    output logic [SUM_W-1:0]           sum
);

  // Balanced adder tree, one level per pairing
  logic [WORDS-1:0][SUM_W-1:0] level;

  always_comb begin
    int width;
    for (int j = 0; j < WORDS; j++) level[j] = SUM_W'(words[j]);
    width = WORDS;
    while (width > 1) begin
      for (int k = 0; k < WORDS / 2; k++) begin
        if (2 * k + 1 < width) level[k] = level[2*k] + level[2*k+1];
        else if (2 * k < width) level[k] = level[2*k];
      end
      width = (width + 1) / 2;
    end
  end

  assign sum = level[0];

endmodule
