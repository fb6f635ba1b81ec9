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
  import kt_ref_pkg::SREC_MARKER;
  import kt_ref_pkg::srec_t;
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

    static function void report(bit [2:0] job_valid, bit [2:0] job_reserved, bit [2:0][CH_W-1:0] job_channel,
                                bit [2:0][EPOCH_W-1:0] job_epoch, bit [2:0][GATE_IDX_W-1:0] job_gate,
                                bit [NUM_CH-1:0] seq_release, bit [NUM_CH-1:0] stats_release, bit result_valid,
                                bit [CH_W-1:0] result_channel, bit result_gate, bit [EPOCH_W-1:0] result_epoch,
                                bit [GATE_IDX_W-1:0] result_gate_index);
      longint unsigned cycle;
      if (model == null || sys == null || sys.in_reset || sys.rst_ni !== 1'b1) return;
      cycle = sys.cycle;
      for (int source = 0; source < 3; source++)
        if (job_valid[source])
          model.fin_job(cycle, job_reserved[source], int'(job_channel[source]), 32'(job_epoch[source]),
                        32'(job_gate[source]), source);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (seq_release[ch]) model.fin_release(cycle, ch, 1'b1);
        if (stats_release[ch]) model.fin_release(cycle, ch, 1'b0);
      end
      if (result_valid)
        model.fin_result(cycle, int'(result_channel), result_gate, 32'(result_epoch), 32'(result_gate_index));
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
  `include "kt_tests_gate.svh"
  `include "kt_tests_review.svh"
  `include "kt_tests_switch.svh"
  `include "kt_tests_ratio.svh"
  `include "kt_tests_port.svh"
  `include "kt_tests_pairing.svh"
  `include "kt_tests_edges.svh"
  `include "kt_tests_move.svh"
  `include "kt_tests_moved_rules.svh"
  `include "kt_tests_sweep.svh"
  `include "kt_tests_budget.svh"
  `include "kt_tests_new_b.svh"

endpackage
