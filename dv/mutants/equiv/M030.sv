// Equivalence miter for mutant M030: kt_dma_ring against its copy with the fault
module equiv_M030
  import kt_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic [AXI_ADDR_W-1:0] base_i,
  input logic [           4:0] size_i,
  input logic                  enable_i,
  input logic [          31:0] watermark_i,
  input logic [          31:0] tail_i,
  input logic [           8:0] unclaimed_i,
  input logic [           1:0] grant_i,
  input logic [           1:0] response_i,
  input logic                  okay_i
);

  typedef struct packed {
    logic                  request;
    logic [3:0]            records;
    logic [AXI_ADDR_W-1:0] address;
    logic                  flush;
    logic [31:0]           head;
    logic [31:0]           old_head;
    logic                  watermark;
    logic                  error;
    logic                  stop;
    logic [5:0]            stop_records;
  } ring_out_t;

  ring_out_t gold[2];
  ring_out_t fault[2];
  logic      started = 1'b0;

// one copy of the unit, u_gold or u_fault
`define KT_RING_COPY(MODULE, OUT) \
  MODULE #( \
    .RECORD_SHIFT(SHIFT), \
    .UNCLAIMED_W (9) \
  ) u_``OUT ( \
    .clk_i      (clk_i), \
    .rst_ni     (rst_ni), \
    .base_i     (base_i), \
    .size_i     (size_i), \
    .enable_i   (enable_i), \
    .watermark_i(watermark_i), \
    .tail_i     (tail_i), \
    .unclaimed_i(unclaimed_i), \
    .request_o  (OUT[ring].request), \
    .records_o  (OUT[ring].records), \
    .address_o  (OUT[ring].address), \
    .grant_i    (grant_i[ring]), \
    .response_i (response_i[ring]), \
    .okay_i     (okay_i), \
    .flush_o    (OUT[ring].flush), \
    .head_o     (OUT[ring].head), \
    .old_head_o (OUT[ring].old_head), \
    .watermark_o(OUT[ring].watermark), \
    .error_o    (OUT[ring].error), \
    .stop_o     (OUT[ring].stop), \
    .stop_records_o(OUT[ring].stop_records) \
  );

  // both record sizes of kt_dma: 16-byte stream records and 64-byte results
  for (genvar ring = 0; ring < 2; ring++) begin : g_ring
    localparam int unsigned SHIFT = ring == 0 ? 4 : 6;

    `KT_RING_COPY(kt_dma_ring, gold)
    `KT_RING_COPY(kt_dma_ring_mutant, fault)
  end

  // both copies start in reset, then see any input sequence
  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_ni);
  end

  // Grants and responses are left free, not tied to requests, so the proof holds for any
  // driver and not only for kt_dma.
  always_ff @(posedge clk_i) begin
    if (started) begin
      assert (gold[0] == fault[0]);
      assert (gold[1] == fault[1]);
    end
  end

endmodule
