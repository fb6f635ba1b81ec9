`include "kt_assert.svh"

// Final arithmetic, which turns measurement jobs into gate result records.
// Jobs wait in a 16-entry queue. A shared preparation stage forms each job's
// limb products and normalized operands, and two recurrence units each take a
// whole job. Results are retired from the head of the queue, one per cycle at
// most and strictly in job order, whichever unit finishes first.
module kt_fin
  import kt_pkg::*;
#(
  parameter int unsigned OPERAND_W = 128
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        job_valid_i,
  input  kt_job_t                     job_i,
  output logic       [FIN_FREE_W-1:0] free_o,
  output logic                        reserved_enq_o,
  output logic                        result_valid_o,
  output kt_result_t                  result_o
);

  localparam int unsigned DEPTH = FIN_QUEUE_DEPTH;
  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = SLOT_W + 1;
  localparam int unsigned INDEX_W = $clog2(OPERAND_W);
  localparam int unsigned UNITS = 2;

  // queue
  // We keep it as three flop arrays split by reader. The labels and spans go
  // into the result, and the spans and scales into the arithmetic.
  typedef struct packed {
    kt_job_kind_e          kind;
    logic [CH_W-1:0]       channel;
    kt_mode_e              mode;
    logic [EPOCH_W-1:0]    epoch;
    logic [GATE_IDX_W-1:0] gate;
    kt_result_flags_t      flags;
    logic [SAMPLES_W-1:0]  samples;
  } job_label_t;

  typedef struct packed {
    logic [COUNT_W-1:0] delta_count;
    logic [TS_W-1:0]    delta_time;
    logic [TS_W-1:0]    open_ts;
  } job_span_t;

  typedef struct packed {
    logic [FTB_W-1:0]     ftb;
    logic [NOMINAL_W-1:0] nominal;
  } job_scale_t;

  job_label_t                    label_q             [DEPTH];
  job_span_t                     span_q              [DEPTH];
  job_scale_t                    scale_q             [DEPTH];
  logic         [     PTR_W-1:0] tail_q;
  logic         [     PTR_W-1:0] prep_q;
  logic         [     PTR_W-1:0] head_q;
  logic         [FIN_FREE_W-1:0] free_q;

  logic         [    SLOT_W-1:0] tail_slot;
  logic         [    SLOT_W-1:0] prep_slot;
  logic         [    SLOT_W-1:0] head_slot;
  kt_job_kind_e                  prep_kind;
  logic                          prep_pending;
  logic                          prep_compute;
  logic                          prep_take;
  logic                          prep_advance;
  logic                          head_pending;
  logic                          head_compute;
  logic                          retire;

  // preparation
  logic                          op_valid;
  logic                          op_take;
  logic         [    SLOT_W-1:0] op_tag;
  logic                          op_zero;
  logic         [ OPERAND_W-1:0] op_count_ftb;
  logic         [   INDEX_W-1:0] op_count_ftb_msb;
  logic         [ OPERAND_W-1:0] op_delta_time;
  logic         [   INDEX_W-1:0] op_delta_time_msb;
  logic         [ OPERAND_W-1:0] op_nominal_time;
  logic         [   INDEX_W-1:0] op_nominal_time_msb;

  // units
  logic         [     UNITS-1:0] unit_ready;
  logic         [     UNITS-1:0] unit_load;
  logic         [     UNITS-1:0] unit_out_valid;
  logic         [     UNITS-1:0] unit_match;
  logic         [     UNITS-1:0] unit_take;
  logic         [    SLOT_W-1:0] unit_out_tag        [UNITS];
  logic         [          63:0] unit_value0         [UNITS];
  logic         [          63:0] unit_value1         [UNITS];
  logic         [          63:0] unit_deviation      [UNITS];
  logic         [     UNITS-1:0] unit_saturated;

  // result
  logic                          result_valid_q;
  kt_result_t                    result_q;
  kt_result_t                    result_d;

  assign tail_slot = tail_q[SLOT_W-1:0];
  assign prep_slot = prep_q[SLOT_W-1:0];
  assign head_slot = head_q[SLOT_W-1:0];

  // enqueue
  always_ff @(posedge clk_i) begin
    if (job_valid_i) begin
      label_q[tail_slot] <= '{
          kind: job_i.kind,
          channel: job_i.channel,
          mode: job_i.mode,
          epoch: job_i.epoch,
          gate: job_i.gate,
          flags: job_i.flags,
          samples: job_i.samples
      };
      span_q[tail_slot] <= '{
          delta_count: job_i.delta_count,
          delta_time: job_i.delta_time,
          open_ts: job_i.open_ts
      };
      scale_q[tail_slot] <= '{ftb: job_i.ftb, nominal: job_i.nominal};
    end
  end

  assign reserved_enq_o = job_valid_i && job_i.reserved;

  // preparation pointer
  // Only reciprocal jobs need arithmetic. Every other job is stepped over and
  // later retired with zero values.
  assign prep_kind      = label_q[prep_slot].kind;
  assign prep_pending   = (prep_q != tail_q);
  assign prep_compute   = prep_pending && (prep_kind == JOB_RECIP);
  assign prep_advance   = prep_pending && (prep_kind != JOB_RECIP || prep_take);

  kt_fin_prep #(
    .OPERAND_W(OPERAND_W),
    .TAG_W    (SLOT_W)
  ) u_prep (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .job_valid_i          (prep_compute),
    .job_tag_i            (prep_slot),
    .job_delta_count_i    (span_q[prep_slot].delta_count),
    .job_delta_time_i     (span_q[prep_slot].delta_time),
    .job_ftb_i            (scale_q[prep_slot].ftb),
    .job_nominal_i        (scale_q[prep_slot].nominal),
    .job_take_o           (prep_take),
    .op_valid_o           (op_valid),
    .op_take_i            (op_take),
    .op_tag_o             (op_tag),
    .op_zero_o            (op_zero),
    .op_count_ftb_o       (op_count_ftb),
    .op_count_ftb_msb_o   (op_count_ftb_msb),
    .op_delta_time_o      (op_delta_time),
    .op_delta_time_msb_o  (op_delta_time_msb),
    .op_nominal_time_o    (op_nominal_time),
    .op_nominal_time_msb_o(op_nominal_time_msb)
  );

  // dispatch, lowest free unit first
  assign unit_load[0] = op_valid && unit_ready[0];
  assign unit_load[1] = op_valid && !unit_ready[0] && unit_ready[1];
  assign op_take      = |unit_load;

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    kt_fin_unit #(
      .OPERAND_W(OPERAND_W),
      .TAG_W    (SLOT_W)
    ) u_unit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .load_i            (unit_load[unit]),
      .ready_o           (unit_ready[unit]),
      .tag_i             (op_tag),
      .zero_i            (op_zero),
      .count_ftb_i       (op_count_ftb),
      .count_ftb_msb_i   (op_count_ftb_msb),
      .delta_time_i      (op_delta_time),
      .delta_time_msb_i  (op_delta_time_msb),
      .nominal_time_i    (op_nominal_time),
      .nominal_time_msb_i(op_nominal_time_msb),
      .out_valid_o       (unit_out_valid[unit]),
      .out_take_i        (unit_take[unit]),
      .out_tag_o         (unit_out_tag[unit]),
      .out_value0_o      (unit_value0[unit]),
      .out_value1_o      (unit_value1[unit]),
      .out_deviation_o   (unit_deviation[unit]),
      .out_saturated_o   (unit_saturated[unit])
    );

    assign unit_match[unit] = unit_out_valid[unit] && (unit_out_tag[unit] == head_slot);
    assign unit_take[unit]  = retire && head_compute && unit_match[unit];
  end

  // retirement
  // The head retires once the preparation pointer has passed it and, for a
  // reciprocal job, once a unit holds its result.
  assign head_pending = (head_q != prep_q);
  assign head_compute = (label_q[head_slot].kind == JOB_RECIP);
  assign retire       = head_pending && (!head_compute || (|unit_match));

  always_comb begin
    result_d                = '0;
    result_d.header.kind    = RESULT_GATE;
    result_d.header.channel = label_q[head_slot].channel;
    result_d.header.mode    = label_q[head_slot].mode;
    result_d.header.flags   = label_q[head_slot].flags;
    result_d.epoch          = label_q[head_slot].epoch;
    result_d.gate           = label_q[head_slot].gate;
    result_d.samples        = label_q[head_slot].samples;
    result_d.delta_count    = 64'(span_q[head_slot].delta_count);
    result_d.delta_time     = span_q[head_slot].delta_time;
    result_d.open_ts        = span_q[head_slot].open_ts;
    if (head_compute) begin
      if (unit_match[0]) begin
        result_d.value0                 = unit_value0[0];
        result_d.value1                 = unit_value1[0];
        result_d.deviation              = unit_deviation[0];
        result_d.header.flags.saturated = label_q[head_slot].flags.saturated || unit_saturated[0];
      end else begin
        result_d.value0                 = unit_value0[1];
        result_d.value1                 = unit_value1[1];
        result_d.deviation              = unit_deviation[1];
        result_d.header.flags.saturated = label_q[head_slot].flags.saturated || unit_saturated[1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire) result_q <= result_d;
  end

  // pointers and free count
  // An entry counts as held from the cycle after its job arrives until the
  // cycle its result leaves, so free_o is a register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q         <= '0;
      prep_q         <= '0;
      head_q         <= '0;
      free_q         <= FIN_FREE_W'(DEPTH);
      result_valid_q <= 1'b0;
    end else begin
      if (job_valid_i) tail_q <= tail_q + 1'b1;
      if (prep_advance) prep_q <= prep_q + 1'b1;
      if (retire) head_q <= head_q + 1'b1;
      free_q         <= free_q - FIN_FREE_W'(job_valid_i) + FIN_FREE_W'(result_valid_q);
      result_valid_q <= retire;
    end
  end

  assign free_o         = free_q;
  assign result_valid_o = result_valid_q;
  assign result_o       = result_q;

`ifndef SYNTHESIS
  logic [PTR_W-1:0] stored;
  assign stored = tail_q - head_q;

  // An occupancy bit and a sequence number per entry are written at enqueue
  // and checked at retirement.
  logic [DEPTH-1:0] occupied_q;
  logic [     31:0] sequence_q [DEPTH];
  logic [     31:0] enqueued_q;
  logic [     31:0] retired_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q <= '0;
      enqueued_q <= '0;
      retired_q  <= '0;
    end else begin
      if (job_valid_i) begin
        sequence_q[tail_slot] <= enqueued_q;
        enqueued_q            <= enqueued_q + 1;
      end
      if (retire) retired_q <= retired_q + 1;
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (job_valid_i && tail_slot == SLOT_W'(slot)) occupied_q[slot] <= 1'b1;
        else if (retire && head_slot == SLOT_W'(slot)) occupied_q[slot] <= 1'b0;
      end
    end
  end

  // cycles that a held job has waited without a retirement
  localparam int unsigned PROGRESS_LIMIT = 1024;
  logic [31:0] waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else if (stored == '0 || retire) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= waiting_q + 1;
    end
  end
`endif

  // queue bounds
  `KT_ASSERT(no_job_when_full, job_valid_i |-> (free_q != '0))
  `KT_ASSERT(free_matches_held, (32'(free_q) + 32'(stored) + 32'(result_valid_q)) == DEPTH)
  `KT_ASSERT(pointers_ordered, (PTR_W'(prep_q - head_q) <= stored) && (stored <= PTR_W'(DEPTH)))
  `KT_ASSERT(known_job_kind, job_valid_i |-> (job_i.kind == JOB_PASS || job_i.kind == JOB_RECIP))
  `KT_ASSERT(recip_time_nonzero,
             (job_valid_i && job_i.kind == JOB_RECIP) |-> (job_i.delta_time != '0))
  `KT_ASSERT(recip_nominal_nonzero,
             (job_valid_i && job_i.kind == JOB_RECIP) |-> (job_i.nominal != '0))

  // one result per job
  // No two units hold the same entry, and a unit only holds an entry that the
  // preparation pointer has passed and that has not been retired.
  `KT_ASSERT_NEVER(one_holder,
                   unit_out_valid[0] && unit_out_valid[1] && unit_out_tag[0] == unit_out_tag[1])

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_holder_check
    `KT_ASSERT(holder_in_flight,
               unit_out_valid[unit]
               |-> (PTR_W'(SLOT_W'(unit_out_tag[unit] - head_slot)) < PTR_W'(prep_q - head_q)))
  end

  // order of results
  `KT_ASSERT(enqueue_to_free_entry, job_valid_i |-> !occupied_q[tail_slot])
  `KT_ASSERT(retire_held_entry, retire |-> occupied_q[head_slot])
  `KT_ASSERT(retire_in_order, retire |-> (sequence_q[head_slot] == retired_q))
  `KT_ASSERT(retired_not_ahead, retired_q <= enqueued_q)

  // progress within a bounded time
  `KT_ASSERT(progress, waiting_q < PROGRESS_LIMIT)

endmodule
