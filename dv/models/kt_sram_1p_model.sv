// Behavioral single-port SRAM, the common body of the PDK macro models
module kt_sram_1p_model #(
  parameter int unsigned WORDS  = 256,
  parameter int unsigned BITS   = 32,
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
  input  logic [  BITS-1:0] A_BIST_BM
);

  logic [BITS-1:0] array  [WORDS];
  logic [BITS-1:0] dout_q;

  assign A_DOUT = dout_q;

  // Unknown controls or addresses spoil what they could reach, as the silicon would. A write
  // without REN leaves the read data unknown: the kit's own model holds it, but the datasheet does
  // not promise that, so we keep callers from relying on it.
  always @(posedge A_CLK) begin
    if (A_MEN === 1'b1 && A_DLY !== 1'b1) $error("%m: A_DLY must be tied to 1");
    if (A_BIST_EN !== 1'b0) $error("%m: A_BIST_EN must be 0");
    if (A_MEN !== 1'b0 && $isunknown({A_MEN, A_WEN, A_REN, A_ADDR})) begin
      dout_q <= 'x;
      if (A_WEN !== 1'b0) begin
        for (int unsigned word = 0; word < WORDS; word++) array[word] <= 'x;
      end
    end else if (A_MEN) begin
      if (A_WEN) begin
        array[A_ADDR] <= (array[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
        dout_q        <= A_REN ? (array[A_ADDR] & ~A_BM) | (A_DIN & A_BM) : 'x;
      end else if (A_REN) begin
        dout_q <= array[A_ADDR];
      end
    end
  end

  logic unused_bist;
  assign unused_bist = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN,
                         A_BIST_BM};

endmodule
