`include "kt_assert.svh"

// One macro of the kit with BIST off. The kit requires the *_DLY inputs tied high.
`define KT_RAM_2P_MACRO(macro_name) \
  macro_name u_macro ( \
    .A_CLK      (clk_i),    \
    .A_MEN      (a_select), \
    .A_WEN      (a_write),  \
    .A_REN      (a_read),   \
    .A_ADDR     (a_word),   \
    .A_DIN      (a_din),    \
    .A_DLY      (1'b1),     \
    .A_DOUT     (a_dout),   \
    .A_BM       ('1),       \
    .A_BIST_CLK (1'b0),     \
    .A_BIST_EN  (1'b0),     \
    .A_BIST_MEN (1'b0),     \
    .A_BIST_WEN (1'b0),     \
    .A_BIST_REN (1'b0),     \
    .A_BIST_ADDR('0),       \
    .A_BIST_DIN ('0),       \
    .A_BIST_BM  ('0),       \
    .B_CLK      (clk_i),    \
    .B_MEN      (b_select), \
    .B_WEN      (b_write),  \
    .B_REN      (b_read),   \
    .B_ADDR     (b_word),   \
    .B_DIN      (b_din),    \
    .B_DLY      (1'b1),     \
    .B_DOUT     (b_dout),   \
    .B_BM       ('1),       \
    .B_BIST_CLK (1'b0),     \
    .B_BIST_EN  (1'b0),     \
    .B_BIST_MEN (1'b0),     \
    .B_BIST_WEN (1'b0),     \
    .B_BIST_REN (1'b0),     \
    .B_BIST_ADDR('0),       \
    .B_BIST_DIN ('0),       \
    .B_BIST_BM  ('0)        \
  );

// Two-port RAM with one read or write per port and cycle. Arrays above FLOP_BITS_MAX bits are
// tiled from the PDK's two-port SRAM macros, smaller ones are flops. A read gives its data in the
// next cycle and holds it until that port's next access. A write on one port with an access of
// the same word on the other port in the same cycle has an undefined outcome, so callers avoid it.
module kt_ram_2p #(
  parameter int unsigned DEPTH = 512,
  parameter int unsigned WIDTH = 16
) (
  input  logic                     clk_i,
  input  logic                     a_en_i,
  input  logic                     a_we_i,
  input  logic [$clog2(DEPTH)-1:0] a_addr_i,
  input  logic [        WIDTH-1:0] a_wdata_i,
  output logic [        WIDTH-1:0] a_rdata_o,
  input  logic                     b_en_i,
  input  logic                     b_we_i,
  input  logic [$clog2(DEPTH)-1:0] b_addr_i,
  input  logic [        WIDTH-1:0] b_wdata_i,
  output logic [        WIDTH-1:0] b_rdata_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_BITS_MAX = 4096;

  // macro shape: 256, 512 or 1024 words, 16 bits wide where the kit offers it, else 32
  localparam int unsigned MACRO_DEPTH = DEPTH <= 256 ? 256 : DEPTH <= 512 ? 512 : 1024;
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH >= 512 && WIDTH <= 16) ? 16 : 32;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = ROWS > 1 ? ADDR_W - MACRO_ADDR_W : 1;
  localparam int unsigned ROW_SLOTS = ROWS > 1 ? 1 << ROW_W : 1;
  localparam int unsigned TILED_W = COLUMNS * MACRO_WIDTH;

  if (DEPTH * WIDTH > FLOP_BITS_MAX) begin : g_macro
    logic [       ROW_W-1:0]              a_row;
    logic [       ROW_W-1:0]              b_row;
    logic [MACRO_ADDR_W-1:0]              a_word;
    logic [MACRO_ADDR_W-1:0]              b_word;
    logic [     TILED_W-1:0]              a_tiled_wdata;
    logic [     TILED_W-1:0]              b_tiled_wdata;
    logic [   ROW_SLOTS-1:0][TILED_W-1:0] a_tiled_rdata;
    logic [   ROW_SLOTS-1:0][TILED_W-1:0] b_tiled_rdata;
    logic [     TILED_W-1:0]              a_read_row;
    logic [     TILED_W-1:0]              b_read_row;

    // Rows split the address. The row of a port's last read selects its read data.
    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] a_read_row_q;
      logic [ROW_W-1:0] b_read_row_q;

      assign a_row = a_addr_i[ADDR_W-1:MACRO_ADDR_W];
      assign b_row = b_addr_i[ADDR_W-1:MACRO_ADDR_W];

      always_ff @(posedge clk_i) begin
        if (a_en_i && !a_we_i) begin
          a_read_row_q <= a_row;
        end
        if (b_en_i && !b_we_i) begin
          b_read_row_q <= b_row;
        end
      end

      assign a_read_row = a_tiled_rdata[a_read_row_q];
      assign b_read_row = b_tiled_rdata[b_read_row_q];

      for (genvar slot = ROWS; slot < ROW_SLOTS; slot++) begin : g_spare
        assign a_tiled_rdata[slot] = '0;
        assign b_tiled_rdata[slot] = '0;
      end
    end else begin : g_one_row
      assign a_row      = '0;
      assign b_row      = '0;
      assign a_read_row = a_tiled_rdata[0];
      assign b_read_row = b_tiled_rdata[0];
    end

    assign a_word        = MACRO_ADDR_W'(a_addr_i);
    assign b_word        = MACRO_ADDR_W'(b_addr_i);

    assign a_tiled_wdata = TILED_W'(a_wdata_i);
    assign b_tiled_wdata = TILED_W'(b_wdata_i);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      localparam logic [ROW_W-1:0] ROW_INDEX = row;

      logic a_select;
      logic b_select;

      assign a_select = a_en_i && a_row == ROW_INDEX;
      assign b_select = b_en_i && b_row == ROW_INDEX;

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] a_din;
        logic [MACRO_WIDTH-1:0] b_din;
        logic [MACRO_WIDTH-1:0] a_dout;
        logic [MACRO_WIDTH-1:0] b_dout;
        logic                   a_write;
        logic                   a_read;
        logic                   b_write;
        logic                   b_read;

        assign a_din = a_tiled_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign b_din = b_tiled_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign a_write = a_select && a_we_i;
        assign a_read = a_select && !a_we_i;
        assign b_write = b_select && b_we_i;
        assign b_read = b_select && !b_we_i;

        assign a_tiled_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH] = a_dout;
        assign b_tiled_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH] = b_dout;

        if (MACRO_DEPTH == 256) begin : g_256x32
          `KT_RAM_2P_MACRO(RM_IHPSG13_2P_256x32_c2_bm_bist)
        end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 16) begin : g_512x16
          `KT_RAM_2P_MACRO(RM_IHPSG13_2P_512x16_c2_bm_bist)
        end else if (MACRO_DEPTH == 512) begin : g_512x32
          `KT_RAM_2P_MACRO(RM_IHPSG13_2P_512x32_c2_bm_bist)
        end else if (MACRO_WIDTH == 16) begin : g_1024x16
          `KT_RAM_2P_MACRO(RM_IHPSG13_2P_1024x16_c2_bm_bist)
        end else begin : g_1024x32
          `KT_RAM_2P_MACRO(RM_IHPSG13_2P_1024x32_c2_bm_bist)
        end
      end
    end

    // The macros' clock-to-output time at the slow corner is 5.1 ns (256 words) to 7.4 ns (1024
    // words) by the kit's Liberty files, so callers register the read data before any logic.
    assign a_rdata_o = a_read_row[WIDTH-1:0];
    assign b_rdata_o = b_read_row[WIDTH-1:0];

    if (TILED_W > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^{a_read_row[TILED_W-1:WIDTH], b_read_row[TILED_W-1:WIDTH]};
    end
  end else begin : g_flops
    logic [WIDTH-1:0] memory_q  [DEPTH];
    logic [WIDTH-1:0] a_rdata_q;
    logic [WIDTH-1:0] b_rdata_q;

    always_ff @(posedge clk_i) begin
      if (a_en_i && a_we_i) begin
        memory_q[a_addr_i] <= a_wdata_i;
      end
      if (b_en_i && b_we_i) begin
        memory_q[b_addr_i] <= b_wdata_i;
      end
      if (a_en_i && !a_we_i) begin
        a_rdata_q <= memory_q[a_addr_i];
      end
      if (b_en_i && !b_we_i) begin
        b_rdata_q <= memory_q[b_addr_i];
      end
    end

    assign a_rdata_o = a_rdata_q;
    assign b_rdata_o = b_rdata_q;
  end

  // The wrapper has no reset, so these checks run from the first edge and pass an unknown enable.
  `KT_ASSERT(a_access_known, a_en_i === 1'b1 |-> !$isunknown({a_we_i, a_addr_i}), clk_i, 1'b1)
  `KT_ASSERT(b_access_known, b_en_i === 1'b1 |-> !$isunknown({b_we_i, b_addr_i}), clk_i, 1'b1)

  // one word on both ports with a write among them
  `KT_ASSERT(no_collision,
             (a_en_i && b_en_i && (a_we_i || b_we_i) && a_addr_i == b_addr_i) !== 1'b1, clk_i, 1'b1)

endmodule

`undef KT_RAM_2P_MACRO
