`include "kt_assert.svh"

// Time-shared limb multiplier of the final arithmetic.
// One row per cycle multiplies every limb of x by the lowest remaining limb of
// y, as four products of half limbs that the next stage joins, and the stage
// after that adds the row into a window of narrow column sums that slides up one
// limb per row. After the last row the column sums are resolved into the
// product, one limb per cycle.
module kt_fin_mul #(
  parameter int unsigned LIMB_W = 16,
  parameter int unsigned LIMBS  = 4
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      start_i,
  input  logic [  LIMBS*LIMB_W-1:0] x_i,
  input  logic [  LIMBS*LIMB_W-1:0] y_i,
  output logic                      done_o,
  output logic [2*LIMBS*LIMB_W-1:0] product_o
);

  localparam int unsigned OPERAND_W = LIMBS * LIMB_W;
  localparam int unsigned PROD_W = 2 * OPERAND_W;
  localparam int unsigned COLUMNS = 2 * LIMBS;
  localparam int unsigned GROWTH_W = $clog2(COLUMNS);
  localparam int unsigned COLUMN_W = LIMB_W + GROWTH_W;
  localparam int unsigned HALF_W = LIMB_W / 2;
  localparam int unsigned HALVES = 2;
  localparam int unsigned PIECE_W = LIMB_W;
  localparam int unsigned PIECE_COLUMNS = PIECE_W / LIMB_W;
  localparam int unsigned PIECES = PROD_W / PIECE_W;
  localparam int unsigned ROW_W = $clog2(LIMBS);
  localparam int unsigned PIECE_IDX_W = (PIECES > 1) ? $clog2(PIECES) : 1;

  typedef enum logic [1:0] {
    MUL_IDLE,
    MUL_ROWS,
    MUL_DRAIN,
    MUL_RESOLVE
  } mul_state_e;

  if (PROD_W % PIECE_W != 0 || PIECE_W % LIMB_W != 0 || LIMB_W % 2 != 0) begin : g_width_check
    $error("kt_fin_mul: the product must split into pieces of whole limbs of an even width");
  end

  mul_state_e                                           state_q;
  logic       [      ROW_W-1:0]                         row_q;
  logic       [PIECE_IDX_W-1:0]                         piece_q;
  logic                                                 carry_q;
  logic       [   GROWTH_W-1:0]                         spill_q;
  logic                                                 done_q;
  logic                                                 quarter_valid_q;
  logic                                                 quarter_last_q;
  logic                                                 partial_valid_q;
  logic                                                 partial_last_q;

  logic       [     LIMB_W-1:0]                         x_limb_q        [  LIMBS];
  logic       [     LIMB_W-1:0]                         y_limb_q        [  LIMBS];
  logic       [     LIMB_W-1:0]                         y_factor_q      [  LIMBS];
  logic       [     HALVES-1:0][HALVES-1:0][LIMB_W-1:0] quarter_q       [  LIMBS];
  logic       [   2*LIMB_W-1:0]                         partial_q       [  LIMBS];
  logic       [   COLUMN_W-1:0]                         window_q        [LIMBS+1];
  logic       [   COLUMN_W-1:0]                         column_q        [COLUMNS];
  logic       [     PROD_W-1:0]                         product_q;

  logic                                                 load;
  logic                                                 add_row;
  logic                                                 last_row;
  logic       [   COLUMN_W-1:0]                         row_share       [LIMBS+1];
  logic       [   COLUMN_W-1:0]                         window_sum      [LIMBS+1];
  logic       [    PIECE_W-1:0]                         low_piece;
  logic       [    PIECE_W-1:0]                         high_piece;
  logic       [      PIECE_W:0]                         piece_sum;

  assign load     = (state_q == MUL_IDLE) && start_i;
  assign add_row  = partial_valid_q;
  assign last_row = partial_valid_q && partial_last_q;

  // sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= MUL_IDLE;
      row_q           <= '0;
      piece_q         <= '0;
      done_q          <= 1'b0;
      quarter_valid_q <= 1'b0;
      quarter_last_q  <= 1'b0;
      partial_valid_q <= 1'b0;
      partial_last_q  <= 1'b0;
    end else begin
      done_q          <= 1'b0;
      quarter_valid_q <= (state_q == MUL_ROWS);
      quarter_last_q  <= (state_q == MUL_ROWS) && (row_q == ROW_W'(LIMBS - 1));
      partial_valid_q <= quarter_valid_q;
      partial_last_q  <= quarter_last_q;
      unique case (state_q)
        MUL_IDLE: begin
          row_q   <= '0;
          piece_q <= '0;
          if (start_i) state_q <= MUL_ROWS;
        end
        MUL_ROWS: begin
          row_q <= row_q + 1'b1;
          if (row_q == ROW_W'(LIMBS - 1)) state_q <= MUL_DRAIN;
        end
        MUL_DRAIN: begin
          if (last_row) state_q <= MUL_RESOLVE;
        end
        MUL_RESOLVE: begin
          piece_q <= piece_q + 1'b1;
          if (piece_q == PIECE_IDX_W'(PIECES - 1)) begin
            state_q <= MUL_IDLE;
            done_q  <= 1'b1;
          end
        end
        default: state_q <= MUL_IDLE;
      endcase
    end
  end

  // operands and the multiplier array
  // y shifts down one limb per row. Every multiplier has its own copy of the
  // current y limb, which keeps the fan-out off the multiply path.
  always_ff @(posedge clk_i) begin
    if (load) begin
      for (int limb = 0; limb < LIMBS; limb++) begin
        x_limb_q[limb]   <= x_i[limb*LIMB_W+:LIMB_W];
        y_limb_q[limb]   <= y_i[limb*LIMB_W+:LIMB_W];
        y_factor_q[limb] <= y_i[LIMB_W-1:0];
      end
    end else if (state_q == MUL_ROWS) begin
      for (int limb = 0; limb + 1 < LIMBS; limb++) begin
        y_limb_q[limb] <= y_limb_q[limb+1];
      end
      y_limb_q[LIMBS-1] <= '0;
      for (int limb = 0; limb < LIMBS; limb++) begin
        y_factor_q[limb] <= (LIMBS > 1) ? y_limb_q[1] : '0;
      end
    end
    // quarter_q[l][i][j] is half i of x limb l times half j of the y limb
    if (state_q == MUL_ROWS) begin
      for (int limb = 0; limb < LIMBS; limb++) begin
        for (int x_half = 0; x_half < HALVES; x_half++) begin
          for (int y_half = 0; y_half < HALVES; y_half++) begin
            quarter_q[limb][x_half][y_half] <= x_limb_q[limb][x_half*HALF_W+:HALF_W]
                                             * y_factor_q[limb][y_half*HALF_W+:HALF_W];
          end
        end
      end
    end
    if (quarter_valid_q) begin
      for (int limb = 0; limb < LIMBS; limb++) begin
        partial_q[limb] <= (2 * LIMB_W)'(quarter_q[limb][0][0])
                         + ((2 * LIMB_W)'(quarter_q[limb][0][1]) << HALF_W)
                         + ((2 * LIMB_W)'(quarter_q[limb][1][0]) << HALF_W)
                         + ((2 * LIMB_W)'(quarter_q[limb][1][1]) << LIMB_W);
      end
    end
  end

  // column sums
  // Window column k of a row takes the low half of partial k and the high half
  // of partial k-1. Column 0 of the window is final after its row and moves
  // into the product columns, and the rest slide down by one.
  always_comb begin
    for (int column = 0; column <= LIMBS; column++) begin
      row_share[column] = '0;
      if (column < LIMBS) row_share[column] = COLUMN_W'(partial_q[column][LIMB_W-1:0]);
      if (column > 0) begin
        row_share[column] = row_share[column] + COLUMN_W'(partial_q[column-1][2*LIMB_W-1:LIMB_W]);
      end
      window_sum[column] = window_q[column] + row_share[column];
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      for (int column = 0; column <= LIMBS; column++) window_q[column] <= '0;
    end else if (add_row) begin
      for (int column = 0; column < LIMBS; column++) window_q[column] <= window_sum[column+1];
      window_q[LIMBS] <= '0;
    end

    // product columns
    // Finished ones enter at the top during the rows, the rest of the window
    // joins after the last row, and resolution shifts them down.
    if (add_row) begin
      for (int column = 0; column + 1 < LIMBS; column++) column_q[column] <= column_q[column+1];
      column_q[LIMBS-1] <= window_sum[0];
      if (last_row) begin
        for (int column = 0; column < LIMBS; column++) begin
          column_q[LIMBS+column] <= window_sum[column+1];
        end
      end
    end else if (state_q == MUL_RESOLVE) begin
      for (int column = 0; column < COLUMNS; column++) begin
        if (column + PIECE_COLUMNS < COLUMNS) column_q[column] <= column_q[column+PIECE_COLUMNS];
        else column_q[column] <= '0;
      end
    end
  end

  // carry resolution
  // The bits of a column above one limb belong to the next column, and those
  // of the piece's top column spill into the next piece.
  always_comb begin
    low_piece  = '0;
    high_piece = '0;
    for (int column = 0; column < PIECE_COLUMNS; column++) begin
      low_piece[column*LIMB_W+:LIMB_W] = column_q[column][LIMB_W-1:0];
      if (column + 1 < PIECE_COLUMNS) begin
        high_piece[(column+1)*LIMB_W+:GROWTH_W] = column_q[column][COLUMN_W-1:LIMB_W];
      end
    end
    high_piece[GROWTH_W-1:0] = spill_q;
  end

  assign piece_sum = {1'b0, low_piece} + {1'b0, high_piece} + {{PIECE_W{1'b0}}, carry_q};

  always_ff @(posedge clk_i) begin
    if (state_q != MUL_RESOLVE) begin
      carry_q <= 1'b0;
      spill_q <= '0;
    end else begin
      carry_q   <= piece_sum[PIECE_W];
      spill_q   <= column_q[PIECE_COLUMNS-1][COLUMN_W-1:LIMB_W];
      product_q <= {piece_sum[PIECE_W-1:0], product_q[PROD_W-1:PIECE_W]};
    end
  end

  assign done_o    = done_q;
  assign product_o = product_q;

`ifndef SYNTHESIS
  logic last_piece;
  logic top_column_clear;
  assign last_piece = state_q == MUL_RESOLVE && piece_q == PIECE_IDX_W'(PIECES - 1);
  assign top_column_clear = column_q[PIECE_COLUMNS-1][COLUMN_W-1:LIMB_W] == '0
                          && !piece_sum[PIECE_W];
`endif

  // The top column never carries, because the product fits in PROD_W bits.
  `KT_ASSERT(top_column_fits, last_piece |-> top_column_clear)
  `KT_ASSERT(start_when_idle, start_i |-> (state_q == MUL_IDLE))

endmodule
