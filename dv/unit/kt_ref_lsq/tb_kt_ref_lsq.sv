// The reference model's regression results against exact rationals
module tb_kt_ref_lsq;
  import kt_ref_pkg::kt_ref_model;
  import kt_ref_pkg::kt_ref_lsq;
  import kt_ref_pkg::lsq_result_t;
  import kt_ref_pkg::stamp_t;
  import kt_ref_pkg::words_t;
  import kt_ref_pkg::ch_regs_t;

  int unsigned checks;
  int unsigned errors;
  kt_ref_model model;

  function automatic void add_stamp(ref stamp_t stamps[$], input bit [47:0] count, input bit [63:0] ts);
    stamp_t stamp;
    stamp.count = count;
    stamp.ts = ts;
    stamps.push_back(stamp);
  endfunction

  // the sums on their own, then the whole result record of a mode 1 gate
  function automatic void check_gate(int index, stamp_t stamps[$], bit [31:0] ftb, bit [63:0] nominal,
                                     bit [63:0] value0, bit [63:0] value1, bit [63:0] deviation, bit [63:0] residual,
                                     bit saturated);
    kt_ref_lsq sums = new();
    lsq_result_t seen;
    ch_regs_t regs;
    words_t words;
    bit [47:0] delta_count;

    sums.open(stamps[0].count, stamps[0].ts);
    for (int i = 1; i < stamps.size(); i++) sums.add(stamps[i].count, stamps[i].ts);
    seen = sums.result(ftb, nominal);
    checks++;
    if (seen.value0 !== value0 || seen.value1 !== value1 || seen.deviation !== deviation ||
        seen.residual !== residual || seen.saturated !== saturated || seen.degenerate) begin
      errors++;
      $error("gate %0d: value0 %h value1 %h deviation %h residual %h saturated %0d, expected %h %h %h %h %0d",
             index, seen.value0, seen.value1, seen.deviation, seen.residual, seen.saturated, value0, value1,
             deviation, residual, saturated);
    end

    regs = '{default: '0};
    regs[0] = 32'h3;
    {regs[6], regs[5]} = nominal;
    model.gate_words(1, regs, 32'd7, ftb, stamps, 16'h0, words);
    delta_count = stamps[$].count - stamps[0].count;
    checks++;
    if (words[0] !== {6'd0, saturated, 9'd0, 5'd0, 3'd1, 2'd0, 2'd1, 4'h1} || words[1] !== 32'd7 ||
        words[3] !== stamps.size() || {words[5], words[4]} !== value0 || {words[7], words[6]} !== value1 ||
        {words[9], words[8]} !== deviation || {words[11], words[10]} !== 64'(delta_count) ||
        {words[13], words[12]} !== residual || {words[15], words[14]} !== stamps[0].ts) begin
      errors++;
      $error("gate %0d: result words %p", index, words);
    end
  endfunction

  `include "vectors.svh"

  initial begin
    checks = 0;
    errors = 0;
    model = new(4, 0, 0, 960_000_000);
    run_vectors();
    $display("RESULT kt_ref_lsq checks=%0d errors=%0d", checks, errors);
    $finish;
  end
endmodule
