// Commit bookkeeping under any register traffic: epochs, overlap, and completion of every
// commit on all of its channels at once, only after each channel's marker
module commit_atomic
  import kt_pkg::*;
(
  input logic                           clk_i,
  input logic                           access_i,
  input logic           [NUM_CH-1:0]    mask_i,
  input logic                           globals_i,
  input kt_ch_cfg_t     [NUM_CH-1:0]    shadow_cfg_i,
  input kt_ch_cfg_t     [NUM_CH-1:0]    active_cfg_i,
  input kt_global_cfg_t                 global_shadow_i,
  input logic           [FTB_W-1:0]     active_ftb_i,
  input logic           [NUM_CH-1:0]    marker_i,
  input logic           [FIN_FREE_W-1:0] fin_unreserved_i,
  input logic                           fin_reserved_retire_i,
  input logic           [CH_W-1:0]      fin_retire_channel_i,
  input logic           [NUM_CH-1:0]    seq_release_i,
  input logic           [NUM_CH-1:0]    stats_release_i
);

  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) rst_n <= 1'b1;

  logic                  ready;
  logic                  accept;
  logic [NUM_CH-1:0]     pending;
  logic [EPOCH_W-1:0]    epoch;
  kt_commit_err_e        error;
  logic [FIN_FREE_W-1:0] reserved;
  logic                  done;
  logic                  commit_valid;
  kt_commit_t            commit;

  kt_regs_commit u_commit (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .access_i          (access_i),
    .mask_i            (mask_i),
    .globals_i         (globals_i),
    .ready_o           (ready),
    .accept_o          (accept),
    .shadow_cfg_i      (shadow_cfg_i),
    .active_cfg_i      (active_cfg_i),
    .global_shadow_i   (global_shadow_i),
    .active_ftb_i      (active_ftb_i),
    .marker_i          (marker_i),
    .fin_unreserved_i     (fin_unreserved_i),
    .fin_reserved_retire_i(fin_reserved_retire_i),
    .fin_retire_channel_i (fin_retire_channel_i),
    .seq_release_i     (seq_release_i),
    .stats_release_i   (stats_release_i),
    .pending_o         (pending),
    .epoch_o           (epoch),
    .error_o           (error),
    .reserved_o        (reserved),
    .done_o            (done),
    .commit_valid_o    (commit_valid),
    .commit_o          (commit)
  );

  // the register bank's side: an APB access holds its address and data until it completes,
  // the shadows of the named channels are locked from the setup phase on, and a marker comes
  // only for a channel that still waits for one
  logic                  access_q = 1'b0;
  logic [NUM_CH-1:0]     mask_q = '0;
  logic                  globals_q = 1'b0;
  logic                  ready_q = 1'b0;
  kt_ch_cfg_t [NUM_CH-1:0] shadow_q = '0;
  logic [NUM_CH-1:0]     waiting = '0;

  always_ff @(posedge clk_i) begin
    access_q  <= access_i;
    mask_q    <= mask_i;
    globals_q <= globals_i;
    ready_q   <= ready;
    shadow_q  <= shadow_cfg_i;
  end

  always_comb begin
    if (!rst_n) assume (!access_i);
    if (access_q && !ready_q) assume (access_i && mask_i == mask_q && globals_i == globals_q);
    if (access_q && !ready_q) assume (shadow_cfg_i == shadow_q);
    assume ((marker_i & ~waiting) == '0);
  end

  // what the commits owe: each channel waits for one marker after its commit is accepted
  logic [NUM_CH-1:0][NUM_CH-1:0] group = '0;
  logic [NUM_CH-1:0]             marked = '0;
  logic [EPOCH_W-1:0]            epoch_before = '0;
  logic                          accept_q = 1'b0;
  logic [NUM_CH-1:0]             accept_mask_q = '0;
  logic                          accept_globals_q = 1'b0;

  always_ff @(posedge clk_i) begin
    accept_q         <= accept;
    accept_mask_q    <= mask_i;
    accept_globals_q <= globals_i;
    epoch_before     <= epoch;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (accept && mask_i[ch]) begin
        group[ch]  <= mask_i;
        marked[ch] <= 1'b0;
        waiting[ch] <= 1'b1;
      end else begin
        if (marker_i[ch]) begin
          marked[ch]  <= 1'b1;
          waiting[ch] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      // no commit is accepted on a channel that is still pending
      if (accept) assert ((mask_i & pending) == '0);

      // an accepted commit is handed on in the next cycle with the next epoch, and the epoch
      // moves only then
      if (accept_q) begin
        assert (commit_valid && commit.mask == accept_mask_q && commit.globals == accept_globals_q);
        assert (epoch == epoch_before + 1'b1 && commit.epoch == epoch);
      end else begin
        assert (!commit_valid && epoch == epoch_before);
      end

      // a pending channel clears only with every channel of its commit, all marked
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (accept_q && accept_mask_q[ch]) assert (pending[ch]);
        if ($past(pending[ch]) && !pending[ch] && !accept_q) begin
          for (int other = 0; other < NUM_CH; other++) begin
            if (group[ch][other]) assert (!pending[other] && (marked[other] || marker_i[other]));
          end
        end
        if (pending[ch] && marked[ch]) begin
          logic all_marked;
          all_marked = 1'b1;
          for (int other = 0; other < NUM_CH; other++) begin
            if (group[ch][other] && !marked[other]) all_marked = 1'b0;
          end
          assert (!all_marked);
        end
      end
    end
  end

endmodule
