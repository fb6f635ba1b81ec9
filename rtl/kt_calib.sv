`include "kt_assert.svh"

// Fine tables of the four channels and the calibration engine that rebuilds them
module kt_calib
  import kt_pkg::*;
(
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  logic           [NUM_CH-1:0]             lookup_valid_i,
  input  logic           [NUM_CH-1:0][CODE_W-1:0] lookup_code_i,
  output kt_fine_t       [NUM_CH-1:0]             lookup_o,
  input  kt_global_cfg_t                          global_cfg_i,
  input  kt_ch_cfg_t     [NUM_CH-1:0]             active_cfg_i,
  input  logic           [NUM_CH-1:0]             cal_valid_i,
  input  logic           [NUM_CH-1:0]             cal_hit_i,
  input  logic           [NUM_CH-1:0][CODE_W-1:0] cal_code_i,
  output logic           [NUM_CH-1:0]             cal_want_o,
  input  logic           [NUM_CH-1:0]             cal_armed_i,
  input  logic           [NUM_CH-1:0]             cal_abort_i,
  output kt_cal_status_t                          cal_status_o,
  output logic                                    cal_done_o,
  output logic                                    cal_fail_o
);

  localparam int unsigned BIN_W = $clog2(TAPS);

  logic            [ NUM_CH-1:0] running;
  logic            [   CH_W-1:0] channel;
  logic                          table_write;
  logic            [  BIN_W-1:0] table_code;
  logic            [TABLE_W-1:0] table_data;
  logic                          swap;
  logic            [  BIN_W-1:0] swap_top;
  logic                          busy;
  kt_cal_outcome_e               outcome;
  logic            [ NUM_CH-1:0] failed;
  logic            [ NUM_CH-1:0] bank;
  logic            [ NUM_CH-1:0] calibrated;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_running
    assign running[ch] = active_cfg_i[ch].enable;
  end

  // runs
  kt_calib_run u_run (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .global_cfg_i (global_cfg_i),
    .running_i    (running),
    .cal_valid_i  (cal_valid_i),
    .cal_hit_i    (cal_hit_i),
    .cal_code_i   (cal_code_i),
    .cal_abort_i  (cal_abort_i),
    .cal_want_o   (cal_want_o),
    .channel_o    (channel),
    .table_write_o(table_write),
    .table_code_o (table_code),
    .table_data_o (table_data),
    .swap_o       (swap),
    .swap_top_o   (swap_top),
    .busy_o       (busy),
    .outcome_o    (outcome),
    .failed_o     (failed),
    .done_o       (cal_done_o),
    .fail_o       (cal_fail_o)
  );

  // tables and lookups
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_channel
    logic selected;

    assign selected = channel == CH_W'(ch);

    kt_calib_lookup u_lookup (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_valid_i(lookup_valid_i[ch]),
      .lookup_code_i (lookup_code_i[ch]),
      .lookup_o      (lookup_o[ch]),
      .swap_i        (swap && selected),
      .swap_top_i    (swap_top),
      .table_write_i (table_write && selected),
      .table_code_i  (table_code),
      .table_data_i  (table_data),
      .bank_o        (bank[ch]),
      .calibrated_o  (calibrated[ch])
    );
  end

  always_comb begin
    cal_status_o            = '0;
    cal_status_o.busy       = busy;
    cal_status_o.channel    = channel;
    cal_status_o.outcome    = outcome;
    cal_status_o.failed     = failed;
    cal_status_o.bank       = bank;
    cal_status_o.calibrated = calibrated;
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_check
    `KT_ASSERT(code_in_range, lookup_valid_i[ch] |-> lookup_code_i[ch] <= CODE_W'(TAPS))
  end

  // The run counts hits, not arms, so the arm reports are not needed here.
  logic unused_armed;
  assign unused_armed = ^cal_armed_i;

endmodule
