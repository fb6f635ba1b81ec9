// Stands in for kt_top in gate-level runs: the netlist, renamed kt_top_netlist, behind the ports
// and parameters of the RTL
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

  // The netlist is built with the default parameters, so a test that sets others cannot run on it.
  initial begin
    if (FE_LATENCY != FE_LATENCY_DEFAULT || COARSE_PRESET != '0 || COUNT_TOP_PRESET != '0
        || SPACING_CYCLES != SPACING_LIMIT) begin
      $fatal(1, "kt_top netlist: parameters differ from the defaults it was built with");
    end
  end

  kt_top_netlist u_netlist (.*);

endmodule
