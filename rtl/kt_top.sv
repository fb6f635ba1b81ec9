// Korat-TIC core: four timestamping channels, register bank and result arithmetic.
// The macros' responses run through capture, fine lookup and the per-channel
// sequencer into the final arithmetic, whose results land in the register bank.
// The stamps are also merged by time into the record stream, which the ring writer sends to
// host memory together with the results.
module kt_top
  import kt_pkg::*;
#(
  parameter int unsigned FE_LATENCY = FE_LATENCY_DEFAULT,
  parameter logic [COARSE_W-1:0] COARSE_PRESET = '0,
  parameter logic [COUNT_TOP_W-1:0] COUNT_TOP_PRESET = '0,
  parameter int unsigned SPACING_CYCLES = SPACING_LIMIT
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,

  // APB4 slave
  input  logic                               psel_i,
  input  logic                               penable_i,
  input  logic                               pwrite_i,
  input  logic [APB_ADDR_W-1:0]              paddr_i,
  input  logic [APB_DATA_W-1:0]              pwdata_i,
  input  logic [APB_DATA_W/8-1:0]            pstrb_i,
  input  logic [2:0]                         pprot_i,
  output logic                               pready_o,
  output logic [APB_DATA_W-1:0]              prdata_o,
  output logic                               pslverr_o,
  output logic                               irq_o,

  // AXI4 write master
  output logic                               awvalid_o,
  input  logic                               awready_i,
  output logic [AXI_ID_W-1:0]                awid_o,
  output logic [AXI_ADDR_W-1:0]              awaddr_o,
  output logic [7:0]                         awlen_o,
  output logic [2:0]                         awsize_o,
  output logic [1:0]                         awburst_o,
  output logic                               awlock_o,
  output logic [3:0]                         awcache_o,
  output logic [2:0]                         awprot_o,
  output logic                               wvalid_o,
  input  logic                               wready_i,
  output logic [AXI_DATA_W-1:0]              wdata_o,
  output logic [AXI_DATA_W/8-1:0]            wstrb_o,
  output logic                               wlast_o,
  input  logic                               bvalid_i,
  output logic                               bready_o,
  input  logic [AXI_ID_W-1:0]                bid_i,
  input  logic [1:0]                         bresp_i,

  // front-end macros
  output logic [NUM_CH-1:0]                  fe_arm_o,
  output logic [NUM_CH-1:0]                  fe_fall_o,
  output logic [NUM_CH-1:0]                  fe_cal_o,
  output logic [NUM_CH-1:0]                  fe_disarm_o,
  input  logic [NUM_CH-1:0]                  fe_valid_i,
  input  logic [NUM_CH-1:0]                  fe_empty_i,
  input  logic [NUM_CH-1:0][TAPS-1:0]        fe_taps_i,
  input  logic [NUM_CH-1:0][GRAY_W-1:0]      fe_count_i
);

  logic                              rst_n;

  logic [COARSE_W-1:0]               coarse;
  kt_ch_cfg_t [NUM_CH-1:0]           shadow_cfg;
  kt_ch_cfg_t [NUM_CH-1:0]           active_cfg;
  kt_global_cfg_t                    global_cfg;
  logic                              commit_valid;
  kt_commit_t                        commit;
  logic [NUM_CH-1:0]                 switch_now;

  logic [NUM_CH-1:0]                 tag_valid;
  kt_tag_t [NUM_CH-1:0]              tag;
  logic [NUM_CH-1:0]                 response;

  logic [NUM_CH-1:0]                 cap_valid;
  kt_cap_t [NUM_CH-1:0]              cap;
  logic [NUM_CH-1:0]                 cal_valid;
  logic [NUM_CH-1:0][CODE_W-1:0]     cal_code;

  logic [NUM_CH-1:0]                 lookup_valid;
  logic [NUM_CH-1:0][CODE_W-1:0]     lookup_code;
  kt_fine_t [NUM_CH-1:0]             lookup;

  logic [NUM_CH-1:0]                 stamp_valid;
  kt_stamp_t [NUM_CH-1:0]            stamp;
  logic [NUM_CH-1:0]                 marker;

  logic                              job_valid;
  logic                              job_taken;
  kt_fin_job_t                       job;
  logic [NUM_CH-1:0]                 seq_release;
  logic [NUM_CH-1:0]                 no_signal;

  logic [FIN_FREE_W-1:0]             fin_free;
  logic [FIN_FREE_W-1:0]             fin_unreserved;
  logic                              fin_reserved_retire;
  logic                              result_valid;
  kt_result_t                        result;

  // calibration engine, its arms and its status
  logic [NUM_CH-1:0]                 cal_want;
  logic [NUM_CH-1:0]                 cal_armed;
  logic [NUM_CH-1:0]                 cal_abort;
  logic [NUM_CH-1:0]                 cal_hit;
  kt_cal_status_t                    cal_status;
  logic                              cal_done;
  logic                              cal_fail;

  // arms triggered by another channel's capture
  logic [NUM_CH-1:0]                 trig_valid;
  kt_tag_t [NUM_CH-1:0]              trig_tag;
  logic [NUM_CH-1:0]                 cal_quiet;

  // regression sums and the other job sources of the final arithmetic
  logic [NUM_CH-1:0]                 lsq_valid;
  kt_lsq_sample_t [NUM_CH-1:0]       lsq_sample;
  kt_job_t [NUM_CH-1:0]              lsq_meta;
  logic                              lsq_job_valid;
  logic                              lsq_job_taken;
  kt_fin_job_t                       lsq_job;
  logic [NUM_CH-1:0]                 seq_pending;
  logic [NUM_CH-1:0][EPOCH_W-1:0]    seq_pending_epoch;
  logic                              stats_job_valid;
  logic                              stats_job_taken;
  kt_fin_job_t                       stats_job;
  logic [BLOCK_W-1:0]                result_block;
  logic [NUM_CH-1:0]                 stats_release;

  // record stream and ring writer
  logic                              stream_valid;
  kt_srec_t                          stream_rec;
  logic [1:0][31:0]                  ring_tail;
  kt_ring_regs_t [1:0]               ring_regs;
  logic [1:0]                        ring_wm;
  logic [1:0]                        ring_ovf;
  logic                              dma_err;

  // reset
  kt_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // registers and commit
  kt_regs u_regs (
    .clk_i                 (clk_i),
    .rst_ni                (rst_n),
    .psel_i                (psel_i),
    .penable_i             (penable_i),
    .pwrite_i              (pwrite_i),
    .paddr_i               (paddr_i),
    .pwdata_i              (pwdata_i),
    .pstrb_i               (pstrb_i),
    .pprot_i               (pprot_i),
    .pready_o              (pready_o),
    .prdata_o              (prdata_o),
    .pslverr_o             (pslverr_o),
    .irq_o                 (irq_o),
    .coarse_i              (coarse),
    .shadow_cfg_o          (shadow_cfg),
    .active_cfg_o          (active_cfg),
    .global_cfg_o          (global_cfg),
    .commit_valid_o        (commit_valid),
    .commit_o              (commit),
    .switch_i              (switch_now),
    .marker_i              (marker),
    .no_signal_i           (no_signal),
    .fin_free_i            (fin_free),
    .fin_unreserved_i      (fin_unreserved),
    .fin_reserved_retire_i (fin_reserved_retire),
    .seq_release_i         (seq_release),
    .stats_release_i       (stats_release),
    .result_valid_i        (result_valid),
    .result_i              (result),
    .cal_status_i          (cal_status),
    .cal_done_i            (cal_done),
    .cal_fail_i            (cal_fail),
    .ring_regs_i           (ring_regs),
    .ring_tail_o           (ring_tail),
    .ring_wm_i             (ring_wm),
    .ring_ovf_i            (ring_ovf),
    .dma_err_i             (dma_err)
  );

  // schedule and arming
  kt_timebase #(
    .FE_LATENCY    (FE_LATENCY),
    .COARSE_PRESET (COARSE_PRESET)
  ) u_timebase (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .shadow_cfg_i   (shadow_cfg),
    .active_cfg_i   (active_cfg),
    .commit_valid_i (commit_valid),
    .commit_i       (commit),
    .switch_o       (switch_now),
    .coarse_o       (coarse),
    .fe_arm_o       (fe_arm_o),
    .fe_fall_o      (fe_fall_o),
    .fe_cal_o       (fe_cal_o),
    .fe_disarm_o    (fe_disarm_o),
    .tag_valid_o    (tag_valid),
    .tag_o          (tag),
    .response_i     (response),
    .fe_empty_i     (fe_empty_i),
    .cal_want_i     (cal_want),
    .cal_quiet_i    (cal_quiet),
    .cal_armed_o    (cal_armed),
    .cal_abort_o    (cal_abort),
    .trig_valid_i   (trig_valid),
    .trig_tag_i     (trig_tag)
  );

  // capture, one per channel
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_capture
    kt_capture #(
      .FE_LATENCY       (FE_LATENCY),
      .COUNT_TOP_PRESET (COUNT_TOP_PRESET),
      .SPACING_CYCLES   (SPACING_CYCLES)
    ) u_capture (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .coarse_i    (coarse),
      .tag_valid_i (tag_valid[ch]),
      .tag_i       (tag[ch]),
      .fe_valid_i  (fe_valid_i[ch]),
      .fe_empty_i  (fe_empty_i[ch]),
      .fe_taps_i   (fe_taps_i[ch]),
      .fe_count_i  (fe_count_i[ch]),
      .response_o  (response[ch]),
      .cap_valid_o (cap_valid[ch]),
      .cap_o       (cap[ch]),
      .cal_valid_o (cal_valid[ch]),
      .cal_hit_o   (cal_hit[ch]),
      .cal_code_o  (cal_code[ch])
    );
  end

  // fine tables
  kt_calib u_calib (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .lookup_valid_i (lookup_valid),
    .lookup_code_i  (lookup_code),
    .lookup_o       (lookup),
    .global_cfg_i   (global_cfg),
    .active_cfg_i   (active_cfg),
    .cal_valid_i    (cal_valid),
    .cal_hit_i      (cal_hit),
    .cal_code_i     (cal_code),
    .cal_want_o     (cal_want),
    .cal_armed_i    (cal_armed),
    .cal_abort_i    (cal_abort),
    .cal_status_o   (cal_status),
    .cal_done_o     (cal_done),
    .cal_fail_o     (cal_fail)
  );

  // timestamp assembly
  kt_stamp u_stamp (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .cap_valid_i    (cap_valid),
    .cap_i          (cap),
    .lookup_valid_o (lookup_valid),
    .lookup_code_o  (lookup_code),
    .lookup_i       (lookup),
    .stamp_valid_o  (stamp_valid),
    .stamp_o        (stamp),
    .marker_o       (marker)
  );

  // record stream
  kt_stamp_merge #(
    .FE_LATENCY (FE_LATENCY)
  ) u_merge (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .coarse_i       (coarse),
    .stamp_valid_i  (stamp_valid),
    .stamp_i        (stamp),
    .stream_valid_o (stream_valid),
    .stream_rec_o   (stream_rec)
  );

  // measurement sequencing
  kt_seq u_seq (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .stamp_valid_i (stamp_valid),
    .stamp_i       (stamp),
    .active_cfg_i  (active_cfg),
    .commit_valid_i(commit_valid),
    .commit_i      (commit),
    .switch_i      (switch_now),
    .job_valid_o   (job_valid),
    .job_o         (job),
    .job_taken_i   (job_taken),
    .lsq_job_valid_i   (lsq_job_valid),
    .lsq_job_channel_i (lsq_job.meta.channel),
    .lsq_job_epoch_i   (lsq_job.meta.epoch),
    .lsq_job_gate_i    (lsq_job.meta.gate),
    .lsq_job_taken_i   (lsq_job_taken),
    .lsq_valid_o   (lsq_valid),
    .lsq_sample_o  (lsq_sample),
    .lsq_meta_o    (lsq_meta),
    .trig_valid_o  (trig_valid),
    .trig_tag_o    (trig_tag),
    .cal_quiet_o   (cal_quiet),
    .release_o     (seq_release),
    .no_signal_o   (no_signal),
    .seq_pending_o       (seq_pending),
    .seq_pending_epoch_o (seq_pending_epoch)
  );

  // regression sums
  kt_lsq u_lsq (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .lsq_valid_i  (lsq_valid),
    .lsq_sample_i (lsq_sample),
    .lsq_meta_i   (lsq_meta),
    .seq_pending_i (seq_pending),
    .seq_pending_epoch_i (seq_pending_epoch),
    .job_valid_o  (lsq_job_valid),
    .job_o        (lsq_job),
    .job_taken_i  (lsq_job_taken)
  );


  // final arithmetic
  kt_fin u_fin (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .job_valid_i       (job_valid),
    .job_i             (job),
    .job_taken_o       (job_taken),
    .lsq_job_valid_i   (lsq_job_valid),
    .lsq_job_i         (lsq_job),
    .lsq_job_taken_o   (lsq_job_taken),
    .stats_job_valid_i (stats_job_valid),
    .stats_job_i       (stats_job),
    .stats_job_taken_o (stats_job_taken),
    .free_o            (fin_free),
    .unreserved_o      (fin_unreserved),
    .reserved_retire_o (fin_reserved_retire),
    .result_valid_o    (result_valid),
    .result_o          (result),
    .result_block_o    (result_block)
  );

  // block statistics
  kt_stats u_stats (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .result_valid_i (result_valid),
    .result_i       (result),
    .result_block_i (result_block),
    .marker_i       (marker),
    .job_valid_o    (stats_job_valid),
    .job_o          (stats_job),
    .job_taken_i    (stats_job_taken),
    .release_o      (stats_release)
  );

  // ring writer
  kt_dma u_dma (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .global_cfg_i   (global_cfg),
    .stream_valid_i (stream_valid),
    .stream_rec_i   (stream_rec),
    .result_valid_i (result_valid),
    .result_i       (result),
    .ring_tail_i    (ring_tail),
    .ring_regs_o    (ring_regs),
    .ring_wm_o      (ring_wm),
    .ring_ovf_o     (ring_ovf),
    .dma_err_o      (dma_err),
    .awvalid_o      (awvalid_o),
    .awready_i      (awready_i),
    .awid_o         (awid_o),
    .awaddr_o       (awaddr_o),
    .awlen_o        (awlen_o),
    .awsize_o       (awsize_o),
    .awburst_o      (awburst_o),
    .awlock_o       (awlock_o),
    .awcache_o      (awcache_o),
    .awprot_o       (awprot_o),
    .wvalid_o       (wvalid_o),
    .wready_i       (wready_i),
    .wdata_o        (wdata_o),
    .wstrb_o        (wstrb_o),
    .wlast_o        (wlast_o),
    .bvalid_i       (bvalid_i),
    .bready_o       (bready_o),
    .bid_i          (bid_i),
    .bresp_i        (bresp_i)
  );

endmodule
