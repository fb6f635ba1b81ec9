`include "kt_assert.svh"

// Final arithmetic, which turns gate and block jobs into result records.
// kt_seq, kt_lsq and kt_stats each hold one job in a staging register until
// we have copied it, 64 bits per cycle, into that source's SRAM bank, and the
// jobs enter one 32-entry queue in arrival order. A reader fetches the jobs in
// order into the units' load register for three recurrence units, and results
// are retired from the head of the queue, one per cycle at most and strictly
// in job order.
module kt_fin
  import kt_pkg::*;
#(
  parameter int unsigned UNITS = 3
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         job_valid_i,
  input  kt_fin_job_t                  job_i,
  output logic                         job_taken_o,
  input  logic                         lsq_job_valid_i,
  input  kt_fin_job_t                  lsq_job_i,
  output logic                         lsq_job_taken_o,
  input  logic                         stats_job_valid_i,
  input  kt_fin_job_t                  stats_job_i,
  output logic                         stats_job_taken_o,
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

  // job images and their words
  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORD_INDEX_W = 4;
  localparam int unsigned SEQ_IMAGE_W = META_W + SEQ_OPS_W;
  localparam int unsigned LSQ_IMAGE_W = META_W + LSQ_OPS_W;
  localparam int unsigned STATS_IMAGE_W = STATS_META_W + STATS_OPS_W;
  localparam int unsigned SEQ_WORDS = (SEQ_IMAGE_W + WORD_W - 1) / WORD_W;
  localparam int unsigned LSQ_WORDS = (LSQ_IMAGE_W + WORD_W - 1) / WORD_W;
  localparam int unsigned STATS_WORDS = (STATS_IMAGE_W + WORD_W - 1) / WORD_W;
  localparam int unsigned LOAD_WORDS = LSQ_WORDS;
  localparam int unsigned LOAD_W = LOAD_WORDS * WORD_W;
  localparam int unsigned IMAGE_W = WORD_W << WORD_INDEX_W;
  localparam int unsigned BANK_DEPTH = DEPTH << WORD_INDEX_W;

  // The fourth source code is never used, and its entries keep every read in range.
  localparam logic [SOURCES:0][WORD_INDEX_W-1:0] LAST_WORD = {
    WORD_INDEX_W'(0),
    WORD_INDEX_W'(STATS_WORDS - 1),
    WORD_INDEX_W'(LSQ_WORDS - 1),
    WORD_INDEX_W'(SEQ_WORDS - 1)
  };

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
  logic        [     DEPTH-1:0] written_q;

  logic        [    SLOT_W-1:0] issue_slot;
  logic        [    SLOT_W-1:0] head_slot;

  assign issue_slot = issue_q[SLOT_W-1:0];
  assign head_slot  = head_q[SLOT_W-1:0];

  // copies in progress
  logic [     SOURCES-1:0] copying_q;
  logic [WORD_INDEX_W-1:0] copy_word_q[SOURCES];
  logic [      SLOT_W-1:0] copy_slot_q[SOURCES];
  logic [     SOURCES-1:0] copy_write;
  logic [     SOURCES-1:0] copy_last;
  logic [      SLOT_W-1:0] copy_slot  [SOURCES];

  // A job arrives in the first cycle of its valid. Later cycles of the same
  // valid belong to its copy.
  always_comb begin
    arrive[0] = job_valid_i && !copying_q[0];
    arrive[1] = lsq_job_valid_i && !copying_q[1];
    arrive[2] = stats_job_valid_i && !copying_q[2];
  end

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

  // job images
  stats_meta_t                            stats_arriving_meta;
  stats_meta_t                            stats_loaded_meta;
  logic                                   unused_stats_meta;
  logic        [SOURCES-1:0][IMAGE_W-1:0] image;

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
      stats_job_i.meta.nominal,
      job_i.operands[OPERAND_W-1:SEQ_OPS_W],
      lsq_job_i.operands[OPERAND_W-1:LSQ_OPS_W],
      stats_job_i.operands[OPERAND_W-1:STATS_OPS_W]
  };

  assign image[0] = IMAGE_W'({job_i.meta, job_i.operands[SEQ_OPS_W-1:0]});
  assign image[1] = IMAGE_W'({lsq_job_i.meta, lsq_job_i.operands[LSQ_OPS_W-1:0]});
  assign image[2] = IMAGE_W'({stats_arriving_meta, stats_job_i.operands[STATS_OPS_W-1:0]});

  // copy into the banks
  // The word index returns to zero with the last word, so the first word of
  // the next job needs no select of its own.
  for (genvar source = 0; source < SOURCES; source++) begin : g_copy
    assign copy_write[source] = arrive[source] || copying_q[source];
    assign copy_last[source] = copy_write[source] && copy_word_q[source] == LAST_WORD[source];
    assign copy_slot[source]  = copying_q[source] ? copy_slot_q[source]
                                                  : SLOT_W'(tail_q + arrive_offset[source]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copying_q[source]   <= 1'b0;
        copy_word_q[source] <= '0;
        copy_slot_q[source] <= '0;
      end else if (copy_write[source]) begin
        copying_q[source]   <= !copy_last[source];
        copy_word_q[source] <= copy_last[source] ? '0 : copy_word_q[source] + 1'b1;
        copy_slot_q[source] <= copy_slot[source];
      end
    end
  end

  assign job_taken_o       = copy_last[0];
  assign lsq_job_taken_o   = copy_last[1];
  assign stats_job_taken_o = copy_last[2];

  // reader
  // One entry is read at a time, in queue order, from the cycle in which its
  // last word is written. The load register takes the words as they return
  // and waits there for an idle unit.
  logic        [       UNITS-1:0]             unit_ready;
  logic                                       unit_free;
  logic        [      UNIT_W-1:0]             unit_pick;
  logic                                       read_start;
  logic                                       reading_q;
  logic        [WORD_INDEX_W-1:0]             read_word_q;
  logic        [      SLOT_W-1:0]             read_slot_q;
  logic        [    SOURCE_W-1:0]             read_source_q;
  logic        [WORD_INDEX_W-1:0]             read_last;
  logic                                       read_end;
  logic                                       returned_q;
  logic        [WORD_INDEX_W-1:0]             returned_word_q;
  logic                                       returned_last_q;
  logic                                       fetched_q;
  logic        [WORD_INDEX_W-1:0]             fetched_word_q;
  logic                                       fetched_last_q;
  logic        [     SOURCES-1:0]             last_write_issue;
  logic        [     SOURCES-1:0][WORD_W-1:0] bank_rdata;
  logic        [     SOURCES-1:0][WORD_W-1:0] bank_data_q;
  logic        [       SOURCES:0][WORD_W-1:0] bank_fetched;
  logic        [      WORD_W-1:0]             fetched_data;
  logic        [      LOAD_W-1:0]             load_q;
  logic                                       load_full_q;
  logic        [    SOURCE_W-1:0]             load_source_q;
  logic        [      SLOT_W-1:0]             load_tag_q;
  logic                                       load_now;
  kt_fin_job_t                                loaded;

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

  // An entry whose last word is written in this cycle can start its read,
  // because the first word is read in the next cycle.
  for (genvar source = 0; source < SOURCES; source++) begin : g_last_write
    assign last_write_issue[source] = copying_q[source] && copy_last[source]
        && copy_slot_q[source] == issue_slot;
  end

  assign load_now = load_full_q && unit_free;
  assign read_start = !reading_q && !returned_q && !fetched_q && (!load_full_q || load_now)
      && (issue_q != tail_q) && (written_q[issue_slot] || (|last_write_issue));
  assign read_last = LAST_WORD[source_q[read_slot_q]];
  assign read_end = reading_q && read_word_q == read_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q       <= 1'b0;
      read_word_q     <= '0;
      read_slot_q     <= '0;
      read_source_q   <= '0;
      returned_q      <= 1'b0;
      returned_word_q <= '0;
      returned_last_q <= 1'b0;
      fetched_q       <= 1'b0;
      fetched_word_q  <= '0;
      fetched_last_q  <= 1'b0;
      load_full_q     <= 1'b0;
      load_source_q   <= '0;
      load_tag_q      <= '0;
    end else begin
      if (read_start) begin
        reading_q     <= 1'b1;
        read_slot_q   <= issue_slot;
        read_source_q <= source_q[issue_slot];
      end else if (read_end) begin
        reading_q <= 1'b0;
      end
      read_word_q     <= (reading_q && !read_end) ? read_word_q + 1'b1 : '0;
      returned_q      <= reading_q;
      returned_word_q <= read_word_q;
      returned_last_q <= read_end;
      fetched_q       <= returned_q;
      fetched_word_q  <= returned_word_q;
      fetched_last_q  <= returned_last_q;
      if (fetched_q && fetched_last_q) begin
        load_full_q   <= 1'b1;
        load_source_q <= read_source_q;
        load_tag_q    <= read_slot_q;
      end else if (load_now) begin
        load_full_q <= 1'b0;
      end
    end
  end

  // banks, written on port A and read on port B
  for (genvar source = 0; source < SOURCES; source++) begin : g_bank
    logic              read;
    logic [WORD_W-1:0] port_a_data;
    logic              unused_port_a;

    assign unused_port_a = ^port_a_data;
    assign read          = reading_q && read_source_q == SOURCE_W'(source);

    kt_ram_2p #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(WORD_W)
    ) u_bank (
      .clk_i    (clk_i),
      .a_en_i   (copy_write[source]),
      .a_we_i   (1'b1),
      .a_addr_i ({copy_slot[source], copy_word_q[source]}),
      .a_wdata_i(image[source][copy_word_q[source]*WORD_W+:WORD_W]),
      .a_rdata_o(port_a_data),
      .b_en_i   (read),
      .b_we_i   (1'b0),
      .b_addr_i ({read_slot_q, read_word_q}),
      .b_wdata_i('0),
      .b_rdata_o(bank_rdata[source])
    );
  end

  // The 512-word macros leave too little of the cycle for the source select
  // and the load register's word select, so every bank's read data is
  // registered first.
  always_ff @(posedge clk_i) begin
    if (returned_q) begin
      bank_data_q <= bank_rdata;
    end
  end

  assign bank_fetched[SOURCES-1:0] = bank_data_q;
  assign bank_fetched[SOURCES]     = '0;
  assign fetched_data              = bank_fetched[read_source_q];

  always_ff @(posedge clk_i) begin
    if (fetched_q) begin
      load_q[fetched_word_q*WORD_W+:WORD_W] <= fetched_data;
    end
  end

  assign stats_loaded_meta = stats_meta_t'(load_q[STATS_OPS_W+:STATS_META_W]);

  logic unused_load_pad;
  assign unused_load_pad = ^load_q[LOAD_W-1:LSQ_IMAGE_W];

  always_comb begin
    loaded = '0;
    unique case (load_source_q)
      SOURCE_LSQ: begin
        loaded.meta     = kt_job_t'(load_q[LSQ_OPS_W+:META_W]);
        loaded.operands = OPERAND_W'(load_q[LSQ_OPS_W-1:0]);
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
        loaded.operands     = OPERAND_W'(load_q[STATS_OPS_W-1:0]);
      end
      default: begin
        loaded.meta     = kt_job_t'(load_q[SEQ_OPS_W+:META_W]);
        loaded.operands = OPERAND_W'(load_q[SEQ_OPS_W-1:0]);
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
    assign unit_load[unit] = load_now && (unit_pick == UNIT_W'(unit));

    kt_fin_unit #(
      .TAG_W(SLOT_W)
    ) u_unit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (unit_load[unit]),
      .ready_o     (unit_ready[unit]),
      .tag_i       (load_tag_q),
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
      written_q         <= '0;
    end else begin
      tail_q <= tail_q + arrive_count;
      if (read_start) issue_q <= issue_q + 1'b1;
      for (int source = 0; source < SOURCES; source++) begin
        if (arrive[source]) written_q[copy_slot[source]] <= 1'b0;
        if (copy_last[source]) written_q[copy_slot[source]] <= 1'b1;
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

  // results in consecutive cycles, which kt_stats' queue relies on
  localparam int unsigned RESULT_RUN_MAX = 2 * UNITS;
  logic [7:0] result_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_run_q <= '0;
    end else if (retire) begin
      result_run_q <= result_run_q + 1'b1;
    end else begin
      result_run_q <= '0;
    end
  end

  // Results over longer spans, 8 + n / 12 in n cycles, as a leaky bucket counted in twelfths
  // of a result. It starts full, gains one each cycle and pays 12 for each retirement.
  localparam int unsigned RESULT_SPAN_BURST = 8;
  localparam int unsigned READ_SPACING = 12;
  localparam int unsigned SPAN_CREDIT_MAX = RESULT_SPAN_BURST * READ_SPACING;
  int result_credit_q;
  int result_credit;

  assign result_credit = ((result_credit_q < int'(SPAN_CREDIT_MAX)) ? result_credit_q + 1
                                                                     : result_credit_q)
                         - (retire ? int'(READ_SPACING) : 0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_credit_q <= int'(SPAN_CREDIT_MAX);
    end else begin
      result_credit_q <= result_credit;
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

  // staging registers hold their job until taken
  `KT_ASSERT(seq_job_held, copying_q[0] |-> (job_valid_i && $stable(job_i)))
  `KT_ASSERT(lsq_job_held, copying_q[1] |-> (lsq_job_valid_i && $stable(lsq_job_i)))
  `KT_ASSERT(stats_job_held, copying_q[2] |-> (stats_job_valid_i && $stable(stats_job_i)))

  // reads follow the copies
  `KT_ASSERT(read_written_entry, reading_q |-> written_q[read_slot_q])
  `KT_ASSERT(read_issued_entry, reading_q |-> (PTR_W'(issue_q - head_q) != '0))
  `KT_ASSERT(load_register_free, fetched_q |-> !load_full_q)

  // one result per job
  `KT_ASSERT(one_holder_per_entry, one_holder)
  `KT_ASSERT(holder_issued, &holder_in_flight)

  // order of results
  `KT_ASSERT(arrive_to_free_entry, arrive_to_free)
  `KT_ASSERT(retire_held_entry, retire |-> occupied_q[head_slot])
  `KT_ASSERT(retire_in_order, retire |-> (sequence_q[head_slot] == retired_q))
  `KT_ASSERT(retired_not_ahead, retired_q <= enqueued_q)

  `KT_ASSERT(result_run, 32'(result_run_q) <= RESULT_RUN_MAX)
  `KT_ASSERT(result_span, result_credit >= 0)

  // progress within a bounded time
  `KT_ASSERT(progress, waiting_q < PROGRESS_LIMIT)

endmodule
