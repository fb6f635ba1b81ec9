// Signals between the kt_regs unit testbench and the block
interface kt_regs_tb_if (
  input logic clk
);
  import kt_pkg::*;
  import kt_regs_tb_pkg::*;

  logic                    rst_n;
  cycle_in_t               applied;
  logic                    pready;
  logic [APB_DATA_W-1:0]   prdata;
  logic                    pslverr;
  logic                    irq;
  kt_ch_cfg_t [NUM_CH-1:0] shadow_cfg;
  kt_ch_cfg_t [NUM_CH-1:0] active_cfg;
  kt_global_cfg_t          global_cfg;
  logic                    commit_valid;
  kt_commit_t              commit;
  logic [1:0][APB_DATA_W-1:0] ring_tail;
endinterface
