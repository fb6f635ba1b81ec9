// Top-level testbench of kt_top
module tb_top;
  timeunit 1ps;
  timeprecision 1fs;

  import kt_pkg::*;
  import kt_tb_pkg::*;

  parameter int unsigned FE_LATENCY = FE_LATENCY_DEFAULT;
  parameter logic [COARSE_W-1:0] COARSE_PRESET = '0;
  parameter logic [COUNT_TOP_W-1:0] COUNT_TOP_PRESET = '0;
  parameter int unsigned SPACING_CYCLES = SPACING_LIMIT;

  localparam real PERIOD_PS = 10417.0;

  kt_sys_if sys_if ();

  kt_apb_if apb_if (
    .clk      (sys_if.clk),
    .in_reset (sys_if.in_reset)
  );

  kt_axi_if axi_if (
    .clk      (sys_if.clk),
    .in_reset (sys_if.in_reset)
  );

  kt_fe_if fe_if[NUM_CH] (
    .clk      (sys_if.clk),
    .rst_ni   (sys_if.rst_ni),
    .in_reset (sys_if.in_reset)
  );

  logic [NUM_CH-1:0]             fe_arm;
  logic [NUM_CH-1:0]             fe_fall;
  logic [NUM_CH-1:0]             fe_cal;
  logic [NUM_CH-1:0]             fe_disarm;
  logic [NUM_CH-1:0]             fe_valid;
  logic [NUM_CH-1:0]             fe_empty;
  logic [NUM_CH-1:0][TAPS-1:0]   fe_taps;
  logic [NUM_CH-1:0][GRAY_W-1:0] fe_count;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_fe
    assign fe_if[ch].arm    = fe_arm[ch];
    assign fe_if[ch].fall   = fe_fall[ch];
    assign fe_if[ch].cal    = fe_cal[ch];
    assign fe_if[ch].disarm = fe_disarm[ch];
    assign fe_valid[ch]     = fe_if[ch].valid;
    assign fe_empty[ch]     = fe_if[ch].empty;
    assign fe_taps[ch]      = fe_if[ch].taps;
    assign fe_count[ch]     = fe_if[ch].count;
  end

  kt_top #(
    .FE_LATENCY       (FE_LATENCY),
    .COARSE_PRESET    (COARSE_PRESET),
    .COUNT_TOP_PRESET (COUNT_TOP_PRESET),
    .SPACING_CYCLES   (SPACING_CYCLES)
  ) u_dut (
    .clk_i       (sys_if.clk),
    .rst_ni      (sys_if.rst_ni),
    .psel_i      (apb_if.psel),
    .penable_i   (apb_if.penable),
    .pwrite_i    (apb_if.pwrite),
    .paddr_i     (apb_if.paddr),
    .pwdata_i    (apb_if.pwdata),
    .pstrb_i     (apb_if.pstrb),
    .pprot_i     (apb_if.pprot),
    .pready_o    (apb_if.pready),
    .prdata_o    (apb_if.prdata),
    .pslverr_o   (apb_if.pslverr),
    .irq_o       (apb_if.irq),
    .awvalid_o   (axi_if.awvalid),
    .awready_i   (axi_if.awready),
    .awid_o      (axi_if.awid),
    .awaddr_o    (axi_if.awaddr),
    .awlen_o     (axi_if.awlen),
    .awsize_o    (axi_if.awsize),
    .awburst_o   (axi_if.awburst),
    .awlock_o    (axi_if.awlock),
    .awcache_o   (axi_if.awcache),
    .awprot_o    (axi_if.awprot),
    .wvalid_o    (axi_if.wvalid),
    .wready_i    (axi_if.wready),
    .wdata_o     (axi_if.wdata),
    .wstrb_o     (axi_if.wstrb),
    .wlast_o     (axi_if.wlast),
    .bvalid_i    (axi_if.bvalid),
    .bready_o    (axi_if.bready),
    .bid_i       (axi_if.bid),
    .bresp_i     (axi_if.bresp),
    .fe_arm_o    (fe_arm),
    .fe_fall_o   (fe_fall),
    .fe_cal_o    (fe_cal),
    .fe_disarm_o (fe_disarm),
    .fe_valid_i  (fe_valid),
    .fe_empty_i  (fe_empty),
    .fe_taps_i   (fe_taps),
    .fe_count_i  (fe_count)
  );

  // The FIFO's fill is not seen at the ports, so the streaming target reads it
  // from inside the design. A netlist has no such signal.
`ifndef KT_GATE_LEVEL
  assign sys_if.stream_fifo_fill = int'(u_dut.u_dma.stream_fill);
`else
  assign sys_if.stream_fifo_fill = 0;
`endif

  // clock and power-on reset; rst_ni falls after time 0 so that every
  // asynchronous reset sees its edge
  initial begin
    sys_if.coarse_preset = longint'(COARSE_PRESET);
    sys_if.clk = 1'b0;
    sys_if.rst_ni = 1'b1;
    #100ps;
    sys_if.rst_ni = 1'b0;
  end

  always #(PERIOD_PS / 2.0) sys_if.clk = ~sys_if.clk;

  initial begin
    kt_tb_cfg cfg;
    kt_env    env;
    kt_test   test;
    string    dump;

    cfg = new();
    if (!$value$plusargs("TEST=%s", cfg.test_name)) cfg.test_name = "recip_one";
    if (!$value$plusargs("SEED=%d", cfg.seed)) cfg.seed = 1;
    if ($value$plusargs("FE_DUMP=%s", dump)) cfg.dump_file = dump;
    cfg.fe_latency = FE_LATENCY;
    cfg.coarse_preset = longint'(COARSE_PRESET);
    cfg.count_top_preset = int'(COUNT_TOP_PRESET);
    cfg.spacing_cycles = longint'(SPACING_CYCLES);
    cfg.period_ps = PERIOD_PS;
    process::self().srandom(cfg.seed);

    env = new(cfg, sys_if, apb_if, axi_if);
    env.build(fe_if[0], fe_if[1], fe_if[2], fe_if[3]);
    env.monitor.log_apb = $test$plusargs("APB_LOG");
    env.monitor.log_fe = $test$plusargs("FE_LOG");
    test = kt_test_list_modes::create(cfg.test_name, env);
    if (test == null) test = kt_test_list_ti::create(cfg.test_name, env);
    if (test == null) test = kt_test_list_gate::create(cfg.test_name, env);
    if (test == null) test = kt_test_list_review::create(cfg.test_name, env);
    if (test == null) test = kt_test_list_switch::create(cfg.test_name, env);
    if (test == null) test = kt_test_list_ratio::create(cfg.test_name, env);
    if (test == null) test = kt_test_list_port::create(cfg.test_name, env);
    if (test == null) test = kt_test_list_pairing::create(cfg.test_name, env);
    if (test == null) test = kt_test_list_edges::create(cfg.test_name, env);
    if (test == null) test = kt_test_list_move::create(cfg.test_name, env);
    if (test == null) test = kt_test_list_moved_rules::create(cfg.test_name, env);
    if (test == null) test = kt_test_list_sweep::create(cfg.test_name, env);
    if (test == null) test = kt_test_list_budget::create(cfg.test_name, env);
    if (test == null) test = kt_test_list_new_b::create(cfg.test_name, env);
    if (test == null) test = kt_test_list::create(cfg.test_name, env);
    if (test == null) begin
      env.fail($sformatf("no test named %s", cfg.test_name));
      env.finish();
    end
    $display("TEST %s seed %0d FE_LATENCY %0d COARSE_PRESET 0x%012h COUNT_TOP_PRESET 0x%04h SPACING_CYCLES %0d",
             cfg.test_name, cfg.seed, FE_LATENCY, COARSE_PRESET, COUNT_TOP_PRESET, SPACING_CYCLES);
    env.start();
    env.watchdog(test.budget());
    test.run();
    env.finish();
  end

endmodule
