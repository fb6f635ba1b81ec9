// Unit testbench of kt_timebase: three DUTs that differ in latency and coarse preset
module tb_kt_timebase;
  import kt_pkg::*;
  import tb_kt_timebase_pkg::*;

  localparam int unsigned LATENCY_A = 4;
  localparam int unsigned LATENCY_B = 0;
  localparam int unsigned LATENCY_C = 7;
  localparam logic [COARSE_W-1:0] PRESET_A = 48'hFFFF_FFFF_F448;
  localparam logic [COARSE_W-1:0] PRESET_B = 48'h0000_12FF_FFFF;
  localparam logic [COARSE_W-1:0] PRESET_C = 48'h7FFF_FFFF_FF00;
  localparam int unsigned RANDOM_COMMITS = 60;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  tb_kt_timebase_if if_a (.clk(clk));
  tb_kt_timebase_if if_b (.clk(clk));
  tb_kt_timebase_if if_c (.clk(clk));

  kt_timebase #(
    .FE_LATENCY    (LATENCY_A),
    .COARSE_PRESET (PRESET_A)
  ) u_dut_a (
    .clk_i          (clk),
    .rst_ni         (if_a.rst_n),
    .shadow_cfg_i   (if_a.shadow_cfg),
    .active_cfg_i   (if_a.active_cfg),
    .commit_valid_i (if_a.commit_valid),
    .commit_i       (if_a.commit),
    .switch_o       (if_a.switch_now),
    .coarse_o       (if_a.coarse),
    .fe_arm_o       (if_a.fe_arm),
    .fe_fall_o      (if_a.fe_fall),
    .fe_cal_o       (if_a.fe_cal),
    .fe_disarm_o    (if_a.fe_disarm),
    .tag_valid_o    (if_a.tag_valid),
    .tag_o          (if_a.tag),
    .response_i     (if_a.response),
    .fe_empty_i     (if_a.fe_empty),
    .cal_want_i     (if_a.cal_want),
    .cal_quiet_i    (if_a.cal_quiet),
    .cal_armed_o    (if_a.cal_armed),
    .cal_abort_o    (if_a.cal_abort),
    .trig_valid_i   (if_a.trig_valid),
    .trig_tag_i     (if_a.trig_tag)
  );

  kt_timebase #(
    .FE_LATENCY    (LATENCY_B),
    .COARSE_PRESET (PRESET_B)
  ) u_dut_b (
    .clk_i          (clk),
    .rst_ni         (if_b.rst_n),
    .shadow_cfg_i   (if_b.shadow_cfg),
    .active_cfg_i   (if_b.active_cfg),
    .commit_valid_i (if_b.commit_valid),
    .commit_i       (if_b.commit),
    .switch_o       (if_b.switch_now),
    .coarse_o       (if_b.coarse),
    .fe_arm_o       (if_b.fe_arm),
    .fe_fall_o      (if_b.fe_fall),
    .fe_cal_o       (if_b.fe_cal),
    .fe_disarm_o    (if_b.fe_disarm),
    .tag_valid_o    (if_b.tag_valid),
    .tag_o          (if_b.tag),
    .response_i     (if_b.response),
    .fe_empty_i     (if_b.fe_empty),
    .cal_want_i     (if_b.cal_want),
    .cal_quiet_i    (if_b.cal_quiet),
    .cal_armed_o    (if_b.cal_armed),
    .cal_abort_o    (if_b.cal_abort),
    .trig_valid_i   (if_b.trig_valid),
    .trig_tag_i     (if_b.trig_tag)
  );

  kt_timebase #(
    .FE_LATENCY    (LATENCY_C),
    .COARSE_PRESET (PRESET_C)
  ) u_dut_c (
    .clk_i          (clk),
    .rst_ni         (if_c.rst_n),
    .shadow_cfg_i   (if_c.shadow_cfg),
    .active_cfg_i   (if_c.active_cfg),
    .commit_valid_i (if_c.commit_valid),
    .commit_i       (if_c.commit),
    .switch_o       (if_c.switch_now),
    .coarse_o       (if_c.coarse),
    .fe_arm_o       (if_c.fe_arm),
    .fe_fall_o      (if_c.fe_fall),
    .fe_cal_o       (if_c.fe_cal),
    .fe_disarm_o    (if_c.fe_disarm),
    .tag_valid_o    (if_c.tag_valid),
    .tag_o          (if_c.tag),
    .response_i     (if_c.response),
    .fe_empty_i     (if_c.fe_empty),
    .cal_want_i     (if_c.cal_want),
    .cal_quiet_i    (if_c.cal_quiet),
    .cal_armed_o    (if_c.cal_armed),
    .cal_abort_o    (if_c.cal_abort),
    .trig_valid_i   (if_c.trig_valid),
    .trig_tag_i     (if_c.trig_tag)
  );

  task automatic idle_inputs(virtual tb_kt_timebase_if vif);
    vif.rst_n        = 1'b0;
    vif.commit_valid = 1'b0;
    vif.commit       = '0;
    vif.response     = '0;
    vif.fe_empty     = '0;
    vif.cal_want     = '0;
    vif.cal_quiet    = '0;
    vif.trig_valid   = '0;
    vif.trig_tag     = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      vif.shadow_cfg[c] = reset_cfg(c);
      vif.active_cfg[c] = reset_cfg(c);
    end
  endtask

  initial begin
    tb_env       env_a;
    tb_env       env_b;
    tb_env       env_c;
    tb_program   program_a;
    tb_program   program_b;
    tb_program   program_c;
    int unsigned checks;
    int unsigned errors;

    idle_inputs(if_a);
    idle_inputs(if_b);
    idle_inputs(if_c);
    env_a     = new("latency 4, preset near the wrap", if_a, longint'(LATENCY_A),
                     longint'(PRESET_A));
    env_b     = new("latency 0", if_b, longint'(LATENCY_B),
                     longint'(PRESET_B));
    env_c     = new("latency 7", if_c, longint'(LATENCY_C),
                     longint'(PRESET_C));
    program_a = new(env_a, 1'b1, 1'b0, 1'b1);
    program_b = new(env_b, 1'b0, 1'b1, 1'b0);
    program_c = new(env_c, 1'b1, 1'b0, 1'b0);

    fork
      env_a.run();
      env_b.run();
      env_c.run();
    join_none
    fork
      program_a.main(RANDOM_COMMITS);
      program_b.main(RANDOM_COMMITS);
      program_c.main(RANDOM_COMMITS);
    join

    env_a.tally.show();
    env_b.tally.show();
    env_c.tally.show();
    checks = env_a.tally.checks + env_b.tally.checks + env_c.tally.checks;
    errors = env_a.tally.errors + env_b.tally.errors + env_c.tally.errors;
    $display("RESULT timebase checks=%0d errors=%0d", checks, errors);
    $finish;
  end

endmodule
