`include "kt_assert.svh"

// Record FIFO of a ring in a two-port RAM, with the RAM's read data registered into a two-entry
// output buffer, so the head of the FIFO is always a register.
module kt_dma_fifo #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 128
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       flush_i,
  input  logic                       push_i,
  input  logic [          WIDTH-1:0] data_i,
  output logic [$clog2(DEPTH+1)-1:0] fill_o,
  output logic                       out_valid_o,
  output logic [          WIDTH-1:0] out_data_o,
  input  logic                       pop_i
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);

  if (DEPTH != 2 ** ADDR_W) begin : g_depth_check
    $error("kt_dma_fifo: DEPTH must be a power of two");
  end

  logic [ADDR_W-1:0]            write_q;
  logic [ADDR_W-1:0]            read_q;
  logic [FILL_W-1:0]            stored_q;
  logic [FILL_W-1:0]            fill_q;
  logic                         reading_q;
  logic [       1:0]            buffered_q;
  logic [       1:0][WIDTH-1:0] buffer_q;
  logic                         read;
  logic [FILL_W-1:0]            stored_next;
  logic [FILL_W-1:0]            fill_next;
  logic [ WIDTH-1:0]            read_data;
  logic [ WIDTH-1:0]            port_a_data;
  logic                         unused_port_a;

  // Read ahead while the buffer has room for what is already on its way. The buffer and the read
  // in flight never hold more than two entries, so a pop always makes room, and the pop (late
  // from the write channel) only enters the last gate.
  assign read = stored_q != '0 && (2'(buffered_q) + 2'(reading_q) < 2'd2 || pop_i);

  kt_ram_2p #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_ram (
    .clk_i    (clk_i),
    .a_en_i   (push_i),
    .a_we_i   (1'b1),
    .a_addr_i (flush_i ? '0 : write_q),
    .a_wdata_i(data_i),
    .a_rdata_o(port_a_data),
    .b_en_i   (read),
    .b_we_i   (1'b0),
    .b_addr_i (read_q),
    .b_wdata_i('0),
    .b_rdata_o(read_data)
  );

  assign unused_port_a = ^port_a_data;

  // Both counts step from increments and decrements of the flops alone, and the late push, read
  // and pop only pick one, because the pop comes straight from WREADY.
  always_comb begin
    stored_next = stored_q;
    if (push_i && !read) begin
      stored_next = stored_q + FILL_W'(1);
    end else if (read && !push_i) begin
      stored_next = stored_q - FILL_W'(1);
    end

    fill_next = fill_q;
    if (push_i && !pop_i) begin
      fill_next = fill_q + FILL_W'(1);
    end else if (pop_i && !push_i) begin
      fill_next = fill_q - FILL_W'(1);
    end
  end

  // pointers and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q    <= '0;
      read_q     <= '0;
      stored_q   <= '0;
      fill_q     <= '0;
      reading_q  <= 1'b0;
      buffered_q <= '0;
    end else if (flush_i) begin
      write_q    <= ADDR_W'(push_i);
      read_q     <= '0;
      stored_q   <= FILL_W'(push_i);
      fill_q     <= FILL_W'(push_i);
      reading_q  <= 1'b0;
      buffered_q <= '0;
    end else begin
      if (push_i) begin
        write_q <= write_q + ADDR_W'(1);
      end
      if (read) begin
        read_q <= read_q + ADDR_W'(1);
      end
      stored_q   <= stored_next;
      fill_q     <= fill_next;
      reading_q  <= read;
      buffered_q <= buffered_q + 2'(reading_q) - 2'(pop_i);
    end
  end

  // output buffer, entry 0 is the head
  always_ff @(posedge clk_i) begin
    if (pop_i) begin
      buffer_q[0] <= buffer_q[1];
    end
    if (reading_q) begin
      if (buffered_q == 2'd0 || (buffered_q == 2'd1 && pop_i)) begin
        buffer_q[0] <= read_data;
      end else begin
        buffer_q[1] <= read_data;
      end
    end
  end

  assign fill_o      = fill_q;
  assign out_valid_o = buffered_q != 2'd0;
  assign out_data_o  = buffer_q[0];

  `KT_ASSERT_NEVER(push_when_full, push_i && fill_q == FILL_W'(DEPTH) && !flush_i)
  `KT_ASSERT_NEVER(pop_when_empty, pop_i && buffered_q == 2'd0)
  `KT_ASSERT(buffer_bound, buffered_q <= 2'd2)
  `KT_ASSERT(read_ahead_bound, 3'(buffered_q) + 3'(reading_q) <= 3'd2)
  `KT_ASSERT(fill_adds_up, 32'(fill_q) == 32'(stored_q) + 32'(reading_q) + 32'(buffered_q))

endmodule
