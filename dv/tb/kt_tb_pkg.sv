// Classes of the top-level testbench
package kt_tb_pkg;
  timeunit 1ps;
  timeprecision 1fs;

  import kt_pkg::*;
  import kt_ref_pkg::kt_ref_model;
  import kt_ref_pkg::kt_ref_result;
  import kt_ref_pkg::kt_ref_block;
  import kt_ref_pkg::kt_ref_stats;
  import kt_ref_pkg::srec_unpack;
  import kt_ref_pkg::SREC_OVERFLOW;
  import kt_ref_pkg::mode_values_t;
  import kt_ref_pkg::kt_ref_modes;
  import kt_ref_pkg::kt_ref_replay;
  import kt_ref_pkg::kt_ref_gate_sums;
  import kt_ref_arith_pkg::BINARY64_NAN;

  typedef longint unsigned uint64_t;
  typedef int unsigned uint32_t;

  // assertion failures in the interfaces land here
  int unsigned assertion_errors;

  function automatic void note_error();
    assertion_errors++;
  endfunction

  typedef class kt_ring_check;
  typedef class kt_mode_check;
  typedef class kt_stream_test_list;
  typedef class kt_test_list_calib;

  // kt_fin's events from the probe bound into kt_top, passed on to the model
  class kt_fin_feed;
    static kt_ref_model model;
    static virtual kt_sys_if sys;

    static function void report(bit job_valid, kt_job_t job, bit lsq_valid, kt_job_t lsq_job, bit stats_valid,
                                kt_job_t stats_job, bit [NUM_CH-1:0] seq_release,
                                bit [NUM_CH-1:0] stats_release, bit result_valid, kt_result_t result);
      longint unsigned cycle;
      if (model == null || sys == null || sys.in_reset || sys.rst_ni !== 1'b1) return;
      cycle = sys.cycle;
      if (job_valid) model.fin_job(cycle, job.reserved, int'(job.channel), job.epoch, job.gate);
      if (lsq_valid) model.fin_job(cycle, lsq_job.reserved, int'(lsq_job.channel), lsq_job.epoch, lsq_job.gate);
      if (stats_valid) model.fin_job(cycle, stats_job.reserved, int'(stats_job.channel), stats_job.epoch, stats_job.gate);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (seq_release[ch]) model.fin_release(cycle, ch, 1'b1);
        if (stats_release[ch]) model.fin_release(cycle, ch, 1'b0);
      end
      if (result_valid)
        model.fin_result(cycle, int'(result.header.channel), result.header.kind == RESULT_GATE, result.epoch,
                         result.gate);
    endfunction
  endclass

  `include "kt_rng.svh"
  `include "kt_signal.svh"
  `include "kt_fe_model.svh"
  `include "kt_apb_host.svh"
  `include "kt_axi_mem.svh"
  `include "kt_settings.svh"
  `include "kt_monitor.svh"
  `include "kt_env.svh"
  `include "kt_tests.svh"
  `include "kt_ring_check.svh"
  `include "kt_tests_stream.svh"
  `include "kt_tests_calib.svh"
  `include "kt_tests_modes.svh"
  `include "kt_tests_ti.svh"

endpackage
