`include "kt_assert.svh"

// Four-entry tag queue of one capture channel; it also tells whether the entry behind
// the head is a stop token
module kt_capture_tag_queue
  import kt_pkg::*;
(
  input  logic    clk_i,
  input  logic    rst_ni,
  input  logic    push_i,
  input  kt_tag_t tag_i,
  input  logic    pop_i,
  output logic    head_valid_o,
  output kt_tag_t head_o,
  output logic    next_valid_o,
  output logic    next_stop_o
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam logic [FILL_W-1:0] FILL_FULL = FILL_W'(DEPTH);

  kt_tag_t              entry_q     [DEPTH];
  logic    [ PTR_W-1:0] read_ptr_q;
  logic    [ PTR_W-1:0] write_ptr_q;
  logic    [FILL_W-1:0] fill_q;

  logic                 push;
  logic                 pop;
  logic    [ PTR_W-1:0] next_ptr;

  // a pop of an empty queue or a push into a full one is refused, and asserted below
  assign pop  = pop_i && (fill_q != '0);
  assign push = push_i && ((fill_q != FILL_FULL) || pop);

  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[write_ptr_q] <= tag_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      fill_q      <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        fill_q <= fill_q + 1'b1;
      end else if (pop && !push) begin
        fill_q <= fill_q - 1'b1;
      end
    end
  end

  assign next_ptr     = read_ptr_q + 1'b1;
  assign head_valid_o = fill_q != '0;
  assign head_o       = entry_q[read_ptr_q];
  assign next_valid_o = fill_q > FILL_W'(1);
  assign next_stop_o  = entry_q[next_ptr].kind == TAG_SWITCH && entry_q[next_ptr].stop;

  // queue bounds
  `KT_ASSERT(no_overflow, push_i && !pop_i |-> fill_q != FILL_FULL)
  `KT_ASSERT(no_underflow, pop_i |-> fill_q != '0)

endmodule
