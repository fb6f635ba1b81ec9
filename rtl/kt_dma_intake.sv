`include "kt_assert.svh"

// Input of a ring's FIFO: drops and counts records that find it full, and writes an overflow
// record before the first record after a loss. The overflow record waits for a cycle in which
// the FIFO has room and no record arrives, and records arriving before that join the lost run,
// so no record ever has to wait for the write port. LOST also takes the records of the bursts
// that an error stop leaves behind HEAD, which have already left the FIFO and get no overflow
// record.
module kt_dma_intake
  import kt_pkg::*;
#(
  parameter int unsigned WIDTH       = 128,
  parameter int unsigned DEPTH       = 256,
  parameter bit          RESULT_RING = 1'b0
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       flush_i,
  input  logic                       enable_i,
  input  logic                       stop_i,
  input  logic [                5:0] stop_records_i,
  input  logic                       valid_i,
  input  logic [          WIDTH-1:0] record_i,
  input  logic [$clog2(DEPTH+1)-1:0] fill_i,
  output logic                       push_o,
  output logic [          WIDTH-1:0] data_o,
  output logic                       lost_o,
  output logic [               31:0] lost_total_o
);

  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam int unsigned LOST_RUN_W = 48;
  localparam int unsigned LOST_CHUNK_W = 16;
  localparam int unsigned LOST_CHUNKS = LOST_RUN_W / LOST_CHUNK_W;
  localparam logic [LOST_CHUNK_W-1:0] CHUNK_LAST_STEP = {{(LOST_CHUNK_W - 1) {1'b1}}, 1'b0};

  // header type of an overflow record in the result ring, next to the gate and statistics types
  localparam logic [3:0] RESULT_OVERFLOW = 4'h3;

  // what an overflow record repeats of the last lost record
  typedef struct packed {
    logic [TS_W-1:0]    time_stamp;
    logic [CH_W-1:0]    channel;
    logic [EPOCH_W-1:0] epoch;
  } lost_info_t;

  logic       [ LOST_RUN_W-1:0] lost_run_q;
  logic       [LOST_CHUNKS-1:0] lost_step;
  logic       [LOST_CHUNKS-1:0] chunk_full_q;
  logic                         lost_any_q;
  logic                         lost_saturated;
  lost_info_t                   lost_info_q;
  logic       [           31:0] lost_total_q;
  logic       [           32:0] lost_stop_kept;
  logic       [           32:0] lost_stop_dropped;
  logic       [           32:0] lost_stop_sum;
  logic                         lost_q;

  logic                         arrive;
  logic                         room;
  logic                         write_overflow;
  logic                         write_arrival;
  logic                         drop;
  lost_info_t                   arrival_info;
  logic       [      WIDTH-1:0] overflow_record;

  // A record that meets a flush still goes in: the FIFO starts again with it, because a ring
  // that a commit switched off can already be switched on again in the flush cycle.
  assign arrive = valid_i && enable_i;
  assign room   = fill_i != FILL_W'(DEPTH);

  // write port: the arrival, or a due overflow record in a cycle without one
  always_comb begin
    write_overflow = 1'b0;
    write_arrival  = 1'b0;
    drop           = 1'b0;
    if (lost_any_q) begin
      write_overflow = room && !arrive && !flush_i;
      drop           = arrive;
    end else begin
      write_arrival = arrive && room;
      drop          = arrive && !room;
    end
  end

  // fields of the arrival and the overflow record
  if (RESULT_RING) begin : g_result
    kt_result_t arrival;
    kt_result_t overflow;

    logic       unused_fields;

    assign unused_fields = ^{arrival[RESULT_W-1:64], arrival.header.kind, arrival.header.mode,
                             arrival.header.spare_low, arrival.header.spare_high,
                             arrival.header.flags, lost_info_q.time_stamp};
    assign arrival = kt_result_t'(record_i);
    assign arrival_info = '{
            time_stamp: '0,
            channel: arrival.header.channel,
            epoch: arrival.epoch
        };

    always_comb begin
      overflow                = '0;
      overflow.header.kind    = kt_result_type_e'(RESULT_OVERFLOW);
      overflow.header.channel = lost_info_q.channel;
      overflow.epoch          = lost_info_q.epoch;
      overflow.delta_count    = 64'(lost_run_q);
    end

    assign overflow_record = WIDTH'(overflow);
  end else begin : g_stream
    kt_srec_t arrival;
    kt_srec_t overflow;

    logic     unused_fields;

    assign unused_fields = ^{arrival.count, arrival.kind, arrival.flags, lost_info_q.epoch[31:8]};
    assign arrival = kt_srec_t'(record_i);
    assign arrival_info = '{
            time_stamp: arrival.time_stamp,
            channel: arrival.channel,
            epoch: EPOCH_W'(arrival.epoch)
        };

    always_comb begin
      overflow            = '0;
      overflow.time_stamp = lost_info_q.time_stamp;
      overflow.count      = COUNT_W'(lost_run_q);
      overflow.kind       = SREC_OVERFLOW;
      overflow.channel    = lost_info_q.channel;
      overflow.epoch      = lost_info_q.epoch[7:0];
    end

    assign overflow_record = WIDTH'(overflow);
  end

  // Each 16-bit chunk of the lost run steps when the chunks below it are all ones. Those flags
  // and the nonzero flag are kept in flops, because synthesis merges chunked increments whose
  // carries are formed from the count itself back into one 48-bit chain.
  always_comb begin
    logic carry;
    carry = 1'b1;
    for (int chunk = 0; chunk < LOST_CHUNKS; chunk++) begin
      lost_step[chunk] = carry;
      carry            = carry && chunk_full_q[chunk];
    end
  end

  assign lost_saturated    = &chunk_full_q;

  // Both sums of a stop are formed from flops, and the drop only picks one.
  assign lost_stop_kept    = 33'(lost_total_q) + 33'(stop_records_i);
  assign lost_stop_dropped = 33'(lost_total_q) + 33'(stop_records_i) + 33'd1;
  assign lost_stop_sum     = drop ? lost_stop_dropped : lost_stop_kept;

  // state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_run_q   <= '0;
      chunk_full_q <= '0;
      lost_any_q   <= 1'b0;
      lost_total_q <= '0;
      lost_q       <= 1'b0;
    end else begin
      if (write_overflow || flush_i) begin
        lost_run_q   <= '0;
        chunk_full_q <= '0;
        lost_any_q   <= 1'b0;
      end else if (drop) begin
        lost_any_q <= 1'b1;
        if (!lost_saturated) begin
          for (int chunk = 0; chunk < LOST_CHUNKS; chunk++) begin
            if (lost_step[chunk]) begin
              lost_run_q[chunk*LOST_CHUNK_W+:LOST_CHUNK_W] <=
                  lost_run_q[chunk*LOST_CHUNK_W+:LOST_CHUNK_W] + 1'b1;
              chunk_full_q[chunk] <=
                  lost_run_q[chunk*LOST_CHUNK_W+:LOST_CHUNK_W] == CHUNK_LAST_STEP;
            end
          end
        end
      end
      if (stop_i) begin
        lost_total_q <= lost_stop_sum[32] ? '1 : lost_stop_sum[31:0];
      end else if (drop && lost_total_q != '1) begin
        lost_total_q <= lost_total_q + 32'd1;
      end
      lost_q <= drop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (drop) begin
      lost_info_q <= arrival_info;
    end
  end

  assign push_o       = write_overflow || write_arrival;
  assign data_o       = write_overflow ? overflow_record : record_i;
  assign lost_o       = lost_q;
  assign lost_total_o = lost_total_q;

  // every record that arrives is written or counted
  `KT_ASSERT(arrival_accounted, arrive |-> $onehot({write_arrival, drop}))
  `KT_ASSERT_NEVER(write_without_room, push_o && !room)
  `KT_ASSERT(overflow_first, write_arrival |-> lost_run_q == '0)
  `KT_ASSERT(lost_flags_match,
             lost_any_q == (lost_run_q != '0) && lost_saturated == (lost_run_q == '1))

endmodule
