`include "kt_assert.svh"

// One macro of the kit with BIST off. The kit requires the *_DLY inputs tied high.
`define KT_RAM_1P_MACRO(macro_name) \
  macro_name u_macro ( \
    .A_CLK      (clk_i),  \
    .A_MEN      (select), \
    .A_WEN      (write),  \
    .A_REN      (read),   \
    .A_ADDR     (word),   \
    .A_DIN      (din),    \
    .A_DLY      (1'b1),   \
    .A_DOUT     (dout),   \
    .A_BM       ('1),     \
    .A_BIST_CLK (1'b0),   \
    .A_BIST_EN  (1'b0),   \
    .A_BIST_MEN (1'b0),   \
    .A_BIST_WEN (1'b0),   \
    .A_BIST_REN (1'b0),   \
    .A_BIST_ADDR('0),     \
    .A_BIST_DIN ('0),     \
    .A_BIST_BM  ('0)      \
  );

// Single-port RAM with one read or write per cycle. Arrays above FLOP_BITS_MAX bits are tiled
// from the PDK's single-port SRAM macros, smaller ones are flops. A read gives its data in the
// next cycle and holds it until the next access.
module kt_ram_1p #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 32
) (
  input  logic                     clk_i,
  input  logic                     en_i,
  input  logic                     we_i,
  input  logic [$clog2(DEPTH)-1:0] addr_i,
  input  logic [        WIDTH-1:0] wdata_i,
  output logic [        WIDTH-1:0] rdata_o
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
    logic [       ROW_W-1:0]              row;
    logic [MACRO_ADDR_W-1:0]              word;
    logic [     TILED_W-1:0]              tiled_wdata;
    logic [   ROW_SLOTS-1:0][TILED_W-1:0] tiled_rdata;
    logic [     TILED_W-1:0]              read_row;

    // Rows split the address. The row of the last read selects the read data.
    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] read_row_q;

      assign row = addr_i[ADDR_W-1:MACRO_ADDR_W];

      always_ff @(posedge clk_i) begin
        if (en_i && !we_i) begin
          read_row_q <= row;
        end
      end

      assign read_row = tiled_rdata[read_row_q];

      for (genvar slot = ROWS; slot < ROW_SLOTS; slot++) begin : g_spare
        assign tiled_rdata[slot] = '0;
      end
    end else begin : g_one_row
      assign row      = '0;
      assign read_row = tiled_rdata[0];
    end

    assign word        = MACRO_ADDR_W'(addr_i);
    assign tiled_wdata = TILED_W'(wdata_i);

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      localparam logic [ROW_W-1:0] ROW_INDEX = row_index;

      logic select;

      assign select = en_i && row == ROW_INDEX;

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] din;
        logic [MACRO_WIDTH-1:0] dout;
        logic                   write;
        logic                   read;

        assign din = tiled_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign write = select && we_i;
        assign read = select && !we_i;

        assign tiled_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH] = dout;

        if (MACRO_DEPTH == 256) begin : g_256x32
          `KT_RAM_1P_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist)
        end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 16) begin : g_512x16
          `KT_RAM_1P_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist)
        end else if (MACRO_DEPTH == 512) begin : g_512x32
          `KT_RAM_1P_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist)
        end else if (MACRO_WIDTH == 16) begin : g_1024x16
          `KT_RAM_1P_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist)
        end else begin : g_1024x32
          `KT_RAM_1P_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist)
        end
      end
    end

    // The macros' clock-to-output time at the slow corner is 5.1 ns (256 words) to 7.4 ns (1024
    // words) by the kit's Liberty files, so callers register the read data before any logic.
    assign rdata_o = read_row[WIDTH-1:0];

    if (TILED_W > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^read_row[TILED_W-1:WIDTH];
    end
  end else begin : g_flops
    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        memory_q[addr_i] <= wdata_i;
      end
      if (en_i && !we_i) begin
        rdata_q <= memory_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // The wrapper has no reset, so this check runs from the first edge and passes an unknown enable.
  `KT_ASSERT(access_known, en_i === 1'b1 |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)

endmodule

`undef KT_RAM_1P_MACRO
