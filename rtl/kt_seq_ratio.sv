`include "kt_assert.svh"

// Ratio gates of one channel A waiting for the partner's gate of the same epoch and index.
// Every channel's closed gates are offered here, and the two latest of the partner's are kept.
// A closed gate of A waits in a holding register until a partner gate matches it, a newer one
// shows that it will not come, or A closes its next gate; gates of other modes pass through the
// same register only when a ratio gate is still ahead of them, so jobs leave in order.
module kt_seq_ratio
  import kt_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic          [ NUM_CH-1:0] close_valid_i,
  input  kt_seq_close_t [ NUM_CH-1:0] close_i,
  input  logic                        gate_close_i,
  input  logic                        new_valid_i,
  input  logic                        new_wait_i,
  input  kt_fin_job_t                 new_job_i,
  input  logic                        several_i,
  input  logic          [   CH_W-1:0] partner_i,
  input  logic          [   CH_W-1:0] next_partner_i,
  output logic                        job_valid_o,
  output kt_fin_job_t                 job_o,
  output logic                        held_valid_o,
  output logic          [EPOCH_W-1:0] held_epoch_o
);

  // closed gate of this channel waiting for the partner's, or ready to leave
  typedef struct packed {
    logic            wait_partner;
    logic [CH_W-1:0] partner;
    logic            several;
    kt_fin_job_t     job;
  } held_t;

  localparam int unsigned PARTNER_SLOTS = 2;

  logic                              held_valid_q;
  held_t                             held_q;
  logic                              held_valid_d;
  held_t                             held_d;
  kt_seq_close_t [PARTNER_SLOTS-1:0] slot_q;
  logic          [PARTNER_SLOTS-1:0] slot_valid_q;
  kt_seq_close_t [PARTNER_SLOTS-1:0] slot_d;
  logic          [PARTNER_SLOTS-1:0] slot_valid_d;
  logic                              slot_shift;
  logic          [         CH_W-1:0] source;
  logic                              slot_push;
  logic                              slot_pop;
  kt_seq_close_t                     head;
  logic                              head_valid;
  logic          [      EPOCH_W-1:0] epoch_ahead;
  logic          [   GATE_IDX_W-1:0] gate_ahead;
  logic                              head_match;
  logic                              head_older;
  logic                              head_newer;
  logic                              head_final;
  logic                              held_waiting;
  logic                              held_leaves;
  logic                              held_forced;
  kt_fin_job_t                       held_out;
  kt_ratio_ops_t                     ratio_ops;


  // partner gates, oldest first
  // Partner gates are routed by the state after this cycle's record, so that a gate of A and
  // one of B in the same cycle are taken in that order.
  assign source     = (held_valid_d && held_d.wait_partner) ? held_d.partner : next_partner_i;
  assign slot_push  = close_valid_i[source];
  assign head       = slot_q[0];
  assign head_valid = slot_valid_q[0];

  // a push onto a full list drops the oldest
  assign slot_shift = slot_pop || (slot_push && slot_valid_q[PARTNER_SLOTS-1]);

  always_comb begin
    slot_valid_d = slot_valid_q;
    slot_d       = slot_q;
    if (slot_shift) begin
      slot_valid_d = {1'b0, slot_valid_q[PARTNER_SLOTS-1:1]};
      slot_d[0]    = slot_q[1];
    end
    if (slot_push) begin
      if (slot_valid_d[0]) begin
        slot_valid_d[1] = 1'b1;
        slot_d[1]       = close_i[source];
      end else begin
        slot_valid_d[0] = 1'b1;
        slot_d[0]       = close_i[source];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_d;
    end
  end

  // Data registers are reset too, so that bits that only ever load constants, and copies that
  // synthesis merges, start alike in the design and its netlist.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_d;
    end
  end

  // partner gate against the waiting gate, by the sign of the wrapped differences
  assign held_waiting = held_valid_q && held_q.wait_partner;
  assign epoch_ahead  = head.epoch - held_q.job.meta.epoch;
  assign gate_ahead   = head.gate - held_q.job.meta.gate;

  always_comb begin
    head_match = 1'b0;
    head_older = 1'b0;
    head_newer = 1'b0;
    head_final = 1'b0;
    if (held_waiting && head_valid) begin
      if (epoch_ahead == '0) begin
        if (head.none) begin
          head_older = 1'b1;
        end else if (gate_ahead == '0) begin
          head_match = 1'b1;
        end else if (gate_ahead[GATE_IDX_W-1]) begin
          head_older = 1'b1;
          head_final = head.flags.partial;
        end else begin
          head_newer = 1'b1;
        end
      end else if (epoch_ahead[EPOCH_W-1]) begin
        head_older = 1'b1;
      end else begin
        head_newer = 1'b1;
      end
    end
  end

  // A switch of the partner that closed no gate is used up once it has sent a gate away,
  // because nothing of an older epoch can follow it.
  assign slot_pop = head_match || head_older || (head_newer && head.none);

  // holding register
  assign held_forced = held_waiting && gate_close_i && !head_match;
  // A partner gate closed by a stop is the partner's last of its epoch, so a later gate of A
  // cannot be matched any more and leaves without it.
  assign held_leaves = held_valid_q && (!held_q.wait_partner || head_match || head_newer
                                        || head_final || held_forced);

  assign ratio_ops = '{delta_count_b: head.delta_count, delta_time_b: head.delta_time};

  always_comb begin
    held_out = held_q.job;
    if (held_q.wait_partner) begin
      if (head_match) begin
        held_out.meta.flags = held_q.job.meta.flags | head.flags;
        if (held_q.several && head.several) begin
          held_out.operands = OPERAND_W'(ratio_ops);
        end else begin
          held_out.meta.kind          = JOB_PASS;
          held_out.meta.flags.no_data = 1'b1;
        end
      end else begin
        held_out.meta.kind            = JOB_PASS;
        held_out.meta.flags.no_data   = 1'b1;
        held_out.meta.flags.no_signal = 1'b1;
      end
      if (held_out.meta.kind == JOB_PASS) begin
        held_out.meta.delta_count = '0;
        held_out.meta.delta_time  = '0;
      end
    end
  end

  always_comb begin
    held_valid_d = held_valid_q && !held_leaves;
    held_d       = held_q;
    job_valid_o  = 1'b0;
    job_o        = new_job_i;

    if (held_leaves) begin
      job_valid_o = 1'b1;
      job_o       = held_out;
    end else if (new_valid_i && !new_wait_i && !held_valid_q) begin
      job_valid_o = 1'b1;
    end

    if (new_valid_i && (new_wait_i || held_valid_q)) begin
      held_valid_d = 1'b1;
      held_d = '{
          wait_partner: new_wait_i,
          partner: partner_i,
          several: several_i,
          job: new_job_i
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else begin
      held_valid_q <= held_valid_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_d;
    end
  end

  assign held_valid_o = held_valid_q;
  assign held_epoch_o = held_q.job.meta.epoch;

  `KT_ASSERT(held_not_lost, (held_valid_q && new_valid_i) |-> held_leaves)
  `KT_ASSERT(slots_in_order, slot_valid_q[1] |-> slot_valid_q[0])

endmodule
