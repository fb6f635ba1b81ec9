`include "kt_assert.svh"

// One channel's capture. Every macro response pops the arm tag at the head of the
// tag queue, and a switch token at the head pops in a cycle without a response.
// Responses and tokens then share one pipeline: the set taps are counted, the Gray
// count is extended to 48 bits, and the record leaves CAP_LATENCY cycles later.
// Responses to calibration arms leave on the calibration port instead of as records.
module kt_capture
  import kt_pkg::*;
#(
  parameter int unsigned                   FE_LATENCY       = FE_LATENCY_DEFAULT,
  parameter logic        [COUNT_TOP_W-1:0] COUNT_TOP_PRESET = '0,
  parameter int unsigned                   SPACING_CYCLES   = SPACING_LIMIT
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic    [COARSE_W-1:0] coarse_i,
  input  logic                   tag_valid_i,
  input  kt_tag_t                tag_i,
  input  logic                   fe_valid_i,
  input  logic                   fe_empty_i,
  input  logic    [    TAPS-1:0] fe_taps_i,
  input  logic    [  GRAY_W-1:0] fe_count_i,
  output logic                   response_o,
  output logic                   cap_valid_o,
  output kt_cap_t                cap_o,
  output logic                   cal_valid_o,
  output logic                   cal_hit_o,
  output logic    [  CODE_W-1:0] cal_code_o
);

  localparam int unsigned CAP_LATENCY = 3;
  localparam int unsigned DISCARD_W = $clog2(FE_LATENCY + 2);
  localparam logic [DISCARD_W-1:0] DISCARD_END = DISCARD_W'(FE_LATENCY + 1);
  localparam int unsigned ELAPSED_W = $clog2(SPACING_CYCLES + 2);
  localparam int unsigned ELAPSED_LOW_W = ELAPSED_W / 2;
  localparam logic [ELAPSED_W-1:0] ELAPSED_LATE = ELAPSED_W'(SPACING_CYCLES + 1);
  localparam logic [ELAPSED_LOW_W-1:0] ELAPSED_LOW_ALMOST = {{(ELAPSED_LOW_W - 1) {1'b1}}, 1'b0};
  localparam logic [COUNT_W-1:0] COUNT_PRESET = {COUNT_TOP_PRESET, {GRAY_W{1'b0}}};
  localparam logic [COUNT_W-1:0] COUNT_STEP_LIMIT = COUNT_W'(1) << (COUNT_W - 1);
  localparam int unsigned GRAY_CHUNK_W = 8;
  localparam int unsigned GRAY_CHUNKS = GRAY_W / GRAY_CHUNK_W;
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNKS = COARSE_W / CHUNK_W;
  localparam int unsigned COARSE_HIGH_W = COARSE_W - CHUNK_W;
  // A calibration capture counts when its sample cycle is the arm cycle plus 2, that is when
  // it is taken FE_LATENCY + 2 cycles after its tag was pushed.
  localparam int unsigned CAL_DUE_OFFSET = FE_LATENCY + 2;
  localparam int unsigned CAL_WAIT_W = $clog2(CAL_DUE_OFFSET);

  if (COARSE_W % CHUNK_W != 0 || FE_LATENCY >= 2 ** CHUNK_W) begin : g_chunk_check
    $error("kt_capture: the sample cycle subtraction needs whole 16-bit chunks");
  end

  if (ELAPSED_W < 2) begin : g_elapsed_check
    $error("kt_capture: the spacing counter needs two halves");
  end

  if (GRAY_W % GRAY_CHUNK_W != 0) begin : g_gray_check
    $error("kt_capture: the Gray count must split into whole 8-bit chunks");
  end

  typedef struct packed {
    logic    empty;
    kt_tag_t tag;
    logic    by_stop;
    logic    stop_behind;
    logic    on_time;
    logic    spacing;
  } slot_t;

  logic                        head_valid;
  kt_tag_t                     head;
  logic                        next_valid;
  logic                        next_stop;
  logic                        head_is_arm;
  logic                        head_is_token;
  logic                        behind_is_stop;

  logic    [    DISCARD_W-1:0] discard_q;
  logic                        discarding;
  logic                        accept;
  logic                        token_pop;
  logic                        pop;

  logic    [    ELAPSED_W-1:0] elapsed_q;
  logic                        elapsed_low_full_q;
  logic                        elapsed_late_q;
  logic                        seen_q;
  logic                        late;

  logic                        response_q;

  logic    [   CAL_WAIT_W-1:0] cal_wait_q;
  logic                        cal_waiting_q;
  logic                        spacing_held_q;
  logic                        cal_hit;
  logic                        stamp_spacing;

  slot_t                       slot;
  logic                        load_valid_q;
  slot_t                       load_q;
  logic    [        CHUNK_W:0] sample_low_q;
  logic    [COARSE_HIGH_W-1:0] coarse_high_q;
  logic    [       CHUNKS-1:1] chunk_zero_q;
  logic    [       GRAY_W-1:0] gray_q;

  logic    [  GRAY_CHUNKS-1:0] gray_parity_q;
  logic    [       GRAY_W-1:0] binary;
  logic                        decode_valid_q;
  slot_t                       decode_q;
  logic    [     COARSE_W-1:0] sample;
  logic    [     COARSE_W-1:0] sample_q;
  logic    [       GRAY_W-1:0] binary_q;

  logic                        count_wrap;
  logic    [      COUNT_W-1:0] extended;
  logic                        extend;
  logic    [      COUNT_W-1:0] count_q;

  logic                        tally_valid;
  logic    [       CODE_W-1:0] code;
  logic                        is_token;
  logic                        is_cal;
  logic                        is_stamp;
  kt_cap_t                     record;

  // tag queue
  kt_capture_tag_queue u_tag_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (tag_valid_i),
    .tag_i       (tag_i),
    .pop_i       (pop),
    .head_valid_o(head_valid),
    .head_o      (head),
    .next_valid_o(next_valid),
    .next_stop_o (next_stop)
  );

  assign head_is_arm   = head_valid && head.kind != TAG_SWITCH;
  assign head_is_token = head_valid && head.kind == TAG_SWITCH;

  // A stop token pushed in the response's own cycle still counts as following the arm.
  always_comb begin
    if (next_valid) begin
      behind_is_stop = next_stop;
    end else begin
      behind_is_stop = tag_valid_i && tag_i.kind == TAG_SWITCH && tag_i.stop;
    end
  end

  // reset discard window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= '0;
    end else if (discard_q != DISCARD_END) begin
      discard_q <= discard_q + 1'b1;
    end
  end

  assign discarding = discard_q != DISCARD_END;
  assign accept     = fe_valid_i && !discarding;
  assign token_pop  = head_is_token && !accept;
  assign pop        = accept || token_pop;

  // Response spacing. The counter steps in two halves, and both the carry into the upper half and
  // the stop at ELAPSED_LATE come from flops set a cycle ahead. Synthesis rebuilds a split
  // written only as expressions into one 30-bit chain, so the carry must be registered.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q          <= '0;
      elapsed_low_full_q <= 1'b0;
      elapsed_late_q     <= 1'b0;
      seen_q             <= 1'b0;
    end else if (accept && !fe_empty_i) begin
      elapsed_q          <= ELAPSED_W'(1);
      elapsed_low_full_q <= ELAPSED_LOW_W == 1;
      elapsed_late_q     <= ELAPSED_LATE == ELAPSED_W'(1);
      seen_q             <= 1'b1;
    end else if (!elapsed_late_q) begin
      elapsed_q[ELAPSED_LOW_W-1:0] <= elapsed_q[ELAPSED_LOW_W-1:0] + 1'b1;
      if (elapsed_low_full_q) begin
        elapsed_q[ELAPSED_W-1:ELAPSED_LOW_W] <= elapsed_q[ELAPSED_W-1:ELAPSED_LOW_W] + 1'b1;
      end
      elapsed_low_full_q <= elapsed_q[ELAPSED_LOW_W-1:0] == ELAPSED_LOW_ALMOST;
      elapsed_late_q     <= elapsed_q == ELAPSED_LATE - 1'b1;
    end
  end

  assign late = seen_q && elapsed_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_q <= 1'b0;
    end else begin
      response_q <= accept;
    end
  end

  assign response_o = response_q;

  // Cycle in which a calibration capture must be taken to count. The coarse count steps by one
  // every cycle, so we count the offset down instead of adding it to the 48-bit count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal_wait_q    <= '0;
      cal_waiting_q <= 1'b0;
    end else if (tag_valid_i && tag_i.kind == TAG_CAL) begin
      cal_wait_q    <= CAL_WAIT_W'(CAL_DUE_OFFSET - 1);
      cal_waiting_q <= 1'b1;
    end else if (cal_waiting_q) begin
      cal_wait_q    <= cal_wait_q - 1'b1;
      cal_waiting_q <= cal_wait_q != '0;
    end
  end

  // load stage
  always_comb begin
    slot.empty       = token_pop || fe_empty_i;
    slot.tag         = head;
    slot.by_stop     = accept && fe_empty_i && behind_is_stop;
    slot.stop_behind = accept && behind_is_stop;
    slot.on_time     = cal_waiting_q && cal_wait_q == '0;
    slot.spacing     = accept && !fe_empty_i && late;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
    end else begin
      load_valid_q <= pop;
    end
  end

  // The sample cycle is the pop cycle less FE_LATENCY. The low 16-bit chunk is subtracted here
  // and keeps its borrow, and the decode stage takes the borrow into the chunks above. The
  // chunks that are zero, which pass the borrow on, are registered here as well, so the borrow
  // into a chunk needs no adder and no borrow ripples through all 48 bits.
  always_ff @(posedge clk_i) begin
    if (pop) begin
      load_q        <= slot;
      sample_low_q  <= {1'b0, coarse_i[CHUNK_W-1:0]} - (CHUNK_W + 1)'(FE_LATENCY);
      coarse_high_q <= coarse_i[COARSE_W-1:CHUNK_W];
      for (int chunk = 1; chunk < CHUNKS; chunk++) begin
        chunk_zero_q[chunk] <= coarse_i[chunk*CHUNK_W+:CHUNK_W] == '0;
      end
    end
    if (accept && !fe_empty_i) begin
      gray_q <= fe_count_i;
      for (int chunk = 0; chunk < GRAY_CHUNKS; chunk++) begin
        gray_parity_q[chunk] <= ^fe_count_i[chunk*GRAY_CHUNK_W+:GRAY_CHUNK_W];
      end
    end
  end

  kt_capture_popcount u_popcount (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(accept && !fe_empty_i),
    .taps_i (fe_taps_i),
    .valid_o(tally_valid),
    .count_o(code)
  );

  // decode stage: binary bit i is the XOR of Gray bits 31 down to i
  // The load stage registers the parity of every 8-bit chunk, so a bit takes the XOR within its
  // chunk and the parities of the chunks above, and no XOR chain runs through all 32 bits.
  always_comb begin
    logic above;
    logic running;
    above = 1'b0;
    for (int chunk = GRAY_CHUNKS - 1; chunk >= 0; chunk--) begin
      running = above;
      for (int bit_index = GRAY_CHUNK_W - 1; bit_index >= 0; bit_index--) begin
        running                              = running ^ gray_q[chunk*GRAY_CHUNK_W+bit_index];
        binary[chunk*GRAY_CHUNK_W+bit_index] = running;
      end
      above = above ^ gray_parity_q[chunk];
    end
  end

  always_comb begin
    logic borrow;
    borrow              = sample_low_q[CHUNK_W];
    sample[CHUNK_W-1:0] = sample_low_q[CHUNK_W-1:0];
    for (int chunk = 1; chunk < CHUNKS; chunk++) begin
      sample[chunk*CHUNK_W+:CHUNK_W] = coarse_high_q[(chunk-1)*CHUNK_W+:CHUNK_W] - CHUNK_W'(borrow);
      borrow = borrow && chunk_zero_q[chunk];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_valid_q <= 1'b0;
    end else begin
      decode_valid_q <= load_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_valid_q) begin
      decode_q <= load_q;
      sample_q <= sample;
    end
    if (load_valid_q && !load_q.empty) begin
      binary_q <= binary;
    end
  end

  // record stage, with the count extension
  assign count_wrap = binary_q < count_q[GRAY_W-1:0];
  assign extended   = {count_q[COUNT_W-1:GRAY_W] + COUNT_TOP_W'(count_wrap), binary_q};
  assign extend     = decode_valid_q && !decode_q.empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= COUNT_PRESET;
    end else if (extend) begin
      count_q <= extended;
    end
  end

  assign is_token      = decode_q.tag.kind == TAG_SWITCH;
  assign is_cal        = decode_q.tag.kind == TAG_CAL;
  assign is_stamp      = !decode_q.empty && !is_token;

  // A calibration response makes no record, so a spacing flag it carries waits for the next
  // stamp of the channel.
  assign cal_hit       = is_stamp && decode_q.on_time && !decode_q.stop_behind;
  assign stamp_spacing = decode_q.spacing || spacing_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_held_q <= 1'b0;
    end else if (decode_valid_q && is_stamp) begin
      spacing_held_q <= is_cal && stamp_spacing;
    end
  end

  always_comb begin
    record              = '0;
    record.tag          = decode_q.tag;
    record.sample_cycle = sample_q;
    record.count        = extend ? extended : count_q;
    record.by_stop      = decode_q.by_stop;
    if (is_token) begin
      record.kind = REC_TOKEN;
    end else if (decode_q.empty) begin
      record.kind = REC_EMPTY;
    end else begin
      record.kind      = REC_STAMP;
      record.code      = code;
      record.overrange = code == CODE_W'(TAPS);
      record.spacing   = stamp_spacing;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_valid_o <= 1'b0;
      cap_o       <= '0;
      cal_valid_o <= 1'b0;
      cal_hit_o   <= 1'b0;
      cal_code_o  <= '0;
    end else begin
      cap_valid_o <= decode_valid_q && !is_cal;
      cal_valid_o <= decode_valid_q && is_cal;
      cal_hit_o   <= decode_valid_q && is_cal && cal_hit;
      if (decode_valid_q && !is_cal) begin
        cap_o <= record;
      end
      if (decode_valid_q && is_cal) begin
        cal_code_o <= cal_hit ? code : '0;
      end
    end
  end

`ifndef SYNTHESIS
  // the countdown against the due cycle of the last calibration arm
  logic                cal_due_seen_q;
  logic [COARSE_W-1:0] cal_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal_due_seen_q <= 1'b0;
      cal_due_q      <= '0;
    end else if (tag_valid_i && tag_i.kind == TAG_CAL) begin
      cal_due_seen_q <= 1'b1;
      cal_due_q      <= coarse_i + COARSE_W'(CAL_DUE_OFFSET);
    end
  end

  // the chunked sample cycle against a plain subtraction
  logic [COARSE_W-1:0] pop_coarse_q;

  always_ff @(posedge clk_i) begin
    if (pop) pop_coarse_q <= coarse_i;
  end

  // One pop per response: the queue never holds more arm tags than the one the
  // macro can hold, and every accepted response consumes one of them.
  logic [1:0] arms_queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arms_queued_q <= '0;
    end else begin
      arms_queued_q <= arms_queued_q + 2'(tag_valid_i && tag_i.kind != TAG_SWITCH) - 2'(accept);
    end
  end
`endif

  // pairing
  `KT_ASSERT(response_finds_arm, accept |-> head_is_arm)
  `KT_ASSERT(cal_leaves_on_time, accept && head.kind == TAG_CAL |-> ##CAP_LATENCY cal_valid_o)
  `KT_ASSERT(cal_hit_valid, cal_hit_o |-> cal_valid_o)
  `KT_ASSERT(
      stamp_leaves_on_time,
      accept && head.kind inside {TAG_MEAS, TAG_TRIG} |-> ##CAP_LATENCY cap_valid_o && cap_o.kind != REC_TOKEN)
  `KT_ASSERT(token_leaves_on_time,
             token_pop |-> ##CAP_LATENCY cap_valid_o && cap_o.kind == REC_TOKEN)
  `KT_ASSERT(tally_in_step, tally_valid == (decode_valid_q && is_stamp))
  `KT_ASSERT(one_pop_per_response, accept |-> arms_queued_q != '0)
  `KT_ASSERT(one_arm_outstanding, arms_queued_q <= 2'd1)

  // counts never decrease, modulo 2^48
  `KT_ASSERT(count_forward, extend |-> COUNT_W'(extended - count_q) < COUNT_STEP_LIMIT)

  `KT_ASSERT(elapsed_carry_exact, elapsed_low_full_q == &elapsed_q[ELAPSED_LOW_W-1:0])
  `KT_ASSERT(elapsed_late_exact, elapsed_late_q == (elapsed_q == ELAPSED_LATE))
  `KT_ASSERT(cal_due_exact, cal_due_seen_q |-> slot.on_time == (coarse_i == cal_due_q))

  `KT_ASSERT(sample_cycle_exact, load_valid_q |-> sample == pop_coarse_q - COARSE_W'(FE_LATENCY))

endmodule
