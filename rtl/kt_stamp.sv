`include "kt_assert.svh"

// Fine lookup and timestamp assembly for the four channels. Each channel has its own assembly
// pipeline with one fixed latency. Stamps and markers leave per channel, and the time-ordered
// merge into the record stream is placed behind these outputs.
module kt_stamp
  import kt_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic      [NUM_CH-1:0]             cap_valid_i,
  input  kt_cap_t   [NUM_CH-1:0]             cap_i,
  output logic      [NUM_CH-1:0]             lookup_valid_o,
  output logic      [NUM_CH-1:0][CODE_W-1:0] lookup_code_o,
  input  kt_fine_t  [NUM_CH-1:0]             lookup_i,
  output logic      [NUM_CH-1:0]             stamp_valid_o,
  output kt_stamp_t [NUM_CH-1:0]             stamp_o,
  output logic      [NUM_CH-1:0]             marker_o
);

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_channel
    kt_stamp_ch u_channel (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cap_valid_i   (cap_valid_i[ch]),
      .cap_i         (cap_i[ch]),
      .lookup_valid_o(lookup_valid_o[ch]),
      .lookup_code_o (lookup_code_o[ch]),
      .lookup_i      (lookup_i[ch]),
      .stamp_valid_o (stamp_valid_o[ch]),
      .stamp_o       (stamp_o[ch]),
      .marker_o      (marker_o[ch])
    );
  end

  `KT_ASSERT_KNOWN(lookup_valid_known, lookup_valid_o)
  `KT_ASSERT_KNOWN(stamp_valid_known, {stamp_valid_o, marker_o})

endmodule
