// Signals between the kt_timebase testbench and one DUT
interface tb_kt_timebase_if (
  input logic clk
);
  import kt_pkg::*;

  logic                    rst_n;
  kt_ch_cfg_t [NUM_CH-1:0] shadow_cfg;
  kt_ch_cfg_t [NUM_CH-1:0] active_cfg;
  logic                    commit_valid;
  kt_commit_t              commit;
  logic [NUM_CH-1:0]       switch_now;
  logic [COARSE_W-1:0]     coarse;
  logic [NUM_CH-1:0]       fe_arm;
  logic [NUM_CH-1:0]       fe_fall;
  logic [NUM_CH-1:0]       fe_cal;
  logic [NUM_CH-1:0]       fe_disarm;
  logic [NUM_CH-1:0]       tag_valid;
  kt_tag_t [NUM_CH-1:0]    tag;
  logic [NUM_CH-1:0]       response;
  logic [NUM_CH-1:0]       fe_empty;
  logic [NUM_CH-1:0]       cal_want;
  logic [NUM_CH-1:0]       cal_quiet;
  logic [NUM_CH-1:0]       cal_armed;
  logic [NUM_CH-1:0]       cal_abort;
  logic [NUM_CH-1:0]       trig_valid;
  kt_tag_t [NUM_CH-1:0]    trig_tag;
endinterface
