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
