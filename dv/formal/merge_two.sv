// Two-channel merge under every legal arrival pattern: order, completeness and a bound on delay
module merge_two
  import kt_pkg::*;
(
  input logic                   clk_i,
  input logic      [       1:0] push_i,
  input kt_stamp_t [       1:0] stamp_i,
  input logic      [       1:0][FRAC_W:0] fine_i
);

  // The macro latency is cut to one cycle, which shortens the horizon and so the depth that a
  // record needs to pass through; nothing in the merge depends on its value otherwise.
  localparam int unsigned CHANNELS = 2;
  localparam int unsigned FE_LATENCY = 1;
  // a record reaches the merge this many cycles after its sample cycle
  localparam int unsigned ARRIVAL = FE_LATENCY + 6;
  localparam int unsigned DELAY_MAX = 16;
  
  (* anyconst *) logic [COARSE_W-1:0] coarse_start;

  logic                    rst_n = 1'b0;
  logic [COARSE_W-1:0]     coarse = '0;
  logic                    stream_valid;
  kt_srec_t                stream_rec;
  kt_stamp_t [1:0]         stamp;
  logic      [1:0]         stamp_valid;

  // reset for one cycle, then the coarse count runs from any start
  logic [3:0] since_reset = '0;

  always_ff @(posedge clk_i) begin
    rst_n  <= 1'b1;
    coarse <= rst_n ? coarse + 1'b1 : coarse_start;
    if (rst_n && since_reset != 4'hF) since_reset <= since_reset + 1'b1;
  end

  // No record reaches the merge before its first sample cycle after reset has passed through
  // the macro and the capture pipeline.
  always_comb begin
    if (since_reset < 4'(ARRIVAL + 1)) assume (push_i == '0);
  end

  // arrivals: a record of sample cycle s arrives in cycle s + ARRIVAL, so its time is
  // (s * 2^16 - fine); tokens have fine 0, and stamps of one channel are at least four cycles
  // apart, as the macro's re-arm rule makes them
  logic [1:0][2:0] since_push = '{default: 3'd7};
  logic [1:0]      last_token = '0;

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_arrival
    // Only the fields that steer the merge are left free; the rest ride along unchanged.
    kt_stamp_t           one;
    logic [COARSE_W-1:0] sample_cycle;
    logic [    TS_W-1:0] sample_edge;
    logic [    TS_W-1:0] fine_wide;
    logic [    TS_W-1:0] edge_time;

    assign fine_wide    = {{(TS_W - FRAC_W - 1) {1'b0}}, fine_i[ch]};
    assign edge_time    = sample_edge - fine_wide;
    assign sample_cycle = coarse - COARSE_W'(ARRIVAL);
    assign sample_edge  = {sample_cycle, FRAC_W'(0)};

    kt_tag_t tag;

    always_comb begin
      tag = '0;
      tag.stream = stamp_i[ch].tag.stream;
      tag.epoch_switch = stamp_i[ch].tag.epoch_switch;
      tag.stop = stamp_i[ch].tag.stop;
    end

    // built by concatenation, field by field in kt_stamp_t order
    assign one = {stamp_i[ch].kind, tag, edge_time, COUNT_W'(0), 6'b0};

    assign stamp[ch] = one;
    assign stamp_valid[ch] = push_i[ch] && rst_n;

    always_ff @(posedge clk_i) begin
      if (stamp_valid[ch]) begin
        since_push[ch] <= '0;
        last_token[ch] <= stamp_i[ch].kind == REC_TOKEN;
      end else if (since_push[ch] != 3'd7) begin
        since_push[ch] <= since_push[ch] + 1'b1;
      end
    end

    always_comb begin
      assume (fine_i[ch] <= (FRAC_W + 1)'(FULL_PERIOD));
      assume (stamp_i[ch].kind != 2'd3);
      if (push_i[ch] && stamp_i[ch].kind == REC_TOKEN) begin
        assume (fine_i[ch] == '0);
        assume (!last_token[ch]);
      end
      if (push_i[ch] && stamp_i[ch].kind != REC_TOKEN) assume (since_push[ch] >= 3'd3);
    end
  end

  kt_stamp_merge #(
    .CHANNELS  (CHANNELS),
    .FE_LATENCY(FE_LATENCY)
  ) u_merge (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .coarse_i      (coarse),
    .stamp_valid_i (stamp_valid),
    .stamp_i       (stamp),
    .stream_valid_o(stream_valid),
    .stream_rec_o  (stream_rec)
  );

  // what each channel is owed: its own record when streamed, and the marker of a switch
  logic [1:0][3:0]      owed = '0;
  logic [1:0][4:0]      waited = '0;
  logic [1:0]           channel_seen = '0;
  logic [1:0][59:0]     channel_last = '0;
  logic                 seen_any = 1'b0;
  logic [TS_W-1:0]      last_ts = '0;
  logic [CH_W-1:0]      last_channel = '0;
  logic [1:0]           channel_last_marker = '0;

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_owed
    logic       streamed;
    logic       switched;
    logic       take;
    logic [1:0] count_in;

    assign streamed = stamp[ch].tag.stream && stamp[ch].kind != REC_TOKEN;
    assign switched = stamp[ch].tag.epoch_switch;
    assign take = stream_valid && stream_rec.channel == CH_W'(ch);
    assign count_in = !stamp_valid[ch] ? 2'd0 : (streamed && switched) ? 2'd2 :
        (streamed || switched) ? 2'd1 : 2'd0;

    always_ff @(posedge clk_i) begin
      owed[ch] <= owed[ch] + 4'(count_in) - 4'(take);
      waited[ch] <= (take || owed[ch] == 0) ? '0 : waited[ch] + 1'b1;
      if (take) begin
        channel_seen[ch] <= 1'b1;
        channel_last[ch] <= stream_rec.time_stamp[59:0];
        channel_last_marker[ch] <= stream_rec.kind == SREC_MARKER;
      end
    end

    // Nothing leaves that a channel is not owed, every owed record leaves within DELAY_MAX
    // cycles, and a channel's records leave in strictly rising order of (time, marker after its
    // record), so none leaves twice.
    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        if (take) assert (owed[ch] != 0);
        assert (waited[ch] <= 5'(DELAY_MAX));
        assert (owed[ch] <= 4'd6);
        if (take && channel_seen[ch]) begin
          logic [59:0] step;
          step = stream_rec.time_stamp[59:0] - channel_last[ch];
          assert (!step[59]);
          if (step == '0) assert (!channel_last_marker[ch] && stream_rec.kind == SREC_MARKER);
        end
      end
    end
  end

  // The output is sorted by time, then channel. Times are compared by the sign of their
  // difference taken on the low ORDER_W bits, which decides the order of any two records less
  // than 2^(ORDER_W - 17) cycles apart, far more than the merge ever holds.
  localparam int unsigned ORDER_W = 60;

  always_ff @(posedge clk_i) begin
    if (rst_n && stream_valid) begin
      logic [ORDER_W-1:0] step;
      step = stream_rec.time_stamp[ORDER_W-1:0] - last_ts[ORDER_W-1:0];
      if (seen_any)
        assert (!step[ORDER_W-1] && (step != '0 || stream_rec.channel >= last_channel));
      seen_any <= 1'b1;
      last_ts <= stream_rec.time_stamp;
      last_channel <= stream_rec.channel;
    end
  end

endmodule
