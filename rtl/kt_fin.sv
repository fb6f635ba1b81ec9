`include "kt_assert.svh"

// Final arithmetic, which turns gate and block jobs into result records.
// Jobs from kt_seq, kt_lsq and kt_stats enter one 16-entry queue in arrival
// order, up to three in a cycle. The order and each job's source stay in
// flops, while the payloads sit in one SRAM bank per source. Jobs go out in
// order to three recurrence units, and results are retired from the head of
// the queue, one per cycle at most and strictly in job order.
module kt_fin
  import kt_pkg::*;
#(
  parameter int unsigned UNITS = 3
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         job_valid_i,
  input  kt_fin_job_t                  job_i,
  input  logic                         lsq_job_valid_i,
  input  kt_fin_job_t                  lsq_job_i,
  input  logic                         stats_job_valid_i,
  input  kt_fin_job_t                  stats_job_i,
  output logic        [FIN_FREE_W-1:0] free_o,
  output logic        [FIN_FREE_W-1:0] unreserved_o,
  output logic                         reserved_retire_o,
  output logic                         result_valid_o,
  output kt_result_t                   result_o,
  output logic        [   BLOCK_W-1:0] result_block_o
);

  localparam int unsigned DEPTH = FIN_QUEUE_DEPTH;
  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = SLOT_W + 1;
  localparam int unsigned SOURCES = 3;
  localparam int unsigned SOURCE_W = 2;
  localparam int unsigned UNIT_W = $clog2(UNITS);
  localparam int unsigned META_W = $bits(kt_job_t);

  // operand bits that each source can carry
  localparam int unsigned SEQ_OPS_W = ($bits(
      kt_pulse_ops_t
  ) > $bits(
      kt_ratio_ops_t
  )) ? $bits(
      kt_pulse_ops_t
  ) : $bits(
      kt_ratio_ops_t
  );
  localparam int unsigned LSQ_OPS_W = $bits(kt_lsq_sums_t);
  localparam int unsigned STATS_OPS_W = $bits(kt_stats_ops_t);

  // A block job's counts, spans and scales come from its operands, so its
  // bank keeps only the fields that its result copies.
  typedef struct packed {
    kt_job_kind_e          kind;
    logic [CH_W-1:0]       channel;
    kt_mode_e              mode;
    logic [EPOCH_W-1:0]    epoch;
    logic [GATE_IDX_W-1:0] gate;
    kt_result_flags_t      flags;
    logic [BLOCK_W-1:0]    samples;
    logic [TS_W-1:0]       open_ts;
    logic [BLOCK_W-1:0]    block;
  } stats_meta_t;

  localparam int unsigned STATS_META_W = $bits(stats_meta_t);

  localparam logic [SOURCE_W-1:0] SOURCE_LSQ = 2'd1;
  localparam logic [SOURCE_W-1:0] SOURCE_STATS = 2'd2;

  logic        [   SOURCES-1:0] arrive;
  kt_fin_job_t                  arriving     [SOURCES];
  logic        [     PTR_W-1:0] arrive_offset[SOURCES];
  logic        [     PTR_W-1:0] arrive_count;

  // order queue and pointers
  logic        [  SOURCE_W-1:0] source_q     [  DEPTH];
  logic        [     PTR_W-1:0] tail_q;
  logic        [     PTR_W-1:0] issue_q;
  logic        [     PTR_W-1:0] head_q;
  logic        [FIN_FREE_W-1:0] free_q;
  logic        [    SLOT_W-1:0] write_ptr_q  [SOURCES];
  logic        [    SLOT_W-1:0] read_ptr_q   [SOURCES];

  logic        [    SLOT_W-1:0] issue_slot;
  logic        [    SLOT_W-1:0] head_slot;

  assign issue_slot  = issue_q[SLOT_W-1:0];
  assign head_slot   = head_q[SLOT_W-1:0];

  // arrivals, in the fixed order kt_seq, kt_lsq, kt_stats within a cycle
  assign arrive      = {stats_job_valid_i, lsq_job_valid_i, job_valid_i};
  assign arriving[0] = job_i;
  assign arriving[1] = lsq_job_i;
  assign arriving[2] = stats_job_i;

  always_comb begin
    arrive_count = '0;
    for (int source = 0; source < SOURCES; source++) begin
      arrive_offset[source] = arrive_count;
      arrive_count          = arrive_count + PTR_W'(arrive[source]);
    end
  end

  // A reserved job keeps its commit's reservation until its result leaves, so each entry is
  // counted once by the commit room rule. The mark is kept per slot to return it then.
  logic [DEPTH-1:0] slot_reserved_q;
  logic [PTR_W-1:0] unreserved_arrivals;

  always_comb begin
    unreserved_arrivals = '0;
    for (int source = 0; source < SOURCES; source++) begin
      unreserved_arrivals = unreserved_arrivals
          + PTR_W'(arrive[source] && !arriving[source].meta.reserved);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int source = 0; source < SOURCES; source++) begin
      if (arrive[source]) begin
        source_q[SLOT_W'(tail_q+arrive_offset[source])]        <= SOURCE_W'(source);
        slot_reserved_q[SLOT_W'(tail_q+arrive_offset[source])] <= arriving[source].meta.reserved;
      end
    end
  end

  // payload banks
  // A bank is a FIFO of its source's jobs. Its write in the arrival cycle
  // takes the port, and a read for the units waits for a cycle without one.
  logic                                       issue;
  logic        [                SOURCE_W-1:0] issue_source;
  logic        [                 SOURCES-1:0] bank_read;
  logic        [        META_W+SEQ_OPS_W-1:0] seq_rdata;
  logic        [        META_W+LSQ_OPS_W-1:0] lsq_rdata;
  logic        [STATS_META_W+STATS_OPS_W-1:0] stats_rdata;
  stats_meta_t                                stats_arriving_meta;
  stats_meta_t                                stats_loaded_meta;
  logic                                       unused_stats_meta;

  assign stats_arriving_meta = '{
          kind: stats_job_i.meta.kind,
          channel: stats_job_i.meta.channel,
          mode: stats_job_i.meta.mode,
          epoch: stats_job_i.meta.epoch,
          gate: stats_job_i.meta.gate,
          flags: stats_job_i.meta.flags,
          samples: stats_job_i.meta.samples[BLOCK_W-1:0],
          open_ts: stats_job_i.meta.open_ts,
          block: stats_job_i.meta.block
      };
  assign unused_stats_meta = ^{
      stats_job_i.meta.reserved,
      stats_job_i.meta.samples[SAMPLES_W-1:BLOCK_W],
      stats_job_i.meta.delta_count,
      stats_job_i.meta.delta_time,
      stats_job_i.meta.ftb,
      stats_job_i.meta.nominal
  };

  kt_ram_1p #(
    .DEPTH(DEPTH),
    .WIDTH(META_W + SEQ_OPS_W)
  ) u_seq_bank (
    .clk_i  (clk_i),
    .en_i   (arrive[0] || bank_read[0]),
    .we_i   (arrive[0]),
    .addr_i (arrive[0] ? write_ptr_q[0] : read_ptr_q[0]),
    .wdata_i({job_i.meta, job_i.operands[SEQ_OPS_W-1:0]}),
    .rdata_o(seq_rdata)
  );

  kt_ram_1p #(
    .DEPTH(DEPTH),
    .WIDTH(META_W + LSQ_OPS_W)
  ) u_lsq_bank (
    .clk_i  (clk_i),
    .en_i   (arrive[1] || bank_read[1]),
    .we_i   (arrive[1]),
    .addr_i (arrive[1] ? write_ptr_q[1] : read_ptr_q[1]),
    .wdata_i({lsq_job_i.meta, lsq_job_i.operands[LSQ_OPS_W-1:0]}),
    .rdata_o(lsq_rdata)
  );

  kt_ram_1p #(
    .DEPTH(DEPTH),
    .WIDTH(STATS_META_W + STATS_OPS_W)
  ) u_stats_bank (
    .clk_i  (clk_i),
    .en_i   (arrive[2] || bank_read[2]),
    .we_i   (arrive[2]),
    .addr_i (arrive[2] ? write_ptr_q[2] : read_ptr_q[2]),
    .wdata_i({stats_arriving_meta, stats_job_i.operands[STATS_OPS_W-1:0]}),
    .rdata_o(stats_rdata)
  );

  // issue to the lowest ready unit
  // One read is in flight at a time, and its unit is loaded in the next cycle.
  logic        [   UNITS-1:0] unit_ready;
  logic                       unit_free;
  logic        [  UNIT_W-1:0] unit_pick;
  logic                       read_valid_q;
  logic        [SOURCE_W-1:0] read_source_q;
  logic        [  UNIT_W-1:0] read_unit_q;
  logic        [  SLOT_W-1:0] read_tag_q;
  kt_fin_job_t                loaded;

  always_comb begin
    unit_free = 1'b0;
    unit_pick = '0;
    for (int unit = UNITS - 1; unit >= 0; unit--) begin
      if (unit_ready[unit]) begin
        unit_free = 1'b1;
        unit_pick = UNIT_W'(unit);
      end
    end
  end

  // Whether a job waits to issue, and its source, are registered from the
  // next pointers, which keeps the source mux off the path to the SRAM
  // enables that fan out to every macro of a bank.
  logic [   PTR_W-1:0] issue_next;
  logic [   PTR_W-1:0] tail_next;
  logic [SOURCE_W-1:0] issue_source_next;
  logic                issue_waiting_q;
  logic [SOURCE_W-1:0] issue_source_q;

  assign issue_next = issue_q + PTR_W'(issue);
  assign tail_next  = tail_q + arrive_count;

  always_comb begin
    issue_source_next = source_q[issue_next[SLOT_W-1:0]];
    for (int source = 0; source < SOURCES; source++) begin
      if (arrive[source] && SLOT_W'(tail_q + arrive_offset[source]) == issue_next[SLOT_W-1:0]) begin
        issue_source_next = SOURCE_W'(source);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_waiting_q <= 1'b0;
      issue_source_q  <= '0;
    end else begin
      issue_waiting_q <= (issue_next != tail_next);
      issue_source_q  <= issue_source_next;
    end
  end

  logic issue_bank_busy;

  always_comb begin
    issue_bank_busy = 1'b0;
    for (int source = 0; source < SOURCES; source++) begin
      if (issue_source_q == SOURCE_W'(source) && arrive[source]) issue_bank_busy = 1'b1;
    end
  end

  assign issue_source = issue_source_q;
  assign issue        = issue_waiting_q && !read_valid_q && unit_free && !issue_bank_busy;

  always_comb begin
    bank_read = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (issue && issue_source == SOURCE_W'(source)) bank_read[source] = 1'b1;
    end
  end

  assign stats_loaded_meta = stats_meta_t'(stats_rdata[STATS_OPS_W+:STATS_META_W]);

  always_comb begin
    loaded = '0;
    unique case (read_source_q)
      SOURCE_LSQ: begin
        loaded.meta     = kt_job_t'(lsq_rdata[LSQ_OPS_W+:META_W]);
        loaded.operands = OPERAND_W'(lsq_rdata[LSQ_OPS_W-1:0]);
      end
      SOURCE_STATS: begin
        loaded.meta.kind    = stats_loaded_meta.kind;
        loaded.meta.channel = stats_loaded_meta.channel;
        loaded.meta.mode    = stats_loaded_meta.mode;
        loaded.meta.epoch   = stats_loaded_meta.epoch;
        loaded.meta.gate    = stats_loaded_meta.gate;
        loaded.meta.flags   = stats_loaded_meta.flags;
        loaded.meta.samples = SAMPLES_W'(stats_loaded_meta.samples);
        loaded.meta.open_ts = stats_loaded_meta.open_ts;
        loaded.meta.block   = stats_loaded_meta.block;
        loaded.operands     = OPERAND_W'(stats_rdata[STATS_OPS_W-1:0]);
      end
      default: begin
        loaded.meta     = kt_job_t'(seq_rdata[SEQ_OPS_W+:META_W]);
        loaded.operands = OPERAND_W'(seq_rdata[SEQ_OPS_W-1:0]);
      end
    endcase
  end

  // units
  logic       [  UNITS-1:0] unit_load;
  logic       [  UNITS-1:0] unit_out_valid;
  logic       [  UNITS-1:0] unit_match;
  logic       [  UNITS-1:0] unit_take;
  logic       [ SLOT_W-1:0] unit_out_tag   [UNITS];
  kt_result_t               unit_result    [UNITS];
  logic       [BLOCK_W-1:0] unit_block     [UNITS];
  logic                     retire;

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    assign unit_load[unit] = read_valid_q && (read_unit_q == UNIT_W'(unit));

    kt_fin_unit #(
      .TAG_W(SLOT_W)
    ) u_unit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (unit_load[unit]),
      .ready_o     (unit_ready[unit]),
      .tag_i       (read_tag_q),
      .job_i       (loaded),
      .out_valid_o (unit_out_valid[unit]),
      .out_take_i  (unit_take[unit]),
      .out_tag_o   (unit_out_tag[unit]),
      .out_result_o(unit_result[unit]),
      .out_block_o (unit_block[unit])
    );

    assign unit_match[unit] = unit_out_valid[unit] && (unit_out_tag[unit] == head_slot);
    assign unit_take[unit]  = unit_match[unit];
  end

  // retirement
  // The head retires once it has been issued and its unit holds the result.
  kt_result_t               result_d;
  logic       [BLOCK_W-1:0] block_d;
  kt_result_t               result_q;
  logic       [BLOCK_W-1:0] block_q;
  logic                     result_valid_q;

  assign retire = (head_q != issue_q) && (|unit_match);

  always_comb begin
    result_d = unit_result[0];
    block_d  = unit_block[0];
    for (int unit = 1; unit < UNITS; unit++) begin
      if (unit_match[unit]) begin
        result_d = unit_result[unit];
        block_d  = unit_block[unit];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire) begin
      result_q <= result_d;
      block_q  <= block_d;
    end
  end

  // pointers and entry counts
  // An entry counts as held from the cycle after its job arrives until the
  // cycle its result leaves, so free_o and unreserved_o are registers.
  logic                  result_reserved_q;
  logic [FIN_FREE_W-1:0] unreserved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q            <= '0;
      issue_q           <= '0;
      head_q            <= '0;
      free_q            <= FIN_FREE_W'(DEPTH);
      unreserved_q      <= '0;
      result_valid_q    <= 1'b0;
      result_reserved_q <= 1'b0;
      read_valid_q      <= 1'b0;
      read_source_q     <= '0;
      read_unit_q       <= '0;
      read_tag_q        <= '0;
      for (int source = 0; source < SOURCES; source++) begin
        write_ptr_q[source] <= '0;
        read_ptr_q[source]  <= '0;
      end
    end else begin
      tail_q <= tail_next;
      for (int source = 0; source < SOURCES; source++) begin
        if (arrive[source]) write_ptr_q[source] <= write_ptr_q[source] + 1'b1;
        if (bank_read[source]) read_ptr_q[source] <= read_ptr_q[source] + 1'b1;
      end
      read_valid_q <= issue;
      if (issue) begin
        issue_q       <= issue_next;
        read_source_q <= issue_source;
        read_unit_q   <= unit_pick;
        read_tag_q    <= issue_slot;
      end
      if (retire) head_q <= head_q + 1'b1;
      free_q <= free_q - FIN_FREE_W'(arrive_count) + FIN_FREE_W'(result_valid_q);
      unreserved_q <= unreserved_q + FIN_FREE_W'(unreserved_arrivals)
          - FIN_FREE_W'(result_valid_q && !result_reserved_q);
      result_valid_q <= retire;
      result_reserved_q <= retire && slot_reserved_q[head_slot];
    end
  end

  assign free_o            = free_q;
  assign unreserved_o      = unreserved_q;
  assign reserved_retire_o = result_valid_q && result_reserved_q;
  assign result_valid_o    = result_valid_q;
  assign result_o          = result_q;
  assign result_block_o    = block_q;

`ifndef SYNTHESIS
  logic [BLOCK_W-1:0] stats_arriving_k;
  assign stats_arriving_k = stats_job_i.operands[BLOCK_W-1:0];

  // a block's gate count fits the bank's field
  logic stats_samples_fit;
  assign stats_samples_fit = (stats_job_i.meta.samples[SAMPLES_W-1:BLOCK_W] == '0);

  logic [PTR_W-1:0] stored;
  assign stored = tail_q - head_q;

  // An occupancy bit and a sequence number per entry are written at arrival
  // and checked at retirement.
  logic [DEPTH-1:0] occupied_q;
  logic [     31:0] sequence_q     [DEPTH];
  logic [     31:0] enqueued_q;
  logic [     31:0] retired_q;
  logic             arrive_to_free;

  always_comb begin
    arrive_to_free = 1'b1;
    for (int source = 0; source < SOURCES; source++) begin
      if (arrive[source] && occupied_q[SLOT_W'(tail_q+arrive_offset[source])]) begin
        arrive_to_free = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q <= '0;
      enqueued_q <= '0;
      retired_q  <= '0;
    end else begin
      for (int source = 0; source < SOURCES; source++) begin
        if (arrive[source]) begin
          sequence_q[SLOT_W'(tail_q+arrive_offset[source])] <= enqueued_q + 32'(arrive_offset[source]);
        end
      end
      enqueued_q <= enqueued_q + 32'(arrive_count);
      if (retire) retired_q <= retired_q + 1;
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (retire && head_slot == SLOT_W'(slot)) occupied_q[slot] <= 1'b0;
      end
      for (int source = 0; source < SOURCES; source++) begin
        if (arrive[source]) occupied_q[SLOT_W'(tail_q+arrive_offset[source])] <= 1'b1;
      end
    end
  end

  // cycles that a held job has waited without a retirement
  localparam int unsigned PROGRESS_LIMIT = 4096;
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

  // entries held by unreserved jobs, counted from the occupancy bits
  logic [PTR_W-1:0] unreserved_held;

  always_comb begin
    unreserved_held = PTR_W'(result_valid_q && !result_reserved_q);
    for (int slot = 0; slot < DEPTH; slot++) begin
      unreserved_held = unreserved_held + PTR_W'(occupied_q[slot] && !slot_reserved_q[slot]);
    end
  end

  logic [UNITS-1:0] holder_in_flight;
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_holder
    assign holder_in_flight[unit] = !unit_out_valid[unit] ||
        (PTR_W'(SLOT_W'(unit_out_tag[unit] - head_slot)) < PTR_W'(issue_q - head_q));
  end

  logic one_holder;
  always_comb begin
    one_holder = 1'b1;
    for (int first = 0; first < UNITS; first++) begin
      for (int second = first + 1; second < UNITS; second++) begin
        if (unit_out_valid[first] && unit_out_valid[second]
            && unit_out_tag[first] == unit_out_tag[second]) begin
          one_holder = 1'b0;
        end
      end
    end
  end
`endif

  // queue bounds
  // Upstream units never wait, so a job that finds the queue full would be
  // lost. Commit reservations keep that from happening.
  `KT_ASSERT(no_job_when_full, 32'(arrive_count) <= 32'(free_q))
  `KT_ASSERT(free_matches_held, (32'(free_q) + 32'(stored) + 32'(result_valid_q)) == DEPTH)
  `KT_ASSERT(unreserved_matches_held, 32'(unreserved_q) == 32'(unreserved_held))
  `KT_ASSERT(pointers_ordered, (PTR_W'(issue_q - head_q) <= stored) && (stored <= PTR_W'(DEPTH)))
  `KT_ASSERT(seq_job_kind,
             job_valid_i |-> (job_i.meta.kind == JOB_PASS || job_i.meta.kind == JOB_RECIP))
  `KT_ASSERT(
      lsq_job_kind,
      lsq_job_valid_i |-> (lsq_job_i.meta.kind == JOB_LSQ || lsq_job_i.meta.kind == JOB_PASS))
  `KT_ASSERT(stats_job_kind, stats_job_valid_i |-> (stats_job_i.meta.kind == JOB_STATS))
  `KT_ASSERT(
      recip_time_nonzero,
      (job_valid_i && job_i.meta.kind == JOB_RECIP && job_i.meta.mode == MODE_RECIP && !job_i.meta.flags.no_data) |-> (job_i.meta.delta_time != '0))
  // A block of fewer than two gates comes flagged no-data and is not computed.
  `KT_ASSERT(
      stats_two_gates,
      (stats_job_valid_i && !stats_job_i.meta.flags.no_data) |-> (32'(stats_arriving_k) >= 2))
  `KT_ASSERT(stats_samples_in_bank, stats_job_valid_i |-> stats_samples_fit)

  `KT_ASSERT(
      issue_state_registered,
      issue_waiting_q == (issue_q != tail_q) && (!issue_waiting_q || issue_source_q == source_q[issue_slot]))

  // one result per job
  `KT_ASSERT(one_holder_per_entry, one_holder)
  `KT_ASSERT(holder_issued, &holder_in_flight)
  `KT_ASSERT(load_ready_unit, read_valid_q |-> unit_ready[read_unit_q])

  // order of results
  `KT_ASSERT(arrive_to_free_entry, arrive_to_free)
  `KT_ASSERT(retire_held_entry, retire |-> occupied_q[head_slot])
  `KT_ASSERT(retire_in_order, retire |-> (sequence_q[head_slot] == retired_q))
  `KT_ASSERT(retired_not_ahead, retired_q <= enqueued_q)

  // progress within a bounded time
  `KT_ASSERT(progress, waiting_q < PROGRESS_LIMIT)

endmodule
