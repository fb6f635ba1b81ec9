// Latest-result window of one channel with its read buffer.
// A read of word 0 returns the live word 0 and copies words 1 to 15 into the buffer, and the
// other words are read from the buffer, so a result that lands between two reads cannot tear
// the record that software is reading.
module kt_regs_window
  import kt_pkg::*;
#(
  parameter int unsigned WORD_W = $clog2(RESULT_WORDS)
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        write_i,
  input  kt_result_t                  result_i,
  input  logic                        latch_i,
  input  logic       [    WORD_W-1:0] word_i,
  output logic       [APB_DATA_W-1:0] data_o
);

  typedef logic [RESULT_WORDS-1:0][APB_DATA_W-1:0] words_t;

  words_t                                    window_q;
  logic   [RESULT_WORDS-1:1][APB_DATA_W-1:0] buffer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
      buffer_q <= '0;
    end else begin
      if (write_i) begin
        window_q <= words_t'(result_i);
      end
      if (latch_i) begin
        buffer_q <= window_q[RESULT_WORDS-1:1];
      end
    end
  end

  always_comb begin
    data_o = window_q[0];
    for (int word = 1; word < RESULT_WORDS; word++) begin
      if (word_i == WORD_W'(word)) begin
        data_o = buffer_q[word];
      end
    end
  end

endmodule
