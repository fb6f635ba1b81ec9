`include "kt_assert.svh"

// Input stage of the result FIFO. A result arrives whole in one cycle, and the FIFO takes a
// quarter of it per cycle, so a few results wait here in flops. A result is only started into
// the FIFO when all its quarters fit, so it never sits there half written.
module kt_dma_pack #(
  parameter int unsigned STAGE      = 4,
  parameter int unsigned WIDTH      = 512,
  parameter int unsigned PART_W     = 128,
  parameter int unsigned FIFO_DEPTH = 256
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            flush_i,
  input  logic                            push_i,
  input  logic [               WIDTH-1:0] data_i,
  output logic [     $clog2(STAGE+1)-1:0] fill_o,
  input  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_fill_i,
  output logic                            part_push_o,
  output logic [              PART_W-1:0] part_o,
  output logic                            record_done_o
);

  localparam int unsigned PARTS = WIDTH / PART_W;
  localparam int unsigned PART_INDEX_W = $clog2(PARTS);
  localparam int unsigned SLOT_W = $clog2(STAGE);
  localparam int unsigned FILL_W = $clog2(STAGE + 1);
  localparam int unsigned FIFO_FILL_W = $clog2(FIFO_DEPTH + 1);

  logic [       STAGE-1:0][WIDTH-1:0] stage_q;
  logic [      SLOT_W-1:0]            write_q;
  logic [      SLOT_W-1:0]            read_q;
  logic [      FILL_W-1:0]            fill_q;
  logic [PART_INDEX_W-1:0]            part_q;
  logic                               fits;
  logic                               move;
  logic                               last_part;
  logic [       WIDTH-1:0]            head;

  assign fits      = fifo_fill_i <= FIFO_FILL_W'(FIFO_DEPTH - PARTS);
  assign move      = fill_q != '0 && (part_q != '0 || fits);
  assign last_part = part_q == PART_INDEX_W'(PARTS - 1);
  assign head      = stage_q[read_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
      fill_q  <= '0;
      part_q  <= '0;
    end else if (flush_i) begin
      write_q <= '0;
      read_q  <= '0;
      fill_q  <= '0;
      part_q  <= '0;
    end else begin
      if (push_i) begin
        write_q <= write_q + SLOT_W'(1);
      end
      if (move) begin
        part_q <= part_q + PART_INDEX_W'(1);
        if (last_part) begin
          read_q <= read_q + SLOT_W'(1);
        end
      end
      fill_q <= fill_q + FILL_W'(push_i) - FILL_W'(move && last_part);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      stage_q[write_q] <= data_i;
    end
  end

  assign fill_o        = fill_q;
  assign part_push_o   = move;
  assign part_o        = head[part_q*PART_W+:PART_W];
  assign record_done_o = move && last_part;

  if (STAGE != 2 ** SLOT_W || PARTS != 2 ** PART_INDEX_W) begin : g_size_check
    $error("kt_dma_pack: STAGE and WIDTH / PART_W must be powers of two");
  end

  `KT_ASSERT_NEVER(stage_overflow, push_i && fill_q == FILL_W'(STAGE) && !flush_i)

  // a record once started goes in whole, one quarter per cycle
  `KT_ASSERT(record_unbroken, part_q != '0 |-> move)

endmodule
