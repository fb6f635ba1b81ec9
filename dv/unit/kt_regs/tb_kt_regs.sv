// Unit testbench of kt_regs: register access, commit protocol, status, interrupt and windows
module tb_kt_regs;
  import kt_pkg::*;
  import kt_regs_bench_pkg::*;

  localparam int PERIOD = 10;

  logic clk;
  kt_regs_tb_if bus (.clk(clk));
  kt_cal_status_t      cal_status;
  kt_ring_regs_t [1:0] ring_regs;

  kt_regs u_dut (
    .clk_i              (clk),
    .rst_ni             (bus.rst_n),
    .psel_i             (bus.applied.psel),
    .penable_i          (bus.applied.penable),
    .pwrite_i           (bus.applied.pwrite),
    .paddr_i            (bus.applied.paddr),
    .pwdata_i           (bus.applied.pwdata),
    .pstrb_i            (bus.applied.pstrb),
    .pprot_i            (bus.applied.pprot),
    .pready_o           (bus.pready),
    .prdata_o           (bus.prdata),
    .pslverr_o          (bus.pslverr),
    .irq_o              (bus.irq),
    .coarse_i           (bus.applied.coarse),
    .shadow_cfg_o       (bus.shadow_cfg),
    .active_cfg_o       (bus.active_cfg),
    .global_cfg_o       (bus.global_cfg),
    .commit_valid_o     (bus.commit_valid),
    .commit_o           (bus.commit),
    .switch_i           (bus.applied.switch_now),
    .marker_i           (bus.applied.marker),
    .no_signal_i        (bus.applied.no_signal),
    .fin_free_i         (bus.applied.fin_free),
    .fin_unreserved_i   (bus.applied.fin_unreserved),
    .fin_reserved_retire_i (bus.applied.fin_retire),
    .seq_release_i      (bus.applied.seq_release),
    .stats_release_i    (bus.applied.stats_release),
    .result_valid_i     (bus.applied.result_valid),
    .result_i           (bus.applied.result),
    .cal_status_i       (cal_status),
    .cal_done_i         (bus.applied.cal_done),
    .cal_fail_i         (bus.applied.cal_fail),
    .ring_regs_i        (ring_regs),
    .ring_tail_o        (bus.ring_tail),
    .ring_wm_i          (bus.applied.ring_wm),
    .ring_ovf_i         (bus.applied.ring_ovf),
    .dma_err_i          (bus.applied.dma_err)
  );

  // calibration status and ring registers as the block's types
  always_comb begin
    cal_status            = '0;
    cal_status.calibrated = bus.applied.cal_calibrated;
    cal_status.bank       = bus.applied.cal_bank;
    cal_status.failed     = bus.applied.cal_failed;
    cal_status.outcome    = kt_cal_outcome_e'(bus.applied.cal_outcome);
    cal_status.channel    = bus.applied.cal_channel;
    cal_status.busy       = bus.applied.cal_busy;
    for (int ring = 0; ring < 2; ring++) begin
      ring_regs[ring].head     = bus.applied.ring_head[ring];
      ring_regs[ring].lost     = bus.applied.ring_lost[ring];
      ring_regs[ring].old_head = bus.applied.ring_old_head[ring];
    end
  end

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  initial begin
    kt_regs_bench bench;
    bench = new(bus);
    fork
      bench.run_cycles();
    join_none
    bench.run_tests();
    $display("RESULT kt_regs checks=%0d errors=%0d", bench.checks, bench.errors);
    $finish;
  end

endmodule
