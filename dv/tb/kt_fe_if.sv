// One channel's front-end macro port, with the checks of the core's side
interface kt_fe_if (
  input logic clk,
  input logic rst_ni,
  input logic in_reset
);
  timeunit 1ps;
  timeprecision 1fs;

  // from the core
  logic         arm;
  logic         fall;
  logic         cal;
  logic         disarm;

  // to the core
  logic         valid;
  logic         empty;
  logic [255:0] taps;
  logic [31:0]  count;

  // The macro is never reset, so this bookkeeping is not either.
  bit           outstanding;
  int unsigned  since_arm;

  // From a random start, registers with an asynchronous reset that is
  // already low at time zero see no reset edge and only take their reset
  // value at the first clock edge, so the reset checks start after it.
  bit           clocked;

  initial begin
    outstanding = 1'b0;
    since_arm = 1000;
    clocked = 1'b0;
  end

  // An arm at the first clock edge can be a random start value that the
  // reset has not yet cleared. The macro model samples the port only from
  // the first falling edge on and never takes it, so neither does this.
  always @(posedge clk) begin
    clocked <= 1'b1;
    if (valid === 1'b1) outstanding <= 1'b0;
    if (clocked && arm === 1'b1) outstanding <= 1'b1;
    if (clocked && arm === 1'b1) since_arm <= 1;
    else if (since_arm < 1000) since_arm <= since_arm + 1;
  end

  a_known: assert property (@(posedge clk) !in_reset |-> !$isunknown({arm, disarm}))
    else begin $error("macro port: arm or disarm unknown"); kt_tb_pkg::note_error(); end

  a_select_known: assert property (@(posedge clk) arm === 1'b1 |-> !$isunknown({fall, cal}))
    else begin $error("macro port: edge or calibration select unknown with an arm"); kt_tb_pkg::note_error(); end

  a_selects_idle: assert property (@(posedge clk) clocked && arm !== 1'b1 |-> fall === 1'b0 && cal === 1'b0)
    else begin $error("macro port: edge or calibration select high without an arm"); kt_tb_pkg::note_error(); end

  a_one_outstanding: assert property (@(posedge clk) arm === 1'b1 |-> !outstanding)
    else begin $error("macro port: arm while the previous arm has no response yet"); kt_tb_pkg::note_error(); end

  a_rearm_spacing: assert property (@(posedge clk) arm === 1'b1 |-> since_arm >= 4)
    else begin $error("macro port: arm %0d cycles after the previous one", since_arm); kt_tb_pkg::note_error(); end

  a_disarm_in_reset: assert property (@(posedge clk) clocked && in_reset |-> disarm === 1'b1 && arm === 1'b0)
    else begin $error("macro port: disarm low or arm high during reset"); kt_tb_pkg::note_error(); end

  // the disarm follows rst_ni without a clock
  always @(negedge rst_ni) begin
    #1ps;
    if (clocked && disarm !== 1'b1) begin
      $error("macro port: disarm not asserted asynchronously with rst_ni");
      kt_tb_pkg::note_error();
    end
  end

endinterface
