// AXI4 write channels between the block and the memory model
interface kt_axi_if (
  input logic clk,
  input logic in_reset
);
  timeunit 1ps;
  timeprecision 1fs;

  logic        awvalid;
  logic        awready;
  logic [3:0]  awid;
  logic [31:0] awaddr;
  logic [7:0]  awlen;
  logic [2:0]  awsize;
  logic [1:0]  awburst;
  logic        awlock;
  logic [3:0]  awcache;
  logic [2:0]  awprot;
  logic        wvalid;
  logic        wready;
  logic [63:0] wdata;
  logic [7:0]  wstrb;
  logic        wlast;
  logic        bvalid;
  logic        bready;
  logic [3:0]  bid;
  logic [1:0]  bresp;

  a_idle_in_reset: assert property (@(posedge clk) in_reset |-> {awvalid, wvalid, bready} === 3'b000)
    else begin $error("AXI: a valid or BREADY high during reset"); kt_tb_pkg::note_error(); end

  a_known: assert property (@(posedge clk) !in_reset |-> !$isunknown({awvalid, wvalid, bready}))
    else begin $error("AXI: a valid or BREADY unknown"); kt_tb_pkg::note_error(); end

  a_aw_stable: assert property (@(posedge clk) disable iff (in_reset)
      awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot}))
    else begin $error("AXI: AW dropped or changed before AWREADY"); kt_tb_pkg::note_error(); end

  a_w_stable: assert property (@(posedge clk) disable iff (in_reset)
      wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
    else begin $error("AXI: W dropped or changed before WREADY"); kt_tb_pkg::note_error(); end

endinterface
