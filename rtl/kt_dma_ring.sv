`include "kt_assert.svh"

// Pointers of one ring: the issue offset of the next burst, the head that OKAY responses move,
// the outstanding bursts in response order, and the ring change that drains the old ring before
// loading the new settings. A burst is offered whenever the FIFO holds records that are not yet
// in a burst and the ring has room for them. A burst counts as outstanding from its grant, so an
// address still waiting for AWREADY holds off a ring change and is counted lost by an error stop.
module kt_dma_ring
  import kt_pkg::*;
#(
  parameter int unsigned RECORD_SHIFT = 4,
  parameter int unsigned UNCLAIMED_W  = 9
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic [ AXI_ADDR_W-1:0] base_i,
  input  logic [            4:0] size_i,
  input  logic                   enable_i,
  input  logic [           31:0] watermark_i,
  input  logic [           31:0] tail_i,
  input  logic [UNCLAIMED_W-1:0] unclaimed_i,
  output logic                   request_o,
  output logic [            3:0] records_o,
  output logic [ AXI_ADDR_W-1:0] address_o,
  input  logic                   grant_i,
  input  logic                   response_i,
  input  logic                   okay_i,
  output logic                   flush_o,
  output logic [           31:0] head_o,
  output logic [           31:0] old_head_o,
  output logic                   watermark_o,
  output logic                   error_o,
  output logic                   stop_o,
  output logic [            5:0] stop_records_o
);

  localparam int unsigned OFFSET_W = 24;
  localparam int unsigned SIZE_MIN = 12;
  localparam int unsigned SIZE_MAX = 24;
  localparam int unsigned OUTSTANDING = 4;
  localparam int unsigned BOUNDARY = 128;
  localparam int unsigned BOUNDARY_W = $clog2(BOUNDARY);
  localparam int unsigned HALF_W = OFFSET_W / 2;
  localparam int unsigned BURST_RECORDS = BOUNDARY >> RECORD_SHIFT;
  localparam int unsigned PENDING_W = $clog2(OUTSTANDING + 1);
  localparam int unsigned SLOT_W = $clog2(OUTSTANDING);
  localparam logic [4:0] SIZE_RESET = 5'd12;

  if (HALF_W > SIZE_MIN) begin : g_half_check
    $error("kt_dma_ring: the lower half of the offset must lie inside the smallest ring");
  end

  logic [ AXI_ADDR_W-1:0]      base_q;
  logic [            4:0]      size_q;
  logic                        enable_q;
  logic [   OFFSET_W-1:0]      issue_q;
  logic [   OFFSET_W-1:0]      head_q;
  logic [   OFFSET_W-1:0]      old_head_q;
  logic                        stopped_q;
  logic                        moved_q;
  logic                        error_q;
  logic                        flush_q;
  logic [  PENDING_W-1:0]      pending_q;
  logic [     SLOT_W-1:0]      slot_write_q;
  logic [     SLOT_W-1:0]      slot_read_q;
  logic [OUTSTANDING-1:0][3:0] slot_records_q;

  logic [   OFFSET_W-1:0]      mask;
  logic [   OFFSET_W-1:0]      free_bytes;
  logic [   OFFSET_W-1:0]      room;
  logic [   OFFSET_W-1:0]      room_q;
  logic [            3:0]      room_capped;
  logic                        settle_q;
  logic [            3:0]      to_boundary;
  logic [            3:0]      records;
  logic                        change;
  logic                        drained;
  logic                        load;
  logic [            5:0]      out_records;
  logic                        stop_q;
  logic [            5:0]      stop_records_q;
  logic                        failing;
  logic [   OFFSET_W-1:0]      burst_bytes;
  logic [   OFFSET_W-1:0]      next_block;
  logic [   OFFSET_W-1:0]      issue_next;
  logic [   OFFSET_W-1:0]      acked_bytes;

  // ring size, clamped to the legal range
  always_comb begin
    logic [4:0] size;
    size = size_q;
    if (size < 5'(SIZE_MIN)) begin
      size = 5'(SIZE_MIN);
    end else if (size > 5'(SIZE_MAX)) begin
      size = 5'(SIZE_MAX);
    end
    mask = OFFSET_W'((33'd1 << size) - 33'd1);
  end

  // next burst: records not yet claimed, up to the room and the next 128-byte boundary
  assign free_bytes  = (OFFSET_W'(tail_i) - issue_q - OFFSET_W'(1)) & mask;
  assign room        = free_bytes >> RECORD_SHIFT;
  assign to_boundary = 4'((BOUNDARY - 32'(issue_q[BOUNDARY_W-1:0])) >> RECORD_SHIFT);

  // The least of the three counts. A burst never takes more than BURST_RECORDS, so the room is
  // capped there and every compare is on four bits.
  assign room_capped = room_q > OFFSET_W'(BURST_RECORDS) ? 4'(BURST_RECORDS) : 4'(room_q);

  always_comb begin
    logic unclaimed_least;
    logic room_least;
    unclaimed_least = OFFSET_W'(unclaimed_i) < OFFSET_W'(to_boundary);
    room_least = unclaimed_least ? OFFSET_W'(room_capped) < OFFSET_W'(unclaimed_i)
        : room_capped < to_boundary;
    if (room_least) begin
      records = room_capped;
    end else if (unclaimed_least) begin
      records = 4'(unclaimed_i);
    end else begin
      records = to_boundary;
    end
  end

  assign change = base_i != base_q || size_i != size_q || enable_i != enable_q;
  assign drained = pending_q == '0;
  assign load = change && drained;
  // The burst is the least of three counts, and the one to the boundary is never zero, so the
  // request tests the other two directly and stays off the minimum's compares.
  // An error response stops the ring in its own cycle. stopped_q only follows a cycle later, so
  // the response itself drops the request, as the last term of the AND.
  assign failing = response_i && !okay_i;
  assign request_o = enable_q && !change && !stopped_q && !settle_q
      && pending_q < PENDING_W'(OUTSTANDING) && unclaimed_i != '0 && room_q != '0 && !failing;
  assign records_o = records;
  assign address_o = (base_q & ~AXI_ADDR_W'(mask)) | AXI_ADDR_W'(issue_q);

  assign burst_bytes = OFFSET_W'(records) << RECORD_SHIFT;

  // A burst never crosses a 128-byte boundary, so it either stays inside the block or ends on
  // the boundary. The start of the next block does not depend on the burst, which keeps the
  // 24-bit carry off the path from the burst size.
  assign next_block = {issue_q[OFFSET_W-1:BOUNDARY_W] + 1'b1, BOUNDARY_W'(0)} & mask;
  assign issue_next = records == to_boundary ? next_block
      : {issue_q[OFFSET_W-1:BOUNDARY_W], issue_q[BOUNDARY_W-1:0] + BOUNDARY_W'(burst_bytes)};
  assign acked_bytes = OFFSET_W'(slot_records_q[slot_read_q]) << RECORD_SHIFT;

  // Records of the bursts not yet answered, from the head up to the issue offset, summed from the
  // slots. The sum and the stop are registered, so LOST takes them a cycle after DMA_ERR rises and
  // neither the slot sum nor the error response sits in front of LOST's carry.
  always_comb begin
    out_records = '0;
    for (int unsigned count = 0; count < OUTSTANDING; count++) begin
      if (PENDING_W'(count) < pending_q) begin
        out_records += 6'(slot_records_q[SLOT_W'(slot_read_q+SLOT_W'(count))]);
      end
    end
  end

  assign stop_o         = stop_q;
  assign stop_records_o = stop_records_q;

  // settings, pointers and outstanding bursts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q         <= '0;
      size_q         <= SIZE_RESET;
      enable_q       <= 1'b0;
      issue_q        <= '0;
      head_q         <= '0;
      old_head_q     <= '0;
      stopped_q      <= 1'b0;
      moved_q        <= 1'b0;
      error_q        <= 1'b0;
      flush_q        <= 1'b0;
      pending_q      <= '0;
      slot_write_q   <= '0;
      slot_read_q    <= '0;
      slot_records_q <= '0;
      room_q         <= '0;
      settle_q       <= 1'b0;
      stop_q         <= 1'b0;
      stop_records_q <= '0;
    end else begin
      stop_q         <= failing && !stopped_q;
      stop_records_q <= out_records;

      room_q         <= room;
      settle_q       <= 1'b0;

      moved_q        <= 1'b0;
      error_q        <= 1'b0;
      flush_q        <= 1'b0;

      if (grant_i) begin
        issue_q                      <= issue_next;
        slot_records_q[slot_write_q] <= records;
        slot_write_q                 <= slot_write_q + SLOT_W'(1);
      end

      if (response_i) begin
        slot_read_q <= slot_read_q + SLOT_W'(1);
        if (failing) begin
          stopped_q <= 1'b1;
          error_q   <= 1'b1;
        end else if (!stopped_q) begin
          head_q  <= (head_q + acked_bytes) & mask;
          moved_q <= 1'b1;
        end
      end

      pending_q <= pending_q + PENDING_W'(grant_i) - PENDING_W'(response_i);

      // The change waits for the last response, so it never meets a grant or a response.
      if (load) begin
        base_q     <= base_i;
        size_q     <= size_i;
        enable_q   <= enable_i;
        old_head_q <= head_q;
        head_q     <= '0;
        issue_q    <= '0;
        stopped_q  <= 1'b0;
        flush_q    <= !enable_i;
        settle_q   <= 1'b1;
      end
    end
  end

  // Watermark on the head just moved, from the fill in two halves. The upper half is subtracted
  // and compared with and without the borrow of the lower one, so no carry runs through the whole
  // subtraction and then through the whole compare. The mask never clears the lower half.
  always_comb begin
    logic [HALF_W-1:0] tail_low;
    logic [HALF_W-1:0] tail_high;
    logic [HALF_W-1:0] mask_high;
    logic [HALF_W-1:0] mark_low;
    logic [HALF_W-1:0] mark_high;
    logic [  HALF_W:0] fill_low;
    logic [HALF_W-1:0] high_plain;
    logic [HALF_W-1:0] high_borrowed;
    logic              low_reaches;
    logic              reaches_plain;
    logic              reaches_borrowed;
    tail_low = tail_i[HALF_W-1:0];
    tail_high = tail_i[OFFSET_W-1:HALF_W];
    mask_high = mask[OFFSET_W-1:HALF_W];
    mark_low = watermark_i[HALF_W-1:0];
    mark_high = watermark_i[OFFSET_W-1:HALF_W];
    fill_low = {1'b0, head_q[HALF_W-1:0]} - {1'b0, tail_low};
    high_plain = (head_q[OFFSET_W-1:HALF_W] - tail_high) & mask_high;
    high_borrowed = (head_q[OFFSET_W-1:HALF_W] + ~tail_high) & mask_high;
    low_reaches = fill_low[HALF_W-1:0] >= mark_low;
    reaches_plain = high_plain > mark_high || (high_plain == mark_high && low_reaches);
    reaches_borrowed = high_borrowed > mark_high || (high_borrowed == mark_high && low_reaches);
    watermark_o      = moved_q && watermark_i[31:OFFSET_W] == '0
        && (fill_low[HALF_W] ? reaches_borrowed : reaches_plain);
  end

  logic unused_tail;

  assign unused_tail = ^tail_i[31:OFFSET_W];

  assign flush_o     = flush_q;
  assign head_o      = 32'(head_q);
  assign old_head_o  = 32'(old_head_q);
  assign error_o     = error_q;

`ifndef SYNTHESIS
  // the burst size as the plain minimum of the uncapped counts
  logic [OFFSET_W-1:0] least_ref;
  logic [OFFSET_W-1:0] fill;

  assign fill = (head_q - OFFSET_W'(tail_i)) & mask;


  always_comb begin
    least_ref = OFFSET_W'(to_boundary);
    if (OFFSET_W'(unclaimed_i) < least_ref) least_ref = OFFSET_W'(unclaimed_i);
    if (room_q < least_ref) least_ref = room_q;
  end
`endif

  `KT_ASSERT_NEVER(grant_without_request, grant_i && !request_o)

  // no burst for a stopped ring, nor in the cycle of the error response that stops it
  `KT_ASSERT_NEVER(grant_to_stopped, grant_i && (stopped_q || failing))
  // a ring stays stopped until a ring change loads new settings
  `KT_ASSERT(stopped_until_change, stopped_q && !load |=> stopped_q)
  // HEAD stays at the stop, over every burst still out
  `KT_ASSERT(head_held_when_stopped, stopped_q && !load |=> $stable(head_q))
  `KT_ASSERT(stop_counts_records,
             stop_o |-> stop_records_o != '0 && stop_records_o <= 6'(OUTSTANDING * BURST_RECORDS))

  // The room is registered. It lags the tail by a cycle, which only understates it, and a grant
  // is never followed by another one in the next cycle, so a grant never sees it lag the issue
  // offset.
  `KT_ASSERT(room_understated, grant_i |-> OFFSET_W'(records) <= room)
  `KT_ASSERT(no_grant_twice, grant_i |=> !grant_i)
  `KT_ASSERT_NEVER(response_without_burst, response_i && pending_q == '0)
  `KT_ASSERT(outstanding_bound, pending_q <= PENDING_W'(OUTSTANDING))
  `KT_ASSERT(burst_fits, request_o |-> records <= 4'(BURST_RECORDS))

  `KT_ASSERT(request_has_records, request_o |-> records != '0)
  `KT_ASSERT(watermark_exact, watermark_o == (moved_q && 32'(fill) >= watermark_i))
  `KT_ASSERT(records_least, OFFSET_W'(records) == least_ref)
  `KT_ASSERT(issue_step, grant_i |-> issue_next == ((issue_q + burst_bytes) & mask))
  // The issue offset runs ahead of the head by exactly the bursts out, so the count of a stop is
  // the records of the failed burst and of every burst granted after it.
  `KT_ASSERT(in_flight_exact,
             !stopped_q |-> ((issue_q - head_q) & mask) == OFFSET_W'(out_records) << RECORD_SHIFT)

  // a burst never runs past the ring's end or a 128-byte boundary
  `KT_ASSERT(burst_inside,
             request_o |-> 32'(issue_q[BOUNDARY_W-1:0]) + 32'(burst_bytes) <= BOUNDARY)

endmodule
