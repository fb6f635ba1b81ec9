// Clock, reset and the coarse cycle count as the testbench sees them
interface kt_sys_if ();
  timeunit 1ps;
  timeprecision 1fs;

  logic            clk;
  logic            rst_ni;
  longint unsigned coarse_preset;

  // Two-stage release, as the block's synchronizer does it: the cycle that
  // begins at the second edge sampling rst_ni high is cycle COARSE_PRESET.
  logic [1:0]      sync_q;
  logic            in_reset;
  longint unsigned cycle;
  longint unsigned tick;
  int unsigned     reset_count;

  // stream FIFO fill inside the design, driven by tb_top, and its peak
  int unsigned     stream_fifo_fill;
  int unsigned     stream_fifo_peak;

  initial begin
    tick = 0;
    reset_count = 0;
    stream_fifo_peak = 0;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= 2'd0;
      cycle  <= 0;
    end else begin
      if (sync_q != 2'd2) sync_q <= sync_q + 2'd1;
      if (sync_q == 2'd1) cycle <= coarse_preset;
      else if (sync_q == 2'd2) cycle <= cycle + 1;
    end
  end

  assign in_reset = (sync_q != 2'd2);

  always @(posedge clk) tick <= tick + 1;

  always @(negedge rst_ni) reset_count <= reset_count + 1;

  always @(posedge clk) if (stream_fifo_fill > stream_fifo_peak) stream_fifo_peak <= stream_fifo_fill;

endinterface
