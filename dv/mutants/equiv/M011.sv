// Equivalence miter for mutant M011: kt_calib_lookup against its copy with the fault
// proof engine: smtbmc yices
// proof depth: 3
module equiv_M011
  import kt_pkg::*;
(
  input logic                          clk_i,
  input logic                          rst_ni,
  input logic                          lookup_valid_i,
  input logic [            CODE_W-1:0] lookup_code_i,
  input logic                          swap_i,
  input logic [      $clog2(TAPS)-1:0] swap_top_i,
  input logic                          table_write_i,
  input logic [      $clog2(TAPS)-1:0] table_code_i,
  input logic [           TABLE_W-1:0] table_data_i,
  input logic [$clog2(2 * TAPS)-1:0]   probe
);

  typedef struct packed {
    kt_fine_t lookup;
    logic     bank;
    logic     calibrated;
  } lookup_out_t;

  lookup_out_t gold;
  lookup_out_t fault;
  logic        started = 1'b0;

// one copy of the unit, u_gold or u_fault
`define KT_LOOKUP_COPY(MODULE, OUT) \
  MODULE u_``OUT ( \
    .clk_i         (clk_i), \
    .rst_ni        (rst_ni), \
    .lookup_valid_i(lookup_valid_i), \
    .lookup_code_i (lookup_code_i), \
    .lookup_o      (OUT.lookup), \
    .swap_i        (swap_i), \
    .swap_top_i    (swap_top_i), \
    .table_write_i (table_write_i), \
    .table_code_i  (table_code_i), \
    .table_data_i  (table_data_i), \
    .bank_o        (OUT.bank), \
    .calibrated_o  (OUT.calibrated) \
  );

  `KT_LOOKUP_COPY(kt_calib_lookup, gold)
  `KT_LOOKUP_COPY(kt_calib_lookup_mutant, fault)

  // both copies start in reset, then see any input sequence
  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_ni);
  end

  // A lookup's data is compared when it comes from the probe word, which is any one word of
  // the table, the same in both copies and in every cycle, so that the proof needs to follow
  // only that word.
  logic [$clog2(2 * TAPS)-1:0] probe_q;
  logic                        table_used;
  logic                        probe_read_q = 1'b0;
  logic                        output_clean_q = 1'b1;

  assign table_used = u_gold.valid_q && u_gold.calibrated_used_q && !u_gold.above_top_q;

  always_comb begin
    if (started) assume (probe == probe_q);
  end

  always_ff @(posedge clk_i) begin
    probe_q      <= probe;
    probe_read_q <= u_gold.read && u_gold.read_addr == probe;
    if (!rst_ni) output_clean_q <= 1'b1;
    else if (u_gold.valid_q) output_clean_q <= !table_used || probe_read_q;
  end

  always_ff @(posedge clk_i) begin
    if (started) begin
      assert (gold.bank == fault.bank && gold.calibrated == fault.calibrated);
      if (output_clean_q) assert (gold.lookup == fault.lookup);
    end
  end

  // Induction also needs the probe word, the registers and the lookup in flight to match in
  // both copies, and the read data whenever it is used for the probe word. Only the fault's
  // extra reads of codes above the top make the read data differ, and those are never used.
  always_comb begin
    if (started) begin
      assert (u_gold.u_table.words[probe] == u_fault.u_table.words[probe]);
      assert (u_gold.top_q == u_fault.top_q && u_gold.valid_q == u_fault.valid_q);
      if (u_gold.valid_q) begin
        assert (u_gold.code_q == u_fault.code_q && u_gold.bank_used_q == u_fault.bank_used_q);
        assert (u_gold.calibrated_used_q == u_fault.calibrated_used_q);
        assert (u_gold.above_top_q == u_fault.above_top_q);
        if (table_used && probe_read_q) assert (u_gold.read_data == u_fault.read_data);
      end
    end
  end

endmodule

// The table RAM of each copy. Both start from the same contents, as the one RAM of a chip
// would, and then see their own copy's accesses. A read gives its word in the next cycle and
// holds it until the port's next access, as the RAM wrapper promises.
module kt_ram_2p #(
  parameter int unsigned DEPTH = 512,
  parameter int unsigned WIDTH = 16
) (
  input  logic                     clk_i,
  input  logic                     a_en_i,
  input  logic                     a_we_i,
  input  logic [$clog2(DEPTH)-1:0] a_addr_i,
  input  logic [        WIDTH-1:0] a_wdata_i,
  output logic [        WIDTH-1:0] a_rdata_o,
  input  logic                     b_en_i,
  input  logic                     b_we_i,
  input  logic [$clog2(DEPTH)-1:0] b_addr_i,
  input  logic [        WIDTH-1:0] b_wdata_i,
  output logic [        WIDTH-1:0] b_rdata_o
);

  logic [WIDTH-1:0] words[DEPTH];

  initial begin
    for (int word = 0; word < DEPTH; word++) words[word] = '0;
  end

  always_ff @(posedge clk_i) begin
    if (a_en_i && a_we_i) words[a_addr_i] <= a_wdata_i;
    if (a_en_i && !a_we_i) a_rdata_o <= words[a_addr_i];
    if (b_en_i && b_we_i) words[b_addr_i] <= b_wdata_i;
    if (b_en_i && !b_we_i) b_rdata_o <= words[b_addr_i];
  end

endmodule
