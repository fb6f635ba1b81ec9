// Lookup ports of the four-channel fine tables and of one channel's table, with its load port
interface tb_kt_calib_if (
  input logic clk
);
  import kt_pkg::*;

  logic                               rst_n;
  logic     [ NUM_CH-1:0]             lookup_valid;
  logic     [ NUM_CH-1:0][CODE_W-1:0] lookup_code;
  kt_fine_t [ NUM_CH-1:0]             lookup;
  logic     [ NUM_CH-1:0]             cal_valid;
  logic     [ NUM_CH-1:0][CODE_W-1:0] cal_code;

  logic                               table_rst_n;
  logic                               table_lookup_valid;
  logic     [ CODE_W-1:0]             table_lookup_code;
  kt_fine_t                           table_lookup;
  logic                               swap;
  logic     [        7:0]             swap_top;
  logic                               table_write;
  logic     [        7:0]             table_code;
  logic     [TABLE_W-1:0]             table_data;
endinterface
