`include "kt_assert.svh"

// Fine-value lookup of one channel. Both table banks share one two-port RAM at address
// {bank, code}, where port A serves lookups and port B loads the idle bank. Until a table has
// been swapped in, the nominal linear value is returned and the RAM is never read. A lookup in
// cycle k answers in cycle k + 2 (LOOKUP_LATENCY).
module kt_calib_lookup
  import kt_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        lookup_valid_i,
  input  logic     [      CODE_W-1:0] lookup_code_i,
  output kt_fine_t                    lookup_o,
  input  logic                        swap_i,
  input  logic     [$clog2(TAPS)-1:0] swap_top_i,
  input  logic                        table_write_i,
  input  logic     [$clog2(TAPS)-1:0] table_code_i,
  input  logic     [     TABLE_W-1:0] table_data_i,
  output logic                        bank_o,
  output logic                        calibrated_o
);

  localparam int unsigned TABLE_DEPTH = 2 * TAPS;
  localparam int unsigned TABLE_ADDR_W = $clog2(TABLE_DEPTH);
  localparam int unsigned TAP_INDEX_W = $clog2(TAPS);
  localparam int unsigned PRODUCT_W = CODE_W + $clog2(NOMINAL_STEP + 1);
  localparam logic [PRODUCT_W-1:0] STEP = PRODUCT_W'(NOMINAL_STEP);
  localparam logic [PRODUCT_W-1:0] PERIOD = PRODUCT_W'(FULL_PERIOD);
  localparam logic [FINE_W-1:0] FINE_PERIOD = FINE_W'(FULL_PERIOD);

  logic                        bank_q;
  logic                        calibrated_q;
  logic     [ TAP_INDEX_W-1:0] top_q;

  logic                        above_top;
  logic                        read;
  logic     [TABLE_ADDR_W-1:0] read_addr;
  logic     [TABLE_ADDR_W-1:0] write_addr;
  logic     [     TABLE_W-1:0] read_data;
  logic     [     TABLE_W-1:0] idle_data;

  logic                        valid_q;
  logic     [      CODE_W-1:0] code_q;
  logic                        bank_used_q;
  logic                        calibrated_used_q;
  logic                        above_top_q;

  logic     [   PRODUCT_W-1:0] nominal;
  kt_fine_t                    fine;

  // bank select and table state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q       <= 1'b0;
      calibrated_q <= 1'b0;
      top_q        <= '0;
    end else if (swap_i) begin
      bank_q       <= !bank_q;
      calibrated_q <= 1'b1;
      top_q        <= swap_top_i;
    end
  end

  // table read
  assign above_top  = lookup_code_i[TAP_INDEX_W] || lookup_code_i[TAP_INDEX_W-1:0] > top_q;
  assign read       = lookup_valid_i && calibrated_q && !above_top;
  assign read_addr  = {bank_q, lookup_code_i[TAP_INDEX_W-1:0]};
  assign write_addr = {!bank_q, table_code_i};

  kt_ram_2p #(
    .DEPTH(TABLE_DEPTH),
    .WIDTH(TABLE_W)
  ) u_table (
    .clk_i    (clk_i),
    .a_en_i   (read),
    .a_we_i   (1'b0),
    .a_addr_i (read_addr),
    .a_wdata_i('0),
    .a_rdata_o(read_data),
    .b_en_i   (table_write_i),
    .b_we_i   (1'b1),
    .b_addr_i (write_addr),
    .b_wdata_i(table_data_i),
    .b_rdata_o(idle_data)
  );

  // The bank and table state travel with the lookup, so a swap in the lookup's own
  // cycle leaves it on the old bank.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= lookup_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_i) begin
      code_q            <= lookup_code_i;
      bank_used_q       <= bank_q;
      calibrated_used_q <= calibrated_q;
      above_top_q       <= above_top;
    end
  end

  // fine value
  assign nominal = PRODUCT_W'(code_q) * STEP;

  always_comb begin
    fine.bank = bank_used_q;
    if (!calibrated_used_q) begin
      fine.uncal = 1'b1;
      fine.clamp = nominal >= PERIOD;
      fine.fine  = fine.clamp ? FINE_PERIOD : FINE_W'(nominal);
    end else begin
      fine.uncal = 1'b0;
      fine.clamp = above_top_q;
      fine.fine  = above_top_q ? FINE_PERIOD : FINE_W'(read_data);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_o <= '0;
    end else if (valid_q) begin
      lookup_o <= fine;
    end
  end

  assign bank_o       = bank_q;
  assign calibrated_o = calibrated_q;

  logic unused_idle_data;
  assign unused_idle_data = ^idle_data;

`ifndef SYNTHESIS
  logic table_hit;
  assign table_hit = valid_q && calibrated_used_q && !above_top_q;
`endif

  `KT_ASSERT(table_entry_written, table_hit |-> !$isunknown(read_data))

endmodule
