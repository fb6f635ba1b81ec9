`include "kt_assert.svh"

// Fine tables of the four channels, lookup side
module kt_calib
  import kt_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic     [NUM_CH-1:0]             lookup_valid_i,
  input  logic     [NUM_CH-1:0][CODE_W-1:0] lookup_code_i,
  output kt_fine_t [NUM_CH-1:0]             lookup_o,
  input  logic     [NUM_CH-1:0]             cal_valid_i,
  input  logic     [NUM_CH-1:0][CODE_W-1:0] cal_code_i
);

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_channel
    // Swap and table load stay idle until the table builder drives them.
    kt_calib_lookup u_lookup (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_valid_i(lookup_valid_i[ch]),
      .lookup_code_i (lookup_code_i[ch]),
      .lookup_o      (lookup_o[ch]),
      .swap_i        (1'b0),
      .swap_top_i    ('0),
      .table_write_i (1'b0),
      .table_code_i  ('0),
      .table_data_i  ('0)
    );
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_check
    `KT_ASSERT(code_in_range, lookup_valid_i[ch] |-> lookup_code_i[ch] <= CODE_W'(TAPS))
  end

  // Calibration codes are taken and dropped until the histogram is built.
  logic unused_cal;
  assign unused_cal = ^{cal_valid_i, cal_code_i};

endmodule
