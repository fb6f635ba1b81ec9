// Gate-level reset test: every control output of kt_top is known after reset
module tb_gls_reset;
  timeunit 1ps;
  timeprecision 1ps;

  import kt_pkg::*;

  localparam int unsigned PERIOD_PS = 10417;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned SETTLE_CYCLES = 8;
  localparam int unsigned WATCH_CYCLES = 200;

  logic                          clk;
  logic                          rst_n;
  logic                          pready;
  logic [APB_DATA_W-1:0]         prdata;
  logic                          pslverr;
  logic                          irq;
  logic                          awvalid;
  logic [AXI_ID_W-1:0]           awid;
  logic [AXI_ADDR_W-1:0]         awaddr;
  logic [7:0]                    awlen;
  logic [2:0]                    awsize;
  logic [1:0]                    awburst;
  logic                          awlock;
  logic [3:0]                    awcache;
  logic [2:0]                    awprot;
  logic                          wvalid;
  logic [AXI_DATA_W-1:0]         wdata;
  logic [AXI_DATA_W/8-1:0]       wstrb;
  logic                          wlast;
  logic                          bready;
  logic [NUM_CH-1:0]             fe_arm;
  logic [NUM_CH-1:0]             fe_fall;
  logic [NUM_CH-1:0]             fe_cal;
  logic [NUM_CH-1:0]             fe_disarm;

  int unsigned                   checks;
  int unsigned                   errors;

  // Inputs are idle and known. Everything inside starts unknown.
  kt_top u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .psel_i      (1'b0),
    .penable_i   (1'b0),
    .pwrite_i    (1'b0),
    .paddr_i     ('0),
    .pwdata_i    ('0),
    .pstrb_i     ('0),
    .pprot_i     ('0),
    .pready_o    (pready),
    .prdata_o    (prdata),
    .pslverr_o   (pslverr),
    .irq_o       (irq),
    .awvalid_o   (awvalid),
    .awready_i   (1'b0),
    .awid_o      (awid),
    .awaddr_o    (awaddr),
    .awlen_o     (awlen),
    .awsize_o    (awsize),
    .awburst_o   (awburst),
    .awlock_o    (awlock),
    .awcache_o   (awcache),
    .awprot_o    (awprot),
    .wvalid_o    (wvalid),
    .wready_i    (1'b0),
    .wdata_o     (wdata),
    .wstrb_o     (wstrb),
    .wlast_o     (wlast),
    .bvalid_i    (1'b0),
    .bready_o    (bready),
    .bid_i       ('0),
    .bresp_i     ('0),
    .fe_arm_o    (fe_arm),
    .fe_fall_o   (fe_fall),
    .fe_cal_o    (fe_cal),
    .fe_disarm_o (fe_disarm),
    .fe_valid_i  ('0),
    .fe_empty_i  ('0),
    .fe_taps_i   ('0),
    .fe_count_i  ('0)
  );

  always #(PERIOD_PS / 2) clk = ~clk;

  // Control outputs. The AXI address and write data fields, prdata_o and wlast_o are data that
  // only count under their valid or ready, so they are reported and not checked.
  task automatic check_known(string name, logic [63:0] value);
    checks++;
    if ($isunknown(value)) begin
      errors++;
      if (errors <= 20) $error("%s is unknown (%b) at %0t", name, value, $time);
    end
  endtask

  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #100;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1000;
    rst_n = 1'b1;
    repeat (SETTLE_CYCLES) @(posedge clk);

    repeat (WATCH_CYCLES) begin
      @(negedge clk);
      check_known("pready_o", 64'(pready));
      check_known("pslverr_o", 64'(pslverr));
      check_known("irq_o", 64'(irq));
      check_known("awvalid_o", 64'(awvalid));
      check_known("wvalid_o", 64'(wvalid));
      check_known("bready_o", 64'(bready));
      check_known("fe_arm_o", 64'(fe_arm));
      check_known("fe_fall_o", 64'(fe_fall));
      check_known("fe_cal_o", 64'(fe_cal));
      check_known("fe_disarm_o", 64'(fe_disarm));
    end

    $display("data outputs after reset: prdata_o %h awaddr_o %h awid_o %h awlen_o %h wdata_o %h wstrb_o %h wlast_o %b",
             prdata, awaddr, awid, awlen, wdata, wstrb, wlast);
    $display("RESULT gls_reset checks=%0d errors=%0d", checks, errors);
    $finish;
  end

endmodule
