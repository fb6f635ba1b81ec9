// Unit testbench of kt_capture and kt_calib
module tb_kt_capture;
  import kt_pkg::*;
  import tb_kt_capture_pkg::*;

  // two capture channels: the default macro latency with both count presets
  // near their wraps and a short spacing limit, and a one-cycle latency with
  // the product's spacing limit
  localparam int unsigned FE_LATENCY_A = 4;
  localparam logic [COUNT_TOP_W-1:0] COUNT_TOP_A = 16'hFFFF;
  localparam int unsigned SPACING_A = 200;
  localparam logic [COARSE_W-1:0] COARSE_A = 48'hFFFF_FFFF_FF00;
  localparam int unsigned FE_LATENCY_B = 1;
  localparam logic [COUNT_TOP_W-1:0] COUNT_TOP_B = 16'h0123;
  localparam logic [COARSE_W-1:0] COARSE_B = '0;
  localparam longint unsigned TIME_LIMIT = 64'd50_000_000;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tb_kt_capture_if bus_a (.clk(clk));
  tb_kt_capture_if bus_b (.clk(clk));
  tb_kt_calib_if calib_bus (.clk(clk));

  // coarse counts, as the timebase keeps them, and a preset for the borrow tests
  always_ff @(posedge clk or negedge bus_a.rst_n) begin
    if (!bus_a.rst_n) begin
      bus_a.coarse <= COARSE_A;
    end else if (bus_a.coarse_load) begin
      bus_a.coarse <= bus_a.coarse_value;
    end else begin
      bus_a.coarse <= bus_a.coarse + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge bus_b.rst_n) begin
    if (!bus_b.rst_n) begin
      bus_b.coarse <= COARSE_B;
    end else if (bus_b.coarse_load) begin
      bus_b.coarse <= bus_b.coarse_value;
    end else begin
      bus_b.coarse <= bus_b.coarse + 1'b1;
    end
  end

  kt_capture #(
    .FE_LATENCY      (FE_LATENCY_A),
    .COUNT_TOP_PRESET(COUNT_TOP_A),
    .SPACING_CYCLES  (SPACING_A)
  ) dut_a (
    .clk_i      (clk),
    .rst_ni     (bus_a.rst_n),
    .coarse_i   (bus_a.coarse),
    .tag_valid_i(bus_a.tag_valid),
    .tag_i      (bus_a.tag),
    .fe_valid_i (bus_a.fe_valid),
    .fe_empty_i (bus_a.fe_empty),
    .fe_taps_i  (bus_a.fe_taps),
    .fe_count_i (bus_a.fe_count),
    .response_o (bus_a.response),
    .cap_valid_o(bus_a.cap_valid),
    .cap_o      (bus_a.cap),
    .cal_valid_o(bus_a.cal_valid),
    .cal_hit_o  (bus_a.cal_hit),
    .cal_code_o (bus_a.cal_code)
  );

  kt_capture #(
    .FE_LATENCY      (FE_LATENCY_B),
    .COUNT_TOP_PRESET(COUNT_TOP_B)
  ) dut_b (
    .clk_i      (clk),
    .rst_ni     (bus_b.rst_n),
    .coarse_i   (bus_b.coarse),
    .tag_valid_i(bus_b.tag_valid),
    .tag_i      (bus_b.tag),
    .fe_valid_i (bus_b.fe_valid),
    .fe_empty_i (bus_b.fe_empty),
    .fe_taps_i  (bus_b.fe_taps),
    .fe_count_i (bus_b.fe_count),
    .response_o (bus_b.response),
    .cap_valid_o(bus_b.cap_valid),
    .cap_o      (bus_b.cap),
    .cal_valid_o(bus_b.cal_valid),
    .cal_hit_o  (bus_b.cal_hit),
    .cal_code_o (bus_b.cal_code)
  );

  // calibration engine outputs that this testbench does not check
  logic           [NUM_CH-1:0] unused_want;
  kt_cal_status_t              unused_status;
  logic                        unused_done;
  logic                        unused_fail;
  logic                        unused_bank;
  logic                        unused_calibrated;

  kt_calib dut_calib (
    .clk_i         (clk),
    .rst_ni        (calib_bus.rst_n),
    .lookup_valid_i(calib_bus.lookup_valid),
    .lookup_code_i (calib_bus.lookup_code),
    .lookup_o      (calib_bus.lookup),
    .global_cfg_i  ('0),
    .active_cfg_i  ('0),
    .cal_valid_i   (calib_bus.cal_valid),
    .cal_hit_i     ('0),
    .cal_code_i    (calib_bus.cal_code),
    .cal_want_o    (unused_want),
    .cal_armed_i   ('0),
    .cal_abort_i   ('0),
    .cal_status_o  (unused_status),
    .cal_done_o    (unused_done),
    .cal_fail_o    (unused_fail)
  );

  kt_calib_lookup dut_table (
    .clk_i         (clk),
    .rst_ni        (calib_bus.table_rst_n),
    .lookup_valid_i(calib_bus.table_lookup_valid),
    .lookup_code_i (calib_bus.table_lookup_code),
    .lookup_o      (calib_bus.table_lookup),
    .swap_i        (calib_bus.swap),
    .swap_top_i    (calib_bus.swap_top),
    .table_write_i (calib_bus.table_write),
    .table_code_i  (calib_bus.table_code),
    .table_data_i  (calib_bus.table_data),
    .bank_o        (unused_bank),
    .calibrated_o  (unused_calibrated)
  );

  initial begin
    capture_env  env_a;
    capture_env  env_b;
    calib_check  calib;
    int unsigned items;

    if (!$value$plusargs("items=%d", items)) begin
      items = 400;
    end
    env_a = new("fe4", bus_a, FE_LATENCY_A, COUNT_TOP_A, SPACING_A, items);
    env_b = new("fe1", bus_b, FE_LATENCY_B, COUNT_TOP_B, SPACING_LIMIT, items);
    calib = new(calib_bus);

    fork
      env_a.run();
      env_b.run();
      calib.run();
    join

    env_a.coverage_check();
    env_b.coverage_check();
    $display("RESULT kt_capture checks=%0d errors=%0d", tb_report::checks, tb_report::errors);
    if (tb_report::errors != 0) begin
      $error("kt_capture unit test failed");
    end
    $finish;
  end

  initial begin
    #(TIME_LIMIT);
    $display("RESULT kt_capture checks=%0d errors=%0d", tb_report::checks, tb_report::errors + 1);
    $fatal(1, "kt_capture unit test timed out");
  end

endmodule
