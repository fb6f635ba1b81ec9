// Behavioral two-port SRAM, the common body of the PDK macro models
module kt_sram_2p_model #(
  parameter int unsigned WORDS  = 512,
  parameter int unsigned BITS   = 16,
  parameter int unsigned ADDR_W = $clog2(WORDS)
) (
  input  logic              A_CLK,
  input  logic              A_MEN,
  input  logic              A_WEN,
  input  logic              A_REN,
  input  logic [ADDR_W-1:0] A_ADDR,
  input  logic [  BITS-1:0] A_DIN,
  input  logic              A_DLY,
  output logic [  BITS-1:0] A_DOUT,
  input  logic [  BITS-1:0] A_BM,
  input  logic              A_BIST_CLK,
  input  logic              A_BIST_EN,
  input  logic              A_BIST_MEN,
  input  logic              A_BIST_WEN,
  input  logic              A_BIST_REN,
  input  logic [ADDR_W-1:0] A_BIST_ADDR,
  input  logic [  BITS-1:0] A_BIST_DIN,
  input  logic [  BITS-1:0] A_BIST_BM,
  input  logic              B_CLK,
  input  logic              B_MEN,
  input  logic              B_WEN,
  input  logic              B_REN,
  input  logic [ADDR_W-1:0] B_ADDR,
  input  logic [  BITS-1:0] B_DIN,
  input  logic              B_DLY,
  output logic [  BITS-1:0] B_DOUT,
  input  logic [  BITS-1:0] B_BM,
  input  logic              B_BIST_CLK,
  input  logic              B_BIST_EN,
  input  logic              B_BIST_MEN,
  input  logic              B_BIST_WEN,
  input  logic              B_BIST_REN,
  input  logic [ADDR_W-1:0] B_BIST_ADDR,
  input  logic [  BITS-1:0] B_BIST_DIN,
  input  logic [  BITS-1:0] B_BIST_BM
);

  logic [BITS-1:0] array    [WORDS];
  logic [BITS-1:0] a_dout_q;
  logic [BITS-1:0] b_dout_q;

  assign A_DOUT = a_dout_q;
  assign B_DOUT = b_dout_q;

  // Unknown controls or addresses spoil what they could reach, as the silicon would. A write on
  // one port spoils a read of the same word on the other, and two writes spoil the word. A write
  // without REN leaves the read data unknown: the kit's own model holds it, but the datasheet does
  // not promise that, so we keep callers from relying on it.
  function automatic logic unknown_access(logic men, logic wen, logic ren, logic [ADDR_W-1:0] addr);
    return men !== 1'b0 && $isunknown({men, wen, ren, addr});
  endfunction

  always @(posedge A_CLK) begin
    if (A_MEN === 1'b1 && A_DLY !== 1'b1) $error("%m: A_DLY must be tied to 1");
    if (A_BIST_EN !== 1'b0) $error("%m: A_BIST_EN must be 0");
    if (unknown_access(A_MEN, A_WEN, A_REN, A_ADDR)) begin
      a_dout_q <= 'x;
      if (A_WEN !== 1'b0) begin
        for (int unsigned word = 0; word < WORDS; word++) array[word] <= 'x;
      end
    end else if (A_MEN) begin
      if (A_WEN) begin
        if (B_MEN === 1'b1 && B_WEN === 1'b1 && B_ADDR === A_ADDR) begin
          array[A_ADDR] <= 'x;
        end else begin
          array[A_ADDR] <= (array[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
        end
        a_dout_q <= A_REN ? (array[A_ADDR] & ~A_BM) | (A_DIN & A_BM) : 'x;
      end else if (A_REN) begin
        if (B_MEN === 1'b1 && B_WEN === 1'b1 && B_ADDR === A_ADDR) begin
          a_dout_q <= 'x;
        end else begin
          a_dout_q <= array[A_ADDR];
        end
      end
    end
  end

  always @(posedge B_CLK) begin
    if (B_MEN === 1'b1 && B_DLY !== 1'b1) $error("%m: B_DLY must be tied to 1");
    if (B_BIST_EN !== 1'b0) $error("%m: B_BIST_EN must be 0");
    if (unknown_access(B_MEN, B_WEN, B_REN, B_ADDR)) begin
      b_dout_q <= 'x;
      if (B_WEN !== 1'b0) begin
        for (int unsigned word = 0; word < WORDS; word++) array[word] <= 'x;
      end
    end else if (B_MEN) begin
      if (B_WEN) begin
        // port A's block spoils a word that both ports write
        if (!(A_MEN === 1'b1 && A_WEN === 1'b1 && A_ADDR === B_ADDR)) begin
          array[B_ADDR] <= (array[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
        end
        b_dout_q <= B_REN ? (array[B_ADDR] & ~B_BM) | (B_DIN & B_BM) : 'x;
      end else if (B_REN) begin
        if (A_MEN === 1'b1 && A_WEN === 1'b1 && A_ADDR === B_ADDR) begin
          b_dout_q <= 'x;
        end else begin
          b_dout_q <= array[B_ADDR];
        end
      end
    end
  end

  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN,
                         A_BIST_BM, B_BIST_CLK, B_BIST_MEN, B_BIST_WEN, B_BIST_REN, B_BIST_ADDR,
                         B_BIST_DIN, B_BIST_BM};

endmodule
