// Set-tap count of a 256-tap snapshot, two register stages and a final sum
module kt_capture_popcount
  import kt_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              valid_i,
  input  logic [  TAPS-1:0] taps_i,
  output logic              valid_o,
  output logic [CODE_W-1:0] count_o
);

  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = TAPS / GROUP;
  localparam int unsigned GROUP_W = $clog2(GROUP + 1);
  localparam int unsigned FAN = 4;
  localparam int unsigned PARTS = GROUPS / FAN;
  localparam int unsigned PART_W = $clog2(GROUP * FAN + 1);

  logic [GROUPS-1:0][GROUP_W-1:0] group_count;
  logic [GROUPS-1:0][GROUP_W-1:0] group_count_q;
  logic [ PARTS-1:0][ PART_W-1:0] part_count;
  logic [ PARTS-1:0][ PART_W-1:0] part_count_q;
  logic                           group_valid_q;
  logic                           part_valid_q;

  // eight taps to a 4-bit count, as pairs, then quads
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [3:0][1:0] pair;
      logic [1:0][2:0] quad;
      for (int p = 0; p < 4; p++) begin
        pair[p] = {1'b0, taps_i[g*GROUP+2*p]} + {1'b0, taps_i[g*GROUP+2*p+1]};
      end
      for (int q = 0; q < 2; q++) begin
        quad[q] = {1'b0, pair[2*q]} + {1'b0, pair[2*q+1]};
      end
      group_count[g] = {1'b0, quad[0]} + {1'b0, quad[1]};
    end
  end

  // four group counts to one part count
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      part_count[p] = '0;
      for (int i = 0; i < FAN; i++) begin
        part_count[p] = part_count[p] + PART_W'(group_count_q[p*FAN+i]);
      end
    end
  end

  // eight part counts to the code, as a balanced tree
  always_comb begin
    logic [3:0][CODE_W-1:0] pair_sum;
    logic [1:0][CODE_W-1:0] quad_sum;
    for (int p = 0; p < 4; p++) begin
      pair_sum[p] = CODE_W'(part_count_q[2*p]) + CODE_W'(part_count_q[2*p+1]);
    end
    for (int q = 0; q < 2; q++) begin
      quad_sum[q] = pair_sum[2*q] + pair_sum[2*q+1];
    end
    count_o = quad_sum[0] + quad_sum[1];
  end

  // The count registers are loaded only with a valid snapshot and are not reset,
  // because the valid bits alone say whether they hold one.
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      group_count_q <= group_count;
    end
    if (group_valid_q) begin
      part_count_q <= part_count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
      part_valid_q  <= 1'b0;
    end else begin
      group_valid_q <= valid_i;
      part_valid_q  <= group_valid_q;
    end
  end

  assign valid_o = part_valid_q;

endmodule
