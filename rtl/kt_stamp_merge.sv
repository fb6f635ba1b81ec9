`include "kt_assert.svh"

// Record stream of the channels, merged by time. Every stamp leaving timestamp assembly is turned
// into its stream record (or none), and a switch record takes its marker along in the same queue
// entry. Each channel has a small queue, and in every cycle the merge releases the head whose key
// (time, channel) is smallest, once the horizon shows that no record still to come can sort
// before it. A marker leaves in the cycle after its switch record.
module kt_stamp_merge
  import kt_pkg::*;
#(
  parameter int unsigned CHANNELS   = NUM_CH,
  parameter int unsigned FE_LATENCY = FE_LATENCY_DEFAULT,
  parameter int unsigned DEPTH      = 4
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic      [COARSE_W-1:0] coarse_i,
  input  logic      [CHANNELS-1:0] stamp_valid_i,
  input  kt_stamp_t [CHANNELS-1:0] stamp_i,
  output logic                     stream_valid_o,
  output kt_srec_t                 stream_rec_o
);

  // Keys are compared on the low WINDOW_W bits of the time. Every record in the merge lies
  // within a few dozen cycles of the horizon, far inside the window's 2,048 cycles, so the sign
  // of the short difference is that of the full one. An assertion below checks the window.
  localparam int unsigned WINDOW_W = FRAC_W + 12;
  localparam int unsigned CYCLE_W = WINDOW_W - FRAC_W;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);

  localparam int unsigned COMPARE_CHUNK_W = 8;
  localparam int unsigned COMPARE_CHUNKS = FRAC_W / COMPARE_CHUNK_W;

  // Records with a sample cycle up to k - FE_LATENCY - 7 are in the queues in cycle k.
  localparam int unsigned HORIZON_LAG = FE_LATENCY + 7;

  if (FRAC_W % COMPARE_CHUNK_W != 0) begin : g_compare_check
    $error("kt_stamp_merge: the fraction must split into whole 8-bit chunks");
  end

  // Sign of a - b modulo 2^WINDOW_W. The borrow out of the fraction comes from 8-bit compares,
  // and the cycle part is subtracted with and without it in parallel, so no borrow ripples
  // through all 28 bits.
  function automatic logic time_before(input logic [WINDOW_W-1:0] a, input logic [WINDOW_W-1:0] b);
    logic                       borrow;
    logic [COMPARE_CHUNK_W-1:0] a_chunk;
    logic [COMPARE_CHUNK_W-1:0] b_chunk;
    logic [        CYCLE_W-1:0] high;
    logic [        CYCLE_W-1:0] high_borrowed;
    borrow = 1'b0;
    for (int chunk = 0; chunk < COMPARE_CHUNKS; chunk++) begin
      a_chunk = a[chunk*COMPARE_CHUNK_W+:COMPARE_CHUNK_W];
      b_chunk = b[chunk*COMPARE_CHUNK_W+:COMPARE_CHUNK_W];
      borrow  = a_chunk < b_chunk || (a_chunk == b_chunk && borrow);
    end
    high          = a[WINDOW_W-1:FRAC_W] - b[WINDOW_W-1:FRAC_W];
    high_borrowed = a[WINDOW_W-1:FRAC_W] + ~b[WINDOW_W-1:FRAC_W];
    return borrow ? high_borrowed[CYCLE_W-1] : high[CYCLE_W-1];
  endfunction

  typedef struct packed {
    kt_srec_t record;
    logic     then_marker;
    kt_srec_t marker;
  } entry_t;

  entry_t   [CHANNELS-1:0][   DEPTH-1:0] queue_q;
  logic     [CHANNELS-1:0][   PTR_W-1:0] read_q;
  logic     [CHANNELS-1:0][   PTR_W-1:0] write_q;
  logic     [CHANNELS-1:0][  FILL_W-1:0] fill_q;
  logic     [CHANNELS-1:0]               marker_phase_q;
  logic     [COARSE_W-1:0]               horizon_q;

  entry_t   [CHANNELS-1:0]               head;
  logic     [CHANNELS-1:0]               head_valid;
  logic     [CHANNELS-1:0]               eligible;
  logic     [CHANNELS-1:0][CHANNELS-1:0] sorts_first;
  logic     [CHANNELS-1:0]               select;
  logic     [CHANNELS-1:0]               pop;
  logic     [CHANNELS-1:0]               to_marker;
  kt_srec_t                              chosen;

  logic     [CHANNELS-1:0]               push;
  kt_srec_t [CHANNELS-1:0]               record;
  logic     [CHANNELS-1:0]               then_marker;
  kt_srec_t [CHANNELS-1:0]               marker_record;

  // stream records of each channel
  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_record
    localparam logic [CH_W-1:0] CHANNEL = CH_W'(ch);

    logic     streamed;
    logic     switched;
    kt_srec_t own;

    assign streamed = stamp_i[ch].tag.stream && stamp_i[ch].kind != REC_TOKEN;
    assign switched = stamp_i[ch].tag.epoch_switch;

    always_comb begin
      own            = '0;
      own.time_stamp = stamp_i[ch].ts;
      own.count      = stamp_i[ch].count;
      own.channel    = CHANNEL;
      own.epoch      = stamp_i[ch].tag.epoch[7:0];
      // A switch stamp whose tag lacks the boundary flag (a follower's cut leave) still opens
      // gate 0, so the stream shows it as a boundary.
      if (stamp_i[ch].kind == REC_STAMP) begin
        own.kind = SREC_STAMP;
        own.flags = {
          stamp_i[ch].flags.spacing,
          stamp_i[ch].tag.boundary || switched,
          stamp_i[ch].flags.clamp || stamp_i[ch].flags.overrange,
          stamp_i[ch].flags.uncal
        };
      end else begin
        own.kind  = SREC_STATUS;
        own.flags = {2'b00, !stamp_i[ch].flags.by_stop, 1'b1};
      end

      marker_record[ch]            = '0;
      marker_record[ch].time_stamp = stamp_i[ch].ts;
      marker_record[ch].count      = COUNT_W'(stamp_i[ch].tag.epoch);
      marker_record[ch].kind       = SREC_MARKER;
      marker_record[ch].channel    = CHANNEL;
      marker_record[ch].flags      = {3'b000, stamp_i[ch].tag.stop};
      marker_record[ch].epoch      = stamp_i[ch].tag.epoch[7:0];
    end

    // A switch record that is not streamed sends its marker alone.
    assign push[ch]        = stamp_valid_i[ch] && (streamed || switched);
    assign record[ch]      = streamed ? own : marker_record[ch];
    assign then_marker[ch] = streamed && switched;
  end

  // heads and their order
  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      logic [CYCLE_W-1:0] ahead;

      head[ch]       = queue_q[ch][read_q[ch]];
      head_valid[ch] = fill_q[ch] != '0;
      ahead          = head[ch].record.time_stamp[WINDOW_W-1:FRAC_W] - horizon_q[CYCLE_W-1:0];
      eligible[ch]   = head_valid[ch] && ahead[CYCLE_W-1];
    end

    // A lower channel goes first on equal times.
    for (int a = 0; a < CHANNELS; a++) begin
      for (int b = 0; b < CHANNELS; b++) begin
        logic earlier;
        logic same;

        earlier = time_before(head[a].record.time_stamp[WINDOW_W-1:0],
                              head[b].record.time_stamp[WINDOW_W-1:0]);
        same = head[a].record.time_stamp[WINDOW_W-1:0] == head[b].record.time_stamp[WINDOW_W-1:0];
        if (a == b) begin
          sorts_first[a][b] = 1'b1;
        end else if (a < b) begin
          sorts_first[a][b] = earlier || same;
        end else begin
          sorts_first[a][b] = earlier;
        end
      end
    end

    for (int a = 0; a < CHANNELS; a++) begin
      select[a] = eligible[a];
      for (int b = 0; b < CHANNELS; b++) begin
        if (b != a && head_valid[b] && !sorts_first[a][b]) begin
          select[a] = 1'b0;
        end
      end
    end
  end

  // A head with a marker behind it turns into the marker when its record leaves, so the marker
  // is the smallest head in the next cycle as well.
  always_comb begin
    chosen = '0;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      to_marker[ch] = select[ch] && head[ch].then_marker && !marker_phase_q[ch];
      pop[ch]       = select[ch] && !to_marker[ch];
      if (select[ch]) begin
        chosen = marker_phase_q[ch] ? head[ch].marker : head[ch].record;
      end
    end
  end

  // queues
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q         <= '0;
      write_q        <= '0;
      fill_q         <= '0;
      marker_phase_q <= '0;
      horizon_q      <= '0;
      stream_valid_o <= 1'b0;
    end else begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (push[ch]) begin
          write_q[ch] <= write_q[ch] + PTR_W'(1);
        end
        if (pop[ch]) begin
          read_q[ch] <= read_q[ch] + PTR_W'(1);
        end
        fill_q[ch] <= fill_q[ch] + FILL_W'(push[ch]) - FILL_W'(pop[ch]);
        if (to_marker[ch]) begin
          marker_phase_q[ch] <= 1'b1;
        end else if (pop[ch]) begin
          marker_phase_q[ch] <= 1'b0;
        end
      end
      horizon_q      <= coarse_i - COARSE_W'(HORIZON_LAG - 1);
      stream_valid_o <= |select;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      if (push[ch]) begin
        queue_q[ch][write_q[ch]] <= '{
            record: record[ch],
            then_marker: then_marker[ch],
            marker: marker_record[ch]
        };
      end
    end
    if (|select) begin
      stream_rec_o <= chosen;
    end
  end

`ifndef SYNTHESIS
  // last record released
  logic                last_seen_q;
  logic [    TS_W-1:0] last_time_q;
  logic [    CH_W-1:0] last_channel_q;
  logic [    TS_W-1:0] step;
  logic                in_order;
  logic [CHANNELS-1:0] in_window;
  logic [CHANNELS-1:0] push_in_window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_seen_q    <= 1'b0;
      last_time_q    <= '0;
      last_channel_q <= '0;
    end else begin
      if (stream_valid_o) begin
        last_seen_q    <= 1'b1;
        last_time_q    <= stream_rec_o.time_stamp;
        last_channel_q <= stream_rec_o.channel;
      end
    end
  end

  // the chunked order of valid heads against a plain subtraction
  logic [CHANNELS-1:0][CHANNELS-1:0] order_wrong;

  always_comb begin
    for (int a = 0; a < CHANNELS; a++) begin
      for (int b = 0; b < CHANNELS; b++) begin
        logic [WINDOW_W-1:0] difference;

        difference = head[a].record.time_stamp[WINDOW_W-1:0]
            - head[b].record.time_stamp[WINDOW_W-1:0];
        order_wrong[a][b] = head_valid[a] && head_valid[b] && sorts_first[a][b] !=
            (a == b || difference[WINDOW_W-1] || (a < b && difference == '0));
      end
    end
  end

  assign step     = stream_rec_o.time_stamp - last_time_q;
  assign in_order = !step[TS_W-1] && (step != '0 || stream_rec_o.channel >= last_channel_q);

  always_comb begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      logic [TS_W-1:0] offset;
      logic [TS_W-1:0] push_offset;

      offset = head[ch].record.time_stamp - {horizon_q, FRAC_W'(0)};
      push_offset = record[ch].time_stamp - {horizon_q, FRAC_W'(0)};
      in_window[ch] = !head_valid[ch] || ($signed(offset) > -(64'sd1 <<< (WINDOW_W - 2))) &&
          ($signed(offset) < (64'sd1 <<< (WINDOW_W - 2)));
      push_in_window[ch] = !push[ch] || $signed(push_offset) >= 0;
    end
  end
`endif

  // The output is sorted by (time, channel), with times compared by the sign of the difference.
  `KT_ASSERT(output_sorted, (stream_valid_o && last_seen_q) |-> in_order)

  // A marker leaves right after its switch record.
  `KT_ASSERT(marker_follows, |to_marker |=> (|select && chosen.kind == SREC_MARKER))

  `KT_ASSERT(order_exact, order_wrong == '0)

  // at most one head qualifies
  `KT_ASSERT(one_selected, $onehot0(select))

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_checks
    `KT_ASSERT_NEVER(queue_overflow, push[ch] && fill_q[ch] == FILL_W'(DEPTH) && !pop[ch])
    `KT_ASSERT(heads_in_window, in_window[ch])
    `KT_ASSERT(push_above_horizon, push_in_window[ch])
  end

  `KT_ASSERT_KNOWN(stream_valid_known, stream_valid_o)

endmodule
