// APB4 bus between the host model and the block
interface kt_apb_if (
  input logic clk,
  input logic in_reset
);
  timeunit 1ps;
  timeprecision 1fs;

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        irq;

  // Registers that start from random contents with the internal reset
  // already low see no reset edge and take their reset value only at the
  // first clock edge, so the level of irq_o in reset is checked after it.
  bit          clocked;

  initial clocked = 1'b0;

  always @(posedge clk) clocked <= 1'b1;

  // slave rules
  a_ready_known: assert property (@(posedge clk) psel && penable |-> !$isunknown({pready, pslverr}))
    else begin $error("APB: PREADY or PSLVERR unknown in an access phase"); kt_tb_pkg::note_error(); end

  a_rdata_known: assert property (@(posedge clk) psel && penable && pready && !pwrite |-> !$isunknown(prdata))
    else begin $error("APB: PRDATA unknown at a read completion"); kt_tb_pkg::note_error(); end

  a_no_ready_in_reset: assert property (@(posedge clk) in_reset |-> pready !== 1'b1)
    else begin $error("APB: PREADY high during reset"); kt_tb_pkg::note_error(); end

  a_irq_known: assert property (@(posedge clk) !in_reset |-> !$isunknown(irq))
    else begin $error("irq_o unknown"); kt_tb_pkg::note_error(); end

  a_irq_low_in_reset: assert property (@(posedge clk) clocked && in_reset |-> irq !== 1'b1)
    else begin $error("irq_o high during reset"); kt_tb_pkg::note_error(); end

  // host rules, so that a broken host model cannot hide behind the block
  a_enable_after_setup: assert property (@(posedge clk) disable iff (in_reset) psel && !penable |=> psel && penable)
    else begin $error("APB host: no access phase after a setup phase"); kt_tb_pkg::note_error(); end

  a_stable_in_access: assert property (@(posedge clk) disable iff (in_reset)
      psel && penable && !pready |=> psel && penable && $stable({pwrite, paddr, pwdata, pstrb}))
    else begin $error("APB host: request changed during wait states"); kt_tb_pkg::note_error(); end

endinterface
