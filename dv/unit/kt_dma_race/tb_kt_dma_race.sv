// Ring writer testbench for a record that meets the end of a ring change
module tb_kt_dma_race;
  import kt_pkg::*;

  localparam bit [31:0] FIRST_BASE = 32'h1000_0000;
  localparam bit [31:0] SECOND_BASE = 32'h1100_0000;
  localparam int RECORD_BYTES = 16;

  typedef struct {
    bit [3:0]  id;
    bit [31:0] addr;
    int        beats;
    int        seen;
  } burst_t;

  `include "kt_dma_dut.svh"

  // results stay idle, and the memory takes every address and beat at once and answers OKAY
  assign result_valid = 1'b0;
  assign result       = '0;
  assign awready      = 1'b1;
  assign wready       = 1'b1;
  assign bresp        = 2'b00;

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned checks;
  int unsigned errors;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // memory, always ready, answering OKAY in the cycle after a burst's last beat
  bit     [ 7:0] memory     [bit [31:0]];
  burst_t        bursts     [$];
  bit     [ 3:0] answers    [$];
  bit     [64:0] early      [$];
  int            wm_pulses;
  int            ovf_pulses;
  int            err_pulses;

  function automatic void take_beat(bit [64:0] beat);
    bit [31:0] addr;
    addr = bursts[0].addr + 32'(8 * bursts[0].seen);
    for (int i = 0; i < 8; i++) memory[addr+32'(i)] = beat[8*i+:8];
    bursts[0].seen++;
    check(beat[64] == (bursts[0].seen == bursts[0].beats), "WLAST");
    if (bursts[0].seen == bursts[0].beats) begin
      answers.push_back(bursts[0].id);
      void'(bursts.pop_front());
    end
  endfunction

  initial
    forever begin
      @(negedge clk);
      if (rst_n) begin
        if (awvalid) begin
          bursts.push_back('{id: awid, addr: awaddr, beats: int'(awlen) + 1, seen: 0});
          check(
              awsize == 3'd3 && awburst == 2'b01 && !awlock && awcache == 4'b0010
              && awprot == 3'b000,
              "AW attributes");
        end
        while (bursts.size() != 0 && early.size() != 0) take_beat(early.pop_front());
        if (wvalid) begin
          check(wstrb == 8'hFF, "WSTRB");
          if (bursts.size() == 0) early.push_back({wlast, wdata});
          else take_beat({wlast, wdata});
        end
        if (bvalid && bready) void'(answers.pop_front());
        wm_pulses += int'(ring_wm != '0);
        ovf_pulses += int'(ring_ovf != '0);
        err_pulses += int'(dma_err);
      end
    end

  initial
    forever begin
      @(posedge clk);
      #1;
      bvalid = rst_n && answers.size() != 0;
      bid    = answers.size() != 0 ? answers[0] : '0;
    end

  function automatic bit [127:0] read_record(bit [31:0] addr);
    bit [127:0] bits;
    for (int i = 0; i < RECORD_BYTES; i++) begin
      bits[8*i+:8] = memory.exists(addr + 32'(i)) ? memory[addr+32'(i)] : 8'h00;
    end
    return bits;
  endfunction

  function automatic kt_srec_t make_record(int number);
    kt_srec_t record;
    record            = '0;
    record.time_stamp = TS_W'(64'h0123_4567_0000_0000) + TS_W'(number);
    record.count      = COUNT_W'(number * 3);
    record.channel    = CH_W'(number);
    record.epoch      = 8'(number);
    return record;
  endfunction

  task automatic send(int number);
    stream_valid = 1'b1;
    stream_rec   = make_record(number);
    @(posedge clk);
    #1;
    stream_valid = 1'b0;
  endtask

  initial begin
    int guard;
    checks                 = 0;
    errors                 = 0;
    wm_pulses              = 0;
    ovf_pulses             = 0;
    err_pulses             = 0;
    rst_n                  = 1'b0;
    stream_valid           = 1'b0;
    stream_rec             = '0;
    ring_tail              = '0;
    bvalid                 = 1'b0;
    bid                    = '0;
    global_cfg             = '0;
    global_cfg.stream_base = FIRST_BASE;
    global_cfg.stream_size = 5'd12;
    global_cfg.result_size = 5'd12;
    global_cfg.stream_wm   = 32'hFFFF_FFFF;
    global_cfg.result_wm   = 32'hFFFF_FFFF;
    global_cfg.dma_ctrl    = 2'b01;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (10) @(posedge clk);
    #1;

    // three records into the first ring
    for (int n = 1; n <= 3; n++) send(n);
    repeat (100) @(posedge clk);
    #1;
    check(ring_regs[0].head == 32'(3 * RECORD_BYTES), $sformatf(
          "HEAD 0x%0h after three records", ring_regs[0].head));
    for (int n = 1; n <= 3; n++) begin
      check(read_record(FIRST_BASE + 32'((n - 1) * RECORD_BYTES)) == 128'(make_record(n)),
            $sformatf("record %0d in the first ring", n));
    end

    // Switch the ring off, then on again at a new base in the first cycle of the closed ring,
    // with one record in that cycle and one in the next. Both arrive while DMA_CTRL enables
    // the ring, during the second change, so both belong at the start of the new ring.
    global_cfg.dma_ctrl = 2'b00;
    guard               = 0;
    while (ring_regs[0].head != 0 && guard < 1000) begin
      @(posedge clk);
      #1;
      guard++;
    end
    check(ring_regs[0].head == 0 && ring_regs[0].old_head == 32'(3 * RECORD_BYTES), $sformatf(
          "first change: HEAD 0x%0h OLD_HEAD 0x%0h", ring_regs[0].head, ring_regs[0].old_head));
    global_cfg.dma_ctrl    = 2'b01;
    global_cfg.stream_base = SECOND_BASE;
    send(4);
    send(5);
    repeat (200) @(posedge clk);
    #1;

    check(ring_regs[0].head == 32'(2 * RECORD_BYTES), $sformatf(
          "HEAD 0x%0h in the new ring, 0x%0h expected", ring_regs[0].head, 2 * RECORD_BYTES));
    check(read_record(SECOND_BASE) == 128'(make_record(4)),
          "record of the first cycle after the change is not at offset 0 of the new ring");
    check(read_record(SECOND_BASE + 32'(RECORD_BYTES)) == 128'(make_record(5)),
          "record of the second cycle after the change is not at offset 16 of the new ring");
    check(ring_regs[0].lost == 0 && ovf_pulses == 0, $sformatf(
          "LOST %0d with %0d OVF pulses", ring_regs[0].lost, ovf_pulses));
    check(err_pulses == 0 && wm_pulses == 0, "DMA_ERR or watermark pulse");
    check(ring_regs[1] == '0, "registers of the result ring, which stays off, moved");

    $display("RESULT kt_dma_race checks=%0d errors=%0d", checks, errors);
    $finish;
  end

endmodule
