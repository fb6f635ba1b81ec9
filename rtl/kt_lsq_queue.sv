`include "kt_assert.svh"

// Queue of one channel in flops: regression samples, statistics results and sequencer jobs
module kt_lsq_queue #(
  parameter int unsigned DEPTH = 4,
  parameter int unsigned WIDTH = 8
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             push_i,
  input  logic [WIDTH-1:0] entry_i,
  input  logic             pop_i,
  output logic             valid_o,
  output logic [WIDTH-1:0] entry_o
);

  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(DEPTH - 1);

  logic [  WIDTH-1:0] entries_q[DEPTH];
  logic [INDEX_W-1:0] write_q;
  logic [INDEX_W-1:0] read_q;
  logic [ FILL_W-1:0] fill_q;

  assign valid_o = fill_q != '0;
  assign entry_o = entries_q[read_q];

  // pointers and fill level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
      fill_q  <= '0;
    end else begin
      if (push_i) begin
        write_q <= (write_q == LAST_INDEX) ? '0 : write_q + 1'b1;
      end
      if (pop_i) begin
        read_q <= (read_q == LAST_INDEX) ? '0 : read_q + 1'b1;
      end
      if (push_i && !pop_i) begin
        fill_q <= fill_q + 1'b1;
      end else if (pop_i && !push_i) begin
        fill_q <= fill_q - 1'b1;
      end
    end
  end

  // storage
  // Data registers are reset too, so that bits that only ever load constants, and copies that
  // synthesis merges, start alike in the design and its netlist.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '{default: '0};
    end else begin
      if (push_i) begin
        entries_q[write_q] <= entry_i;
      end
    end
  end

  `KT_ASSERT(no_overflow, push_i |-> (fill_q != FILL_W'(DEPTH) || pop_i))
  `KT_ASSERT(no_underflow, pop_i |-> valid_o)

endmodule
