// Ports of one capture channel as the testbench sees them
interface tb_kt_capture_if (
  input logic clk
);
  import kt_pkg::*;

  logic                   rst_n;
  logic    [COARSE_W-1:0] coarse;
  logic                   coarse_load;
  logic    [COARSE_W-1:0] coarse_value;
  logic                   tag_valid;
  kt_tag_t                tag;
  logic                   fe_valid;
  logic                   fe_empty;
  logic    [    TAPS-1:0] fe_taps;
  logic    [  GRAY_W-1:0] fe_count;
  logic                   response;
  logic                   cap_valid;
  kt_cap_t                cap;
  logic                   cal_valid;
  logic                   cal_hit;
  logic    [  CODE_W-1:0] cal_code;
endinterface
