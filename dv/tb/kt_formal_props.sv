// The properties of the formal proofs, as concurrent assertions bound into the design

// two-channel merge proof: every record leaves once, in channel order, within a bounded delay
module kt_merge_props
  import kt_pkg::*;
#(
  parameter int unsigned CHANNELS = NUM_CH
) (
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic      [CHANNELS-1:0] push,
  input logic      [CHANNELS-1:0] then_marker,
  input logic                     stream_valid_o,
  input kt_srec_t                 stream_rec_o
);

  localparam int unsigned DELAY_MAX = 64;

  int unsigned owed[CHANNELS];
  int unsigned waited[CHANNELS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        owed[ch]   <= 0;
        waited[ch] <= 0;
      end
    end else begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        automatic int unsigned added = push[ch] ? (then_marker[ch] ? 2 : 1) : 0;
        automatic int unsigned taken = (stream_valid_o && stream_rec_o.channel == CH_W'(ch));
        owed[ch]   <= owed[ch] + added - taken;
        waited[ch] <= (taken || owed[ch] == 0) ? 0 : waited[ch] + 1;
      end
    end
  end

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_channel
    // nothing leaves that was not pushed, and nothing waits without bound
    merge_no_phantom : assert property (@(posedge clk_i) disable iff (!rst_ni)
        (stream_valid_o && stream_rec_o.channel == CH_W'(ch)) |-> owed[ch] > 0);
    merge_delay_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
        waited[ch] <= DELAY_MAX);
  end

endmodule

// commit proof: no overlap, one epoch step per accepted commit, and completion of a commit on
// all of its channels at once
module kt_commit_props
  import kt_pkg::*;
(
  input logic                             clk_i,
  input logic                             rst_ni,
  input logic                             accept_o,
  input logic       [NUM_CH-1:0]          mask_i,
  input logic                             globals_i,
  input logic       [NUM_CH-1:0]          pending,
  input logic       [NUM_CH-1:0]          marker_i,
  input logic       [EPOCH_W-1:0]         epoch_q,
  input logic                             commit_valid_q,
  input kt_commit_t                       commit_q
);

  logic [NUM_CH-1:0][NUM_CH-1:0] group_q;
  logic [NUM_CH-1:0]             marked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q  <= '0;
      marked_q <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (accept_o && mask_i[ch]) begin
          group_q[ch]  <= mask_i;
          marked_q[ch] <= 1'b0;
        end else if (marker_i[ch]) begin
          marked_q[ch] <= 1'b1;
        end
      end
    end
  end

  commit_no_overlap : assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept_o |-> (mask_i & pending) == '0);
  commit_handed_on : assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept_o |=> commit_valid_q && commit_q.mask == $past(mask_i)
                   && commit_q.globals == $past(globals_i) && commit_q.epoch == epoch_q
                   && epoch_q == $past(epoch_q) + 1'b1);
  commit_epoch_still : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !accept_o |=> !commit_valid_q && $stable(epoch_q));

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_channel
    for (genvar other = 0; other < NUM_CH; other++) begin : g_other
      // a commit's channels leave PENDING together, each after its marker
      commit_done_together : assert property (@(posedge clk_i) disable iff (!rst_ni)
          ($fell(pending[ch]) && group_q[ch][other]) |->
              !pending[other] && (marked_q[other] || $past(marker_i[other])));
    end
  end

endmodule

bind kt_stamp_merge kt_merge_props #(.CHANNELS(CHANNELS)) u_merge_props (.*);
bind kt_regs_commit kt_commit_props u_commit_props (.*);
