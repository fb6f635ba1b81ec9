`include "kt_assert.svh"

// AXI4 write master of the stream ring and the result ring. Records enter each ring's FIFO, the
// ring pointers offer bursts of the records that are not yet in one, and the two rings take turns
// at the address channel. Write data follows the order of the addresses, one beat per cycle, and
// each ring's responses come back in order on its own ID to move its head.
module kt_dma
  import kt_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  kt_global_cfg_t             global_cfg_i,
  input  logic                       stream_valid_i,
  input  kt_srec_t                   stream_rec_i,
  input  logic                       result_valid_i,
  input  kt_result_t                 result_i,
  input  logic           [1:0][31:0] ring_tail_i,
  output kt_ring_regs_t  [1:0]       ring_regs_o,
  output logic           [1:0]       ring_wm_o,
  output logic           [1:0]       ring_ovf_o,
  output logic                       dma_err_o,

  // AXI4 write master
  output logic                    awvalid_o,
  input  logic                    awready_i,
  output logic [    AXI_ID_W-1:0] awid_o,
  output logic [  AXI_ADDR_W-1:0] awaddr_o,
  output logic [             7:0] awlen_o,
  output logic [             2:0] awsize_o,
  output logic [             1:0] awburst_o,
  output logic                    awlock_o,
  output logic [             3:0] awcache_o,
  output logic [             2:0] awprot_o,
  output logic                    wvalid_o,
  input  logic                    wready_i,
  output logic [  AXI_DATA_W-1:0] wdata_o,
  output logic [AXI_DATA_W/8-1:0] wstrb_o,
  output logic                    wlast_o,
  input  logic                    bvalid_i,
  output logic                    bready_o,
  input  logic [    AXI_ID_W-1:0] bid_i,
  input  logic [             1:0] bresp_i
);

  localparam int unsigned RINGS = 2;
  localparam int unsigned STREAM_DEPTH = 256;
  localparam int unsigned RESULT_STAGE = 8;
  localparam int unsigned RESULT_DEPTH = 256;
  localparam int unsigned ENTRY_W = 128;
  localparam int unsigned STREAM_W = $bits(kt_srec_t);
  localparam int unsigned FIFO_COUNT_W = $clog2(STREAM_DEPTH + 1);
  localparam int unsigned BEAT_W = AXI_DATA_W;
  localparam int unsigned RESULT_BEATS = RESULT_W / BEAT_W;
  localparam int unsigned STREAM_BEATS = STREAM_W / BEAT_W;
  localparam int unsigned COMMANDS = 8;
  localparam int unsigned COMMAND_W = $clog2(COMMANDS);
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef struct packed {
    kt_ring_e   ring;
    logic [3:0] records;
  } command_t;

  // per ring
  logic     [                 RINGS-1:0]                   intake_push;
  logic     [                 RINGS-1:0]                   flush;
  logic     [          FIFO_COUNT_W-1:0]                   stream_fill;
  logic     [                 RINGS-1:0][FIFO_COUNT_W-1:0] unclaimed_q;
  logic     [                 RINGS-1:0]                   out_valid;
  logic     [                 RINGS-1:0]                   out_pop;
  logic     [                 RINGS-1:0]                   complete;
  logic     [                 RINGS-1:0]                   request;
  logic     [                 RINGS-1:0][             3:0] records;
  logic     [                 RINGS-1:0][  AXI_ADDR_W-1:0] address;
  logic     [                 RINGS-1:0]                   grant;
  logic     [                 RINGS-1:0]                   response;
  logic     [                 RINGS-1:0]                   ring_error;
  logic     [                 RINGS-1:0]                   ring_stop;
  logic     [                 RINGS-1:0][             5:0] stop_records;
  logic     [                 RINGS-1:0][            31:0] lost_total;
  logic     [                 RINGS-1:0][            31:0] head;
  logic     [                 RINGS-1:0][            31:0] old_head;
  logic     [                 RINGS-1:0]                   enable;
  logic     [                 RINGS-1:0][  AXI_ADDR_W-1:0] base;
  logic     [                 RINGS-1:0][             4:0] size;
  logic     [                 RINGS-1:0][            31:0] watermark;

  logic     [              STREAM_W-1:0]                   stream_push_data;
  logic     [              RESULT_W-1:0]                   result_push_data;
  logic     [$clog2(RESULT_STAGE+1)-1:0]                   stage_fill;
  logic     [          FIFO_COUNT_W-1:0]                   result_fill;
  logic                                                    part_push;
  logic     [               ENTRY_W-1:0]                   part;
  logic                                                    result_done;
  logic     [              STREAM_W-1:0]                   stream_head;
  logic     [               ENTRY_W-1:0]                   result_head;

  // address channel and arbitration
  logic                                                    address_free;
  logic                                                    turn_q;
  kt_ring_e                                                winner;
  logic                                                    awvalid_q;
  logic     [              AXI_ID_W-1:0]                   awid_q;
  logic     [            AXI_ADDR_W-1:0]                   awaddr_q;
  logic     [                       7:0]                   awlen_q;

  // data channel
  command_t [              COMMANDS-1:0]                   command_q;
  logic     [             COMMAND_W-1:0]                   command_write_q;
  logic     [             COMMAND_W-1:0]                   command_read_q;
  logic     [               COMMAND_W:0]                   commands_q;
  command_t                                                command;
  logic     [                       3:0]                   record_index_q;
  logic     [                       2:0]                   beat_index_q;
  logic                                                    beat_ready;
  logic                                                    load_beat;
  logic                                                    last_beat_of_record;
  logic                                                    last_beat_of_entry;
  logic                                                    last_record;
  logic     [                BEAT_W-1:0]                   beat;
  logic                                                    wvalid_q;
  logic     [                BEAT_W-1:0]                   wdata_q;
  logic                                                    wlast_q;
  logic                                                    skid_valid_q;
  logic     [                BEAT_W-1:0]                   skid_data_q;
  logic                                                    skid_last_q;
  logic                                                    w_free;
  logic                                                    bready_q;

  logic                                                    unused_cfg;

  assign unused_cfg = ^{global_cfg_i.ftb, global_cfg_i.cal_ctrl, global_cfg_i.cal_interval,
                        global_cfg_i.cal_timeout, global_cfg_i.cal_maxbin};

  assign enable = global_cfg_i.dma_ctrl;
  assign base = {global_cfg_i.result_base, global_cfg_i.stream_base};
  assign size = {global_cfg_i.result_size, global_cfg_i.stream_size};
  assign watermark = {global_cfg_i.result_wm, global_cfg_i.stream_wm};

  // FIFO inputs
  kt_dma_intake #(
    .WIDTH      (STREAM_W),
    .DEPTH      (STREAM_DEPTH),
    .RESULT_RING(1'b0)
  ) u_stream_intake (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .flush_i       (flush[RING_STREAM]),
    .enable_i      (enable[RING_STREAM]),
    .stop_i        (ring_stop[RING_STREAM]),
    .stop_records_i(stop_records[RING_STREAM]),
    .valid_i       (stream_valid_i),
    .record_i      (stream_rec_i),
    .fill_i        (stream_fill),
    .push_o        (intake_push[RING_STREAM]),
    .data_o        (stream_push_data),
    .lost_o        (ring_ovf_o[RING_STREAM]),
    .lost_total_o  (lost_total[RING_STREAM])
  );

  kt_dma_intake #(
    .WIDTH      (RESULT_W),
    .DEPTH      (RESULT_STAGE),
    .RESULT_RING(1'b1)
  ) u_result_intake (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .flush_i       (flush[RING_RESULT]),
    .enable_i      (enable[RING_RESULT]),
    .stop_i        (ring_stop[RING_RESULT]),
    .stop_records_i(stop_records[RING_RESULT]),
    .valid_i       (result_valid_i),
    .record_i      (result_i),
    .fill_i        (stage_fill),
    .push_o        (intake_push[RING_RESULT]),
    .data_o        (result_push_data),
    .lost_o        (ring_ovf_o[RING_RESULT]),
    .lost_total_o  (lost_total[RING_RESULT])
  );

  // FIFOs
  kt_dma_fifo #(
    .DEPTH(STREAM_DEPTH),
    .WIDTH(STREAM_W)
  ) u_stream_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush[RING_STREAM]),
    .push_i     (intake_push[RING_STREAM]),
    .data_i     (stream_push_data),
    .fill_o     (stream_fill),
    .out_valid_o(out_valid[RING_STREAM]),
    .out_data_o (stream_head),
    .pop_i      (out_pop[RING_STREAM])
  );

  kt_dma_pack #(
    .STAGE     (RESULT_STAGE),
    .WIDTH     (RESULT_W),
    .PART_W    (ENTRY_W),
    .FIFO_DEPTH(RESULT_DEPTH)
  ) u_result_pack (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (flush[RING_RESULT]),
    .push_i       (intake_push[RING_RESULT]),
    .data_i       (result_push_data),
    .fill_o       (stage_fill),
    .fifo_fill_i  (result_fill),
    .part_push_o  (part_push),
    .part_o       (part),
    .record_done_o(result_done)
  );

  kt_dma_fifo #(
    .DEPTH(RESULT_DEPTH),
    .WIDTH(ENTRY_W)
  ) u_result_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush[RING_RESULT]),
    .push_i     (part_push),
    .data_i     (part),
    .fill_o     (result_fill),
    .out_valid_o(out_valid[RING_RESULT]),
    .out_data_o (result_head),
    .pop_i      (out_pop[RING_RESULT])
  );

  // records in the FIFO that no burst has claimed yet
  assign complete = {result_done, intake_push[RING_STREAM]};

  // Both sums are formed before the grant is known, and the grant, which comes from the ring's
  // settings through the arbiter, only picks one.
  logic [RINGS-1:0][FIFO_COUNT_W-1:0] unclaimed_kept;
  logic [RINGS-1:0][FIFO_COUNT_W-1:0] unclaimed_claimed;

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      unclaimed_kept[ring]    = unclaimed_q[ring] + FIFO_COUNT_W'(complete[ring]);
      unclaimed_claimed[ring] = unclaimed_kept[ring] - FIFO_COUNT_W'(records[ring]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unclaimed_q <= '0;
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        if (flush[ring]) begin
          unclaimed_q[ring] <= FIFO_COUNT_W'(complete[ring]);
        end else if (grant[ring]) begin
          unclaimed_q[ring] <= unclaimed_claimed[ring];
        end else begin
          unclaimed_q[ring] <= unclaimed_kept[ring];
        end
      end
    end
  end

  // ring pointers
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    kt_dma_ring #(
      .RECORD_SHIFT(ring == RING_STREAM ? 4 : 6),
      .UNCLAIMED_W (FIFO_COUNT_W)
    ) u_ring (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .base_i        (base[ring]),
      .size_i        (size[ring]),
      .enable_i      (enable[ring]),
      .watermark_i   (watermark[ring]),
      .tail_i        (ring_tail_i[ring]),
      .unclaimed_i   (unclaimed_q[ring]),
      .request_o     (request[ring]),
      .records_o     (records[ring]),
      .address_o     (address[ring]),
      .grant_i       (grant[ring]),
      .response_i    (response[ring]),
      .okay_i        (bresp_i == RESP_OKAY),
      .flush_o       (flush[ring]),
      .head_o        (head[ring]),
      .old_head_o    (old_head[ring]),
      .watermark_o   (ring_wm_o[ring]),
      .error_o       (ring_error[ring]),
      .stop_o        (ring_stop[ring]),
      .stop_records_o(stop_records[ring])
    );

    assign ring_regs_o[ring] = '{
            old_head: old_head[ring],
            lost: lost_total[ring],
            head: head[ring]
        };
    assign response[ring] = bvalid_i && bready_q && bid_i == AXI_ID_W'(ring);
  end

  assign dma_err_o = |ring_error;

  // The rings take turns when both have a burst. A burst needs the address register and a free
  // command slot.
  assign address_free = !awvalid_q && commands_q < (COMMAND_W + 1)'(COMMANDS);
  assign winner = (request[RING_RESULT] && (!request[RING_STREAM] || turn_q)) ? RING_RESULT
      : RING_STREAM;

  always_comb begin
    grant = '0;
    if (address_free && |request) begin
      grant[winner] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_q <= 1'b0;
      awid_q    <= '0;
      awaddr_q  <= '0;
      awlen_q   <= '0;
      turn_q    <= 1'b0;
    end else begin
      if (|grant) begin
        awvalid_q <= 1'b1;
        awid_q <= AXI_ID_W'(winner);
        awaddr_q <= address[winner];
        awlen_q   <= (winner == RING_STREAM) ? 8'(records[winner]) * 8'(STREAM_BEATS) - 8'd1
            : 8'(records[winner]) * 8'(RESULT_BEATS) - 8'd1;
        turn_q <= winner == RING_STREAM;
      end else if (awready_i) begin
        awvalid_q <= 1'b0;
      end
    end
  end

  // commands for the data channel, in address order
  assign command = command_q[command_read_q];

  always_ff @(posedge clk_i) begin
    if (|grant) begin
      command_q[command_write_q] <= '{ring: winner, records: records[winner]};
    end
  end

  // beats of the command at the head, from the head record of its FIFO
  assign beat_ready = commands_q != '0 && out_valid[command.ring];
  // A beat is loaded whenever the skid register is empty, so the FIFO pops and the beat counters
  // never wait on WREADY, which arrives late in the cycle. WREADY only moves the W register and
  // the skid register behind it.
  assign load_beat = beat_ready && !skid_valid_q;
  assign w_free = !wvalid_q || wready_i;
  assign last_beat_of_record = (command.ring == RING_STREAM)
      ? beat_index_q == 3'(STREAM_BEATS - 1) : beat_index_q == 3'(RESULT_BEATS - 1);
  assign last_beat_of_entry = beat_index_q[0];
  assign last_record = record_index_q == command.records - 4'd1;

  always_comb begin
    beat = result_head[beat_index_q[0]*BEAT_W+:BEAT_W];
    if (command.ring == RING_STREAM) begin
      beat = stream_head[beat_index_q[0]*BEAT_W+:BEAT_W];
    end
  end

  always_comb begin
    out_pop = '0;
    if (load_beat && last_beat_of_entry) begin
      out_pop[command.ring] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_write_q <= '0;
      command_read_q  <= '0;
      commands_q      <= '0;
      record_index_q  <= '0;
      beat_index_q    <= '0;
      wvalid_q        <= 1'b0;
      wlast_q         <= 1'b0;
      skid_valid_q    <= 1'b0;
      skid_last_q     <= 1'b0;
      bready_q        <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      if (|grant) begin
        command_write_q <= command_write_q + COMMAND_W'(1);
      end
      commands_q <= commands_q + (COMMAND_W + 1)'(|grant)
          - (COMMAND_W + 1)'(load_beat && last_beat_of_record && last_record);

      // W register and skid register
      if (w_free) begin
        if (skid_valid_q) begin
          wvalid_q     <= 1'b1;
          wlast_q      <= skid_last_q;
          skid_valid_q <= 1'b0;
        end else begin
          wvalid_q <= load_beat;
          if (load_beat) begin
            wlast_q <= last_beat_of_record && last_record;
          end
        end
      end else if (load_beat) begin
        skid_valid_q <= 1'b1;
        skid_last_q  <= last_beat_of_record && last_record;
      end

      if (load_beat) begin
        if (!last_beat_of_record) begin
          beat_index_q <= beat_index_q + 3'd1;
        end else begin
          beat_index_q <= '0;
          if (last_record) begin
            record_index_q <= '0;
            command_read_q <= command_read_q + COMMAND_W'(1);
          end else begin
            record_index_q <= record_index_q + 4'd1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_free) begin
      if (skid_valid_q) begin
        wdata_q <= skid_data_q;
      end else if (load_beat) begin
        wdata_q <= beat;
      end
    end else if (load_beat) begin
      skid_data_q <= beat;
    end
  end

  // AXI outputs. The valids and BREADY are also gated with the reset, so they stay low in reset
  // even before its first edge has cleared the flops.
  assign awvalid_o = rst_ni && awvalid_q;
  assign awid_o    = awid_q;
  assign awaddr_o  = awaddr_q;
  assign awlen_o   = awlen_q;
  assign awsize_o  = 3'd3;
  assign awburst_o = 2'b01;
  assign awlock_o  = 1'b0;
  assign awcache_o = 4'b0010;
  assign awprot_o  = 3'b000;
  assign wvalid_o  = rst_ni && wvalid_q;
  assign wdata_o   = wdata_q;
  assign wstrb_o   = '1;
  assign wlast_o   = wlast_q;
  assign bready_o  = rst_ni && bready_q;

  // handshakes: valid held until ready, payload stable meanwhile
  `KT_ASSERT(aw_held, awvalid_o && !awready_i |=> awvalid_o)
  `KT_ASSERT(aw_stable, awvalid_o && !awready_i |=> $stable({awid_o, awaddr_o, awlen_o}))
  `KT_ASSERT(w_held, wvalid_o && !wready_i |=> wvalid_o)
  `KT_ASSERT(w_stable, wvalid_o && !wready_i |=> $stable({wdata_o, wlast_o}))
  `KT_ASSERT(skid_behind_w, skid_valid_q |-> wvalid_q)
  `KT_ASSERT_NEVER(load_into_full_skid, load_beat && skid_valid_q)

  // bursts: 16 beats at most, never across 4 KB
  `KT_ASSERT(burst_length, awvalid_o |-> awlen_o <= 8'd15)
  `KT_ASSERT(no_4k_crossing,
             awvalid_o |-> 32'(awaddr_o[11:0]) + (32'(awlen_o) + 32'd1) * 32'd8 <= 32'd4096)

  // responses only on the rings' IDs, for bursts that are outstanding
  `KT_ASSERT_NEVER(unknown_response_id, bvalid_i && bready_o && bid_i >= AXI_ID_W'(RINGS))

  `KT_ASSERT_NEVER(command_overflow, |grant && commands_q == (COMMAND_W + 1)'(COMMANDS))
  `KT_ASSERT_KNOWN(axi_valid_known, {awvalid_o, wvalid_o, bready_o})

  // A presented address is already one of its ring's outstanding bursts, so the ring's settings
  // never load under it and an error stop counts its records.
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring_checks
    `KT_ASSERT(presented_outstanding,
               awvalid_q && awid_q == AXI_ID_W'(ring) |-> g_ring[ring].u_ring.pending_q != '0)
    `KT_ASSERT_NEVER(load_under_address,
                     awvalid_q && awid_q == AXI_ID_W'(ring) && g_ring[ring].u_ring.load)
  end

endmodule
