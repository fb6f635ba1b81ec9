// Checks and directed tests of the kt_regs unit testbench
package kt_regs_bench_pkg;
  import kt_pkg::*;
  import kt_regs_tb_pkg::*;

  class kt_regs_bench;
    localparam longint CYCLE_LIMIT = 400_000;
    localparam int RANDOM_REQUESTS = 6000;
    localparam int MESSAGE_LIMIT = 30;

    virtual kt_regs_tb_if vif;
    kt_regs_model model;
    kt_regs_env env;
    kt_regs_driver driver;
    kt_regs_generator generator;
    longint cycle;
    longint released_cycle;
    int checks;
    int errors;
    int messages;

    function new(virtual kt_regs_tb_if vif);
      this.vif = vif;
      model = new();
      env = new();
      driver = new();
      generator = new(model);
      env.coarse = 48'h0000_7FFF_FF00;
    endfunction

    function void fail(string what);
      errors++;
      if (messages < MESSAGE_LIMIT) begin
        $error("cycle %0d: %s", cycle, what);
      end
      messages++;
    endfunction

    function void check(bit condition, string what);
      checks++;
      if (!condition) fail(what);
    endfunction

    // settings as the block shows them, in the model's terms
    function settings_t from_cfg(kt_ch_cfg_t cfg);
      settings_t settings;
      settings.enable = cfg.enable;
      settings.mode = cfg.mode;
      settings.fall = cfg.fall_edge;
      settings.stream = cfg.stream;
      settings.arm_partner = cfg.arm_source == ARM_PARTNER;
      settings.partner = cfg.partner;
      settings.sample = cfg.sample;
      settings.gate = cfg.gate;
      settings.holdoff = cfg.holdoff;
      settings.timeout = cfg.timeout;
      settings.nominal = cfg.nominal;
      settings.block = cfg.block;
      settings.ftb = cfg.ftb;
      return settings;
    endfunction

    function globals_t from_global(kt_global_cfg_t cfg);
      globals_t globals;
      globals.ftb = cfg.ftb;
      globals.cal_ctrl = cfg.cal_ctrl;
      globals.cal_interval = cfg.cal_interval;
      globals.cal_timeout = cfg.cal_timeout;
      globals.cal_maxbin = cfg.cal_maxbin;
      globals.stream_base = cfg.stream_base;
      globals.stream_size = cfg.stream_size;
      globals.stream_wm = cfg.stream_wm;
      globals.result_base = cfg.result_base;
      globals.result_size = cfg.result_size;
      globals.result_wm = cfg.result_wm;
      globals.dma_ctrl = cfg.dma_ctrl;
      return globals;
    endfunction

    // scoreboard, once a cycle
    function void score(cycle_in_t in);
      cycle_out_t expected;

      if (!in.rst_n) model.reset();
      checks++;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if ($isunknown(vif.shadow_cfg[ch]) || from_cfg(vif.shadow_cfg[ch]) != model.shadow_view(ch)) begin
          fail($sformatf("shadow settings of channel %0d: 0x%0h, expected 0x%0h", ch,
                         from_cfg(vif.shadow_cfg[ch]), model.shadow_view(ch)));
        end
        if ($isunknown(vif.active_cfg[ch]) || from_cfg(vif.active_cfg[ch]) != model.active[ch]) begin
          fail($sformatf("active settings of channel %0d: 0x%0h, expected 0x%0h", ch,
                         from_cfg(vif.active_cfg[ch]), model.active[ch]));
        end
      end
      if ($isunknown(vif.global_cfg) || from_global(vif.global_cfg) != model.global_active) begin
        fail($sformatf("active globals 0x%0h, expected 0x%0h", from_global(vif.global_cfg),
                       model.global_active));
      end

      model.step(in, expected);
      checks++;
      if (vif.pready !== expected.pready) begin
        fail($sformatf("PREADY %b, expected %b", vif.pready, expected.pready));
      end
      if (expected.pready && vif.pready === 1'b1) begin
        checks++;
        if (vif.pslverr !== expected.pslverr) begin
          fail($sformatf("PSLVERR %b, expected %b at 0x%03h (%s)", vif.pslverr, expected.pslverr,
                         in.paddr, in.pwrite ? "write" : "read"));
        end
        if (!in.pwrite && vif.prdata !== expected.prdata) begin
          fail($sformatf("PRDATA 0x%08h, expected 0x%08h at 0x%03h", vif.prdata, expected.prdata,
                         in.paddr));
        end
      end
      if (vif.irq !== expected.irq) fail($sformatf("irq_o %b, expected %b", vif.irq, expected.irq));
      checks++;
      if (vif.ring_tail[0] !== expected.ring_tail[0] || vif.ring_tail[1] !== expected.ring_tail[1]) begin
        fail($sformatf("ring_tail_o 0x%0h, expected 0x%0h", vif.ring_tail, expected.ring_tail));
      end
      if (vif.commit_valid !== expected.commit_valid) begin
        fail($sformatf("commit_valid_o %b, expected %b", vif.commit_valid, expected.commit_valid));
      end else if (expected.commit_valid
                   && (vif.commit.mask !== expected.commit_mask || vif.commit.globals !== expected.commit_globals
                       || vif.commit.epoch !== expected.commit_epoch)) begin
        fail($sformatf("commit_o {0x%0h, %b, %0d}, expected {0x%0h, %b, %0d}", vif.commit.mask,
                       vif.commit.globals, vif.commit.epoch, expected.commit_mask, expected.commit_globals,
                       expected.commit_epoch));
      end
      while (model.trouble.size() != 0) begin
        fail({"testbench stand-in broke the port rules: ", model.trouble.pop_front()});
      end
    endfunction

    // one clock cycle: drive in its first half, score in its second
    task run_cycles();
      cycle_in_t next;
      forever begin
        @(negedge vif.clk);
        cycle++;
        next = '0;
        next.rst_n = vif.rst_n;
        env.drive(cycle, next);
        driver.drive(next);
        vif.applied = next;
        #1;
        score(vif.applied);
        driver.sample(cycle, vif.applied, vif.pready === 1'b1, vif.prdata, vif.pslverr === 1'b1);
        if (vif.applied.rst_n && vif.commit_valid === 1'b1) env.commit_seen(cycle, vif.commit.mask);
        if (cycle > CYCLE_LIMIT) begin
          fail("cycle limit reached");
          $display("RESULT kt_regs checks=%0d errors=%0d", checks, errors);
          $finish;
        end
      end
    endtask

    // APB access from the tests
    function apb_request_t request_of(bit write, int addr, bit [31:0] data, bit [3:0] strb);
      apb_request_t request;
      if (addr < 0 || addr > 'hFFF) fail($sformatf("address 0x%0h outside the APB space", addr));
      request.write = write;
      request.addr = 12'(addr);
      request.data = data;
      request.strb = strb;
      request.no_signal_in_access = '0;
      request.result_in_access = 1'b0;
      request.result = '0;
      request.pulses_in_access = '0;
      request.gap = -1;
      return request;
    endfunction

    task transfer(apb_request_t request, output apb_response_t response);
      int id;
      id = driver.submit(request);
      forever begin
        @(negedge vif.clk);
        #2;
        if (driver.responses.exists(id) && driver.responses[id].done) break;
      end
      response = driver.responses[id];
    endtask

    task write_reg(int addr, bit [31:0] data, output bit err,
                             input bit [3:0] strb = 4'hF);
      apb_response_t response;
      transfer(request_of(1'b1, addr, data, strb), response);
      err = response.err;
    endtask

    task read_reg(int addr, output bit [31:0] data, output bit err);
      apb_response_t response;
      transfer(request_of(1'b0, addr, '0, '0), response);
      data = response.rdata;
      err = response.err;
    endtask

    task expect_write(int addr, bit [31:0] data, bit expect_error, string what,
                                input bit [3:0] strb = 4'hF);
      bit err;
      write_reg(addr, data, err, strb);
      check(err == expect_error, $sformatf("%s: write of 0x%08h to 0x%03h gave PSLVERR %b", what,
                                           data, addr, err));
    endtask

    task expect_read(int addr, bit [31:0] value, bit expect_error, string what);
      bit [31:0] data;
      bit err;
      read_reg(addr, data, err);
      check(err == expect_error && data == value,
            $sformatf("%s: read of 0x%03h gave 0x%08h PSLVERR %b, expected 0x%08h PSLVERR %b", what,
                      addr, data, err, value, expect_error));
    endtask

    task wait_cycles(int count);
      repeat (count) @(negedge vif.clk);
    endtask

    task wait_no_pending(string what);
      bit [31:0] data;
      bit err;
      for (int attempt = 0; attempt < 200; attempt++) begin
        read_reg(ADDR_PENDING, data, err);
        if (data == 0 && !err) return;
      end
      fail({what, ": commits still pending"});
    endtask

    // write a channel's shadow settings
    task set_channel(int ch, bit enable, bit [2:0] mode, bit [31:0] sample, bit [31:0] gate,
                               bit [31:0] holdoff, bit [31:0] timeout, bit [63:0] nominal,
                               bit [31:0] block, bit stream = 1'b0, bit arm_partner = 1'b0,
                               int partner = -1);
      bit err;
      bit refused;
      bit [31:0] cfg;
      cfg = {22'd0, 2'((partner < 0) ? ch : partner), 1'b0, arm_partner, stream, 1'b0, mode, enable};
      write_reg(channel_address(ch, OFFSET_CFG), cfg, err);
      refused = err;
      write_reg(channel_address(ch, OFFSET_SAMPLE), sample, err);
      refused |= err;
      write_reg(channel_address(ch, OFFSET_GATE), gate, err);
      refused |= err;
      write_reg(channel_address(ch, OFFSET_HOLDOFF), holdoff, err);
      refused |= err;
      write_reg(channel_address(ch, OFFSET_TIMEOUT), timeout, err);
      refused |= err;
      write_reg(channel_address(ch, OFFSET_NOMINAL_LO), nominal[31:0], err);
      refused |= err;
      write_reg(channel_address(ch, OFFSET_NOMINAL_HI), nominal[63:32], err);
      refused |= err;
      write_reg(channel_address(ch, OFFSET_BLOCK), block, err);
      refused |= err;
      check(!refused, $sformatf("settings of channel %0d written", ch));
    endtask

    // a small valid setting: S = 960, G = 10, timeout 1000
    task set_valid(int ch, bit enable);
      set_channel(ch, enable, 3'd0, 960, 10, 0, 1000, 64'd1, 4);
    endtask

    task set_global(int addr, bit [31:0] value);
      bit err;
      write_reg(addr, value, err);
      check(!err, $sformatf("global setting at 0x%03h", addr));
    endtask

    // COMMIT write with its expected outcome; EPOCH, COMMIT_ERR and the wait states follow from it
    task expect_commit(bit [3:0] mask, bit globals, bit [3:0] code, string what,
                                 input bit [31:0] extra = '0);
      apb_response_t response;
      bit [31:0] epoch_before;
      bit [31:0] error_before;
      bit [31:0] data;
      bit err;
      read_reg(ADDR_EPOCH, epoch_before, err);
      check(!err, "EPOCH read");
      read_reg(ADDR_COMMIT_ERR, error_before, err);
      check(!err, "COMMIT_ERR read");
      transfer(request_of(1'b1, ADDR_COMMIT, {27'd0, globals, mask} | extra, 4'hF), response);
      check(response.err == (code != CODE_OK),
            $sformatf("%s: COMMIT 0x%0h gave PSLVERR %b", what, {globals, mask}, response.err));
      check(response.waits == COMMIT_WAIT,
            $sformatf("%s: COMMIT took %0d wait states", what, response.waits));
      read_reg(ADDR_COMMIT_ERR, data, err);
      check(data == ((code == CODE_OK) ? error_before : 32'(code)),
            $sformatf("%s: COMMIT_ERR %0d, expected %0d", what, data,
                      (code == CODE_OK) ? error_before : 32'(code)));
      read_reg(ADDR_EPOCH, data, err);
      check(data == epoch_before + ((code == CODE_OK) ? 1 : 0),
            $sformatf("%s: EPOCH %0d after %0d", what, data, epoch_before));
    endtask

    task reset_pulse(int length);
      @(posedge vif.clk);
      #2;
      vif.rst_n = 1'b0;
      repeat (length) @(posedge vif.clk);
      #1;
      vif.rst_n = 1'b1;
      released_cycle = cycle + 1;
    endtask

    task quiet_env();
      env.no_signal_per_mille = 0;
      env.result_per_mille = 0;
      env.fin_change_per_mille = 0;
      env.pulse_per_mille = 0;
      env.live_change_per_mille = 0;
      env.fin_unreserved = 6'd0;
      env.job_percent = 0;
      env.hold_retire = 1'b0;
      env.let_retire(-1, cycle + 1);
      env.switch_delay_max = 6;
      env.marker_delay_max = 10;
      for (int ch = 0; ch < NUM_CH; ch++) env.hold_marker[ch] = 1'b0;
    endtask

    // a read of ID that carries an event into its access cycle
    task read_with(bit [3:0] no_signal, bit with_result, bit [511:0] result);
      apb_request_t request;
      apb_response_t response;
      request = request_of(1'b0, ADDR_ID, '0, '0);
      request.no_signal_in_access = no_signal;
      request.result_in_access = with_result;
      request.result = result;
      transfer(request, response);
      check(!response.err && response.rdata == ID_VALUE, "ID read carrying an event");
    endtask

    function bit [511:0] make_result(bit [1:0] ch, int seed);
      bit [511:0] result;
      for (int word = 0; word < 16; word++) result[word*32+:32] = 32'(seed * 65_537 + word * 977 + 1);
      result[5:4] = ch;
      result[3:0] = TYPE_GATE;
      return result;
    endfunction

    function bit [511:0] make_stats(bit [1:0] ch, int seed);
      bit [511:0] result;
      result = make_result(ch, seed);
      result[3:0] = TYPE_STATS;
      return result;
    endfunction

    // directed tests
    task test_reset_values();
      bit [31:0] values[12];
      values = '{32'd96_000_000, 32'h1400, 32'd96_000_000, 32'd960_000_000, 32'h1000, 32'd0,
                 32'd12, 32'd2048, 32'd0, 32'd12, 32'd2048, 32'd0};
      expect_read(ADDR_ID, 32'h4B54_4943, 1'b0, "ID");
      expect_read(ADDR_VERSION, 32'h0001_0000, 1'b0, "VERSION");
      expect_read(ADDR_TIME_HI, 32'd0, 1'b0, "TIME_HI after reset");
      expect_read(ADDR_PENDING, 32'd0, 1'b0, "PENDING after reset");
      expect_read(ADDR_EPOCH, 32'd0, 1'b0, "EPOCH after reset");
      expect_read(ADDR_COMMIT_ERR, 32'd0, 1'b0, "COMMIT_ERR after reset");
      expect_read(ADDR_STATUS, 32'd0, 1'b0, "STATUS after reset");
      expect_read(ADDR_IRQ_EN, 32'd0, 1'b0, "IRQ_EN after reset");
      expect_read(ADDR_FIN_ROOM, 32'd32, 1'b0, "FIN_ROOM after reset");
      for (int index = 0; index < 12; index++) begin
        expect_read(ADDR_GLOBALS + 4 * index, values[index], 1'b0, "global shadow reset");
        expect_read(ADDR_GLOBALS + GLOBALS_ACTIVE + 4 * index, values[index], 1'b0,
                    "global active reset");
      end
      for (int address = 'h0C0; address <= 'h0E0; address += 4) begin
        expect_read(address, 32'd0, 1'b0, "ring and calibration registers");
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        for (int active = 0; active < 2; active++) begin
          expect_read(channel_address(ch, active * 'h40 + 'h00), 32'(ch) << 8, 1'b0, "CFG reset");
          expect_read(channel_address(ch, active * 'h40 + 'h04), 32'd96_000, 1'b0, "SAMPLE reset");
          expect_read(channel_address(ch, active * 'h40 + 'h08), 32'd1000, 1'b0, "GATE reset");
          expect_read(channel_address(ch, active * 'h40 + 'h0C), 32'd0, 1'b0, "HOLDOFF reset");
          expect_read(channel_address(ch, active * 'h40 + 'h10), 32'd96_000_000, 1'b0,
                      "TIMEOUT reset");
          expect_read(channel_address(ch, active * 'h40 + 'h14), 32'h9680_0000, 1'b0,
                      "NOMINAL_LO reset");
          expect_read(channel_address(ch, active * 'h40 + 'h18), 32'h98, 1'b0, "NOMINAL_HI reset");
          expect_read(channel_address(ch, active * 'h40 + 'h1C), 32'd100, 1'b0, "BLOCK reset");
        end
        expect_read(channel_address(ch, 'h60), 32'd96_000_000, 1'b0, "FTB_ACTIVE reset");
        expect_read(channel_address(ch, 'h64), 32'd0, 1'b0, "STATE reset");
        expect_read(channel_address(ch, 'h80), 32'd0, 1'b0, "RESULT word 0 reset");
        expect_read(channel_address(ch, 'hBC), 32'd0, 1'b0, "RESULT word 15 reset");
        expect_read(channel_address(ch, 'hC0), 32'd0, 1'b0, "STATS word 0");
        expect_read(channel_address(ch, 'hFC), 32'd0, 1'b0, "STATS word 15");
      end
    endtask

    task test_access_rules();
      int unmapped[$];
      int read_only[$];
      unmapped = '{'h02C, 'h030, 'h03C, 'h070, 'h07C, 'h0B0, 'h0BC, 'h0E4, 'h0FC, 'h120, 'h13C, 'h268,
                   'h37C, 'h468, 'h500, 'h800, 'hFFC};
      read_only = '{ADDR_ID, ADDR_VERSION, ADDR_TIME_LO, ADDR_TIME_HI, ADDR_PENDING, ADDR_EPOCH,
                    ADDR_COMMIT_ERR, ADDR_FIN_ROOM, 'h080, 'h0AC, ADDR_STREAM_HEAD, ADDR_STREAM_LOST,
                    ADDR_STREAM_OLD_HEAD, ADDR_RESULT_HEAD, ADDR_RESULT_LOST, ADDR_RESULT_OLD_HEAD,
                    ADDR_CAL_STATUS, 'h140, 'h144, 'h15C, 'h260, 'h264, 'h380, 'h3BC, 'h4C0, 'h4FC};
      foreach (unmapped[index]) begin
        expect_read(unmapped[index], 32'd0, 1'b1, "unmapped read");
        expect_write(unmapped[index], 32'hFFFF_FFFF, 1'b1, "unmapped write");
      end
      foreach (read_only[index]) begin
        expect_write(read_only[index], 32'h5A5A_5A5A, 1'b1, "read-only write");
      end
      expect_read('h080, 32'd96_000_000, 1'b0, "active FTB after a refused write");
      expect_read('h144, 32'd96_000, 1'b0, "active SAMPLE after a refused write");
      expect_read(ADDR_COMMIT, 32'd0, 1'b1, "COMMIT read");
      expect_read('h003, 32'h4B54_4943, 1'b0, "byte address bits ignored");
      expect_read('h006, 32'h0001_0000, 1'b0, "byte address bits ignored");
    endtask

    task test_widths_and_strobes();
      expect_write(channel_address(1, OFFSET_SAMPLE), 32'hFFFF_FFFF, 1'b0, "SAMPLE all ones");
      expect_read(channel_address(1, OFFSET_SAMPLE), 32'h07FF_FFFF, 1'b0, "SAMPLE is 27 bits");
      expect_write(channel_address(1, OFFSET_GATE), 32'hFFFF_FFFF, 1'b0, "GATE all ones");
      expect_read(channel_address(1, OFFSET_GATE), 32'h7FFF_FFFF, 1'b0, "GATE is 31 bits");
      expect_write(channel_address(1, OFFSET_BLOCK), 32'hFFFF_FFFF, 1'b0, "BLOCK all ones");
      expect_read(channel_address(1, OFFSET_BLOCK), 32'h0001_FFFF, 1'b0, "BLOCK is 17 bits");
      expect_write(channel_address(1, OFFSET_CFG), 32'hFFFF_FFFF, 1'b0, "CFG all ones");
      expect_read(channel_address(1, OFFSET_CFG), 32'h0000_037F, 1'b0, "CFG fields");
      expect_write(channel_address(1, OFFSET_HOLDOFF), 32'hFFFF_FFFF, 1'b0, "HOLDOFF all ones");
      expect_read(channel_address(1, OFFSET_HOLDOFF), 32'hFFFF_FFFF, 1'b0, "HOLDOFF is 32 bits");
      expect_write(ADDR_CAL_CTRL, 32'hFFFF_FFFF, 1'b0, "CAL_CTRL all ones");
      expect_read(ADDR_CAL_CTRL, 32'h0000_1F01, 1'b0, "CAL_CTRL fields");
      expect_write(ADDR_STREAM_SIZE, 32'hFFFF_FFFF, 1'b0, "STREAM_SIZE all ones");
      expect_read(ADDR_STREAM_SIZE, 32'h0000_001F, 1'b0, "STREAM_SIZE is 5 bits");
      expect_write(ADDR_DMA_CTRL, 32'hFFFF_FFFF, 1'b0, "DMA_CTRL all ones");
      expect_read(ADDR_DMA_CTRL, 32'h0000_0003, 1'b0, "DMA_CTRL is 2 bits");
      expect_write(ADDR_IRQ_EN, 32'hFFFF_FFFF, 1'b0, "IRQ_EN all ones");
      expect_read(ADDR_IRQ_EN, 32'h0F1F_3FF1, 1'b0, "IRQ_EN holds the named status bits");
      expect_write(ADDR_IRQ_EN, 32'h0, 1'b0, "IRQ_EN off");
      expect_write(ADDR_STREAM_TAIL, 32'h1234_5678, 1'b0, "STREAM_TAIL");
      expect_read(ADDR_STREAM_TAIL, 32'h1234_5678, 1'b0, "STREAM_TAIL read back");
      expect_write(ADDR_RESULT_TAIL, 32'h8765_4321, 1'b0, "RESULT_TAIL");
      expect_read(ADDR_RESULT_TAIL, 32'h8765_4321, 1'b0, "RESULT_TAIL read back");

      // byte strobes
      expect_write(channel_address(2, OFFSET_HOLDOFF), 32'h1122_3344, 1'b0, "HOLDOFF");
      expect_write(channel_address(2, OFFSET_HOLDOFF), 32'hAABB_CCDD, 1'b0, "HOLDOFF bytes 0 and 2",
                   4'b0101);
      expect_read(channel_address(2, OFFSET_HOLDOFF), 32'h11BB_33DD, 1'b0, "HOLDOFF after strobes");
      expect_write(channel_address(2, OFFSET_HOLDOFF), 32'h0, 1'b0, "HOLDOFF no strobe", 4'b0000);
      expect_read(channel_address(2, OFFSET_HOLDOFF), 32'h11BB_33DD, 1'b0, "HOLDOFF without strobes");
      expect_write(ADDR_FTB, 32'hFFFF_FFFF, 1'b0, "FTB byte 3", 4'b1000);
      expect_read(ADDR_FTB, 32'hFFB8_D800, 1'b0, "FTB after a byte 3 write");

      // back to the reset values
      set_channel(1, 1'b0, 3'd0, 96_000, 1000, 0, 96_000_000, 64'h98_9680_0000, 100);
      set_channel(2, 1'b0, 3'd0, 96_000, 1000, 0, 96_000_000, 64'h98_9680_0000, 100);
      set_global(ADDR_FTB, 32'd96_000_000);
      set_global(ADDR_CAL_CTRL, 32'h1400);
      set_global(ADDR_STREAM_SIZE, 32'd12);
      set_global(ADDR_DMA_CTRL, 32'd0);
    endtask

    task test_time();
      apb_response_t low;
      apb_response_t high;
      env.coarse = 48'h0012_FFFF_FFF0;
      for (int round = 0; round < 6; round++) begin
        transfer(request_of(1'b0, ADDR_TIME_LO, '0, '0), low);
        check(low.rdata == low.coarse[31:0],
              $sformatf("TIME_LO 0x%08h, count 0x%012h", low.rdata, low.coarse));
        wait_cycles(round * 3);
        transfer(request_of(1'b0, ADDR_TIME_HI, '0, '0), high);
        check(high.rdata == 32'(low.coarse[47:32]),
              $sformatf("TIME_HI 0x%08h, captured count 0x%012h", high.rdata, low.coarse));
      end
    endtask

    // A shadow write and, in the very next transfer, a COMMIT whose verdict the write decides.
    // The COMMIT must already see the write, so a check pipeline that is one stage too deep
    // gives the verdict of the old shadow here.
    task write_then_commit(int addr, bit [31:0] data, bit [3:0] mask, bit [3:0] code,
                           string what);
      apb_request_t write;
      apb_request_t commit;
      int write_id;
      int commit_id;
      bit [31:0] epoch_before;
      bit [31:0] error_before;
      bit [31:0] value;
      bit err;
      read_reg(ADDR_EPOCH, epoch_before, err);
      check(!err, "EPOCH read");
      read_reg(ADDR_COMMIT_ERR, error_before, err);
      check(!err, "COMMIT_ERR read");
      write = request_of(1'b1, addr, data, 4'hF);
      commit = request_of(1'b1, ADDR_COMMIT, {28'd0, mask}, 4'hF);
      commit.gap = 0;
      write_id = driver.submit(write);
      commit_id = driver.submit(commit);
      while (!(driver.responses.exists(commit_id) && driver.responses[commit_id].done)) begin
        @(negedge vif.clk);
        #2;
      end
      check(!driver.responses[write_id].err,
            $sformatf("%s: write of 0x%08h to 0x%03h refused", what, data, addr));
      check(driver.responses[commit_id].cycle
            == driver.responses[write_id].cycle + 2 + longint'(COMMIT_WAIT),
            $sformatf("%s: COMMIT did not follow the write back to back (cycles %0d and %0d)",
                      what, driver.responses[write_id].cycle, driver.responses[commit_id].cycle));
      check(driver.responses[commit_id].err == (code != CODE_OK),
            $sformatf("%s: COMMIT 0x%0h gave PSLVERR %b", what, mask,
                      driver.responses[commit_id].err));
      check(driver.responses[commit_id].waits == COMMIT_WAIT,
            $sformatf("%s: COMMIT took %0d wait states", what, driver.responses[commit_id].waits));
      read_reg(ADDR_COMMIT_ERR, value, err);
      check(value == ((code == CODE_OK) ? error_before : 32'(code)),
            $sformatf("%s: COMMIT_ERR %0d, expected %0d", what, value,
                      (code == CODE_OK) ? error_before : 32'(code)));
      read_reg(ADDR_EPOCH, value, err);
      check(value == epoch_before + ((code == CODE_OK) ? 1 : 0),
            $sformatf("%s: EPOCH %0d after %0d", what, value, epoch_before));
      if (code == CODE_OK) wait_no_pending(what);
    endtask

    // Each check turned over by the write just before the COMMIT, both ways. STREAM is reached
    // this way only through pulse width, because every other mode's floor of 96 equals the
    // lowest S that passes RANGE.
    task test_commit_after_write();
      int ch;
      bit [3:0] mask;
      bit [31:0] cfg_on;
      bit [31:0] cfg_off;
      quiet_env();
      ch = 2;
      mask = 4'b0100;
      cfg_on = (32'(ch) << 8) | 32'h1;
      cfg_off = 32'(ch) << 8;
      set_channel(ch, 1'b1, 3'd0, 960, 10, 0, 1000, 1, 4);
      expect_commit(mask, 1'b0, CODE_OK, "valid settings before the back-to-back commits");
      wait_no_pending("valid settings");

      // RANGE through a field
      write_then_commit(channel_address(ch, OFFSET_SAMPLE), 95, mask, CODE_RANGE,
                        "SAMPLE 95 just before COMMIT");
      write_then_commit(channel_address(ch, OFFSET_SAMPLE), 96, mask, CODE_OK,
                        "SAMPLE 96 just before COMMIT");

      // RANGE through the gate span, which has its own product pipeline
      write_then_commit(channel_address(ch, OFFSET_GATE), 9, mask, CODE_RANGE,
                        "gate span 864 just before COMMIT");
      write_then_commit(channel_address(ch, OFFSET_GATE), 10, mask, CODE_OK,
                        "gate span 960 just before COMMIT");

      // SPAN
      write_then_commit(channel_address(ch, OFFSET_HOLDOFF), 959_998_905, mask, CODE_SPAN,
                        "S + TIMEOUT + HOLDOFF = 960,000,001 just before COMMIT");
      write_then_commit(channel_address(ch, OFFSET_HOLDOFF), 959_998_904, mask, CODE_OK,
                        "S + TIMEOUT + HOLDOFF = 960,000,000 just before COMMIT");
      write_then_commit(channel_address(ch, OFFSET_HOLDOFF), 0, mask, CODE_OK, "HOLDOFF 0");

      // MODE through the mode field and the arm source
      write_then_commit(channel_address(ch, OFFSET_CFG), cfg_on | (32'd7 << 1), mask, CODE_MODE,
                        "mode 7 just before COMMIT");
      write_then_commit(channel_address(ch, OFFSET_CFG), cfg_on | (32'd4 << 1), mask,
                        MODES_BUILT[4] ? CODE_OK : CODE_MODE, "pulse width mode just before COMMIT");
      write_then_commit(channel_address(ch, OFFSET_CFG), cfg_on | (32'd4 << 1) | 32'h20, mask,
                        MODES_BUILT[4] ? CODE_STREAM : CODE_MODE,
                        "pulse width streaming at S = 96 just before COMMIT");
      write_then_commit(channel_address(ch, OFFSET_CFG), cfg_on | (32'd5 << 1), mask, CODE_OK,
                        "totalize mode just before COMMIT");
      write_then_commit(channel_address(ch, OFFSET_CFG), cfg_on | (32'd1 << 1), mask, CODE_OK,
                        "regression mode just before COMMIT");
      write_then_commit(channel_address(ch, OFFSET_CFG), cfg_on, mask, CODE_OK,
                        "reciprocal mode just before COMMIT");
      write_then_commit(channel_address(ch, OFFSET_CFG), cfg_on | (32'd5 << 1) | 32'h40, mask,
                        PARTNER_BUILT[5] ? CODE_PAIRING : CODE_MODE,
                        "totalize armed from itself as partner just before COMMIT");
      write_then_commit(channel_address(ch, OFFSET_CFG), cfg_on, mask, CODE_OK,
                        "own arming just before COMMIT");

      // the enable bit alone decides whether bad settings are checked
      write_then_commit(channel_address(ch, OFFSET_CFG), cfg_off, mask, CODE_OK,
                        "channel disabled");
      expect_write(channel_address(ch, OFFSET_GATE), 32'd9, 1'b0, "gate span 864, disabled");
      write_then_commit(channel_address(ch, OFFSET_CFG), cfg_on, mask, CODE_RANGE,
                        "enable with a bad gate span just before COMMIT");
      write_then_commit(channel_address(ch, OFFSET_CFG), cfg_off, mask, CODE_OK,
                        "disable with a bad gate span just before COMMIT");

      // back to the reset values
      set_channel(ch, 1'b0, 3'd0, 96_000, 1000, 0, 96_000_000, 64'h98_9680_0000, 100);
      expect_commit(mask, 1'b0, CODE_OK, "reset values again");
      wait_no_pending("reset values again");
    endtask

    task test_refusals();
      quiet_env();

      // EMPTY
      expect_commit(4'b0000, 1'b0, CODE_EMPTY, "empty commit");
      expect_commit(4'b0000, 1'b0, CODE_EMPTY, "empty commit with high bits", 32'hFFFF_FFE0);

      // an accepted commit leaves COMMIT_ERR alone
      set_valid(0, 1'b1);
      expect_commit(4'b0001, 1'b0, CODE_OK, "enable channel 0");
      wait_no_pending("enable channel 0");

      // MODE: mode 7 is always refused, pulse width until kt_seq builds it
      set_channel(1, 1'b1, 3'd1, 960, 10, 0, 1000, 1, 4);
      expect_commit(4'b0010, 1'b0, CODE_OK, "regression mode");
      wait_no_pending("regression mode");
      set_channel(1, 1'b1, 3'd5, 960, 10, 0, 1000, 1, 4);
      expect_commit(4'b0010, 1'b0, CODE_OK, "gated totalize on the own schedule");
      wait_no_pending("gated totalize");
      set_channel(1, 1'b1, 3'd6, 960, 10, 0, 1000, 1, 4);
      expect_commit(4'b0010, 1'b0, CODE_OK, "raw streaming mode");
      wait_no_pending("raw streaming mode");
      set_channel(1, 1'b1, 3'd4, 960, 10, 0, 1000, 1, 4);
      expect_commit(4'b0010, 1'b0, MODES_BUILT[4] ? CODE_OK : CODE_MODE, "pulse width mode");
      wait_no_pending("pulse width mode");
      set_channel(1, 1'b1, 3'd7, 960, 10, 0, 1000, 1, 4);
      expect_commit(4'b0010, 1'b0, CODE_MODE, "mode 7");
      set_channel(1, 1'b0, 3'd7, 960, 10, 0, 1000, 1, 4);
      expect_commit(4'b0010, 1'b0, CODE_OK, "disabled channel in mode 7");
      wait_no_pending("disabled channel in mode 7");

      // Arming from the partner: gated totalize is refused with MODE until it is built, and the
      // partner must be named and enabled on its own schedule
      set_channel(1, 1'b1, 3'd0, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b1, 2);
      expect_commit(4'b0110, 1'b0, CODE_PAIRING, "partner not enabled");
      expect_commit(4'b0010, 1'b0, CODE_PAIRING, "arming from the partner without naming it");
      set_channel(1, 1'b1, 3'd5, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b1, 2);
      expect_commit(4'b0110, 1'b0, PARTNER_BUILT[5] ? CODE_PAIRING : CODE_MODE,
                    "totalize gated by a partner that is not enabled");
      set_channel(1, 1'b1, 3'd0, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b1, 1);
      expect_commit(4'b0010, 1'b0, CODE_PAIRING, "enabled channel armed by itself as partner");
      set_channel(1, 1'b1, 3'd0, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b1, 2);
      set_channel(2, 1'b1, 3'd0, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b1, 1);
      expect_commit(4'b0110, 1'b0, CODE_PAIRING, "partner armed from its own partner");
      set_channel(2, 1'b1, 3'd0, 960, 10, 0, 1000, 1, 4);
      expect_commit(4'b0110, 1'b0, CODE_OK, "armed on the enabled partner's schedule");
      wait_no_pending("armed from the partner");
      set_channel(1, 1'b0, 3'd0, 960, 10, 0, 1000, 1, 4);
      set_valid(2, 1'b0);
      expect_commit(4'b0110, 1'b0, CODE_OK, "partner pair off");
      wait_no_pending("partner pair off");

      // RANGE, channel settings
      set_channel(2, 1'b1, 3'd0, 95, 1000, 0, 1000, 1, 4);
      expect_commit(4'b0100, 1'b0, CODE_RANGE, "SAMPLE below 96");
      set_channel(2, 1'b1, 3'd0, 96_000_001, 10, 0, 1000, 1, 4);
      expect_commit(4'b0100, 1'b0, CODE_RANGE, "SAMPLE above 96,000,000");
      set_channel(2, 1'b1, 3'd0, 960, 0, 0, 1000, 1, 4);
      expect_commit(4'b0100, 1'b0, CODE_RANGE, "GATE 0");
      set_channel(2, 1'b1, 3'd0, 96, (1 << 30) + 1, 0, 1000, 1, 4);
      expect_commit(4'b0100, 1'b0, CODE_RANGE, "GATE above 2^30");
      set_channel(2, 1'b1, 3'd0, 96, 9, 0, 1000, 1, 4);
      expect_commit(4'b0100, 1'b0, CODE_RANGE, "gate span 864");
      set_channel(2, 1'b1, 3'd0, 96_000_000, 1001, 0, 1000, 1, 4);
      expect_commit(4'b0100, 1'b0, CODE_RANGE, "gate span 96,096,000,000");
      set_channel(2, 1'b1, 3'd0, 12_345_678, 7777, 0, 1000, 1, 4);
      expect_commit(4'b0100, 1'b0, CODE_RANGE, "gate span 96,012,337,806");
      set_channel(2, 1'b1, 3'd0, 960, 10, 0, 15, 1, 4);
      expect_commit(4'b0100, 1'b0, CODE_RANGE, "TIMEOUT 15");
      set_channel(2, 1'b1, 3'd0, 960, 10, 0, 1000, 0, 4);
      expect_commit(4'b0100, 1'b0, CODE_RANGE, "NOMINAL 0");
      set_channel(2, 1'b1, 3'd0, 960, 10, 0, 1000, 1, 3);
      expect_commit(4'b0100, 1'b0, CODE_RANGE, "BLOCK 3");
      set_channel(2, 1'b1, 3'd0, 960, 10, 0, 1000, 1, 65_537);
      expect_commit(4'b0100, 1'b0, CODE_RANGE, "BLOCK 65,537");
      set_channel(2, 1'b1, 3'd0, 960, 10, 0, 1000, 64'h1_0000_0000, 65_536);
      expect_commit(4'b0100, 1'b0, CODE_OK, "NOMINAL high word only, BLOCK 65,536");
      wait_no_pending("range limits");
      set_channel(2, 1'b1, 3'd0, 96, 10, 0, 16, 1, 4);
      expect_commit(4'b0100, 1'b0, CODE_OK, "gate span 960, TIMEOUT 16");
      wait_no_pending("range limits");
      set_channel(2, 1'b1, 3'd0, 96_000_000, 1000, 0, 16, 1, 4);
      expect_commit(4'b0100, 1'b0, CODE_OK, "gate span 96,000,000,000");
      wait_no_pending("range limits");
      set_channel(2, 1'b1, 3'd0, 12_345_678, 7776, 0, 1000, 1, 4);
      expect_commit(4'b0100, 1'b0, CODE_OK, "gate span 95,999,992,128");
      wait_no_pending("range limits");
      set_channel(2, 1'b0, 3'd0, 95, 0, 0, 0, 0, 0);
      expect_commit(4'b0100, 1'b0, CODE_OK, "a disabled channel is not range checked");
      wait_no_pending("range limits");

      // RANGE, global settings
      set_global(ADDR_FTB, 32'd0);
      expect_commit(4'b0000, 1'b1, CODE_RANGE, "FTB 0");
      expect_commit(4'b0100, 1'b0, CODE_OK, "bad globals without the global bit");
      wait_no_pending("globals");
      set_global(ADDR_FTB, 32'd96_000_000);
      set_global(ADDR_STREAM_SIZE, 32'd11);
      expect_commit(4'b0000, 1'b1, CODE_RANGE, "STREAM_SIZE 11");
      set_global(ADDR_STREAM_SIZE, 32'd25);
      expect_commit(4'b0000, 1'b1, CODE_RANGE, "STREAM_SIZE 25");
      set_global(ADDR_STREAM_SIZE, 32'd24);
      set_global(ADDR_STREAM_BASE, 32'h0080_0000);
      expect_commit(4'b0000, 1'b1, CODE_RANGE, "STREAM_BASE not aligned to 16 MB");
      set_global(ADDR_STREAM_BASE, 32'h0100_0000);
      set_global(ADDR_RESULT_SIZE, 32'd13);
      set_global(ADDR_RESULT_BASE, 32'h0000_1000);
      expect_commit(4'b0000, 1'b1, CODE_RANGE, "RESULT_BASE not aligned to 8 KB");
      set_global(ADDR_RESULT_BASE, 32'h0000_2000);
      expect_commit(4'b0000, 1'b1, CODE_OK, "aligned rings");
      wait_no_pending("globals");
      expect_read(ADDR_STREAM_SIZE + GLOBALS_ACTIVE, 32'd24, 1'b0, "active STREAM_SIZE");
      expect_read(ADDR_RESULT_BASE + GLOBALS_ACTIVE, 32'h2000, 1'b0, "active RESULT_BASE");

      // SPAN
      set_channel(3, 1'b1, 3'd0, 1000, 10, 0, 959_999_000, 1, 4);
      expect_commit(4'b1000, 1'b0, CODE_OK, "S + TIMEOUT + HOLDOFF = 960,000,000");
      wait_no_pending("span");
      set_channel(3, 1'b1, 3'd0, 1000, 10, 1, 959_999_000, 1, 4);
      expect_commit(4'b1000, 1'b0, CODE_SPAN, "S + TIMEOUT + HOLDOFF = 960,000,001");
      set_channel(3, 1'b1, 3'd0, 96_000_000, 10, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1, 4);
      expect_commit(4'b1000, 1'b0, CODE_SPAN, "largest TIMEOUT and HOLDOFF");
      set_valid(3, 1'b0);

      // STREAM: only the pulse mode can fail it, and that mode is refused first while unbuilt
      set_channel(2, 1'b1, 3'd0, 96, 10, 0, 1000, 1, 4, 1'b1);
      expect_commit(4'b0100, 1'b0, CODE_OK, "streaming at S = 96");
      wait_no_pending("stream");
      set_channel(2, 1'b1, 3'd4, 200, 10, 0, 1000, 1, 4, 1'b1);
      expect_commit(4'b0100, 1'b0, MODES_BUILT[4] ? CODE_STREAM : CODE_MODE, "pulse streaming at S = 200");
      set_valid(2, 1'b0);
      expect_commit(4'b0110, 1'b0, CODE_OK, "channels 1 and 2 off");
      wait_no_pending("stream");

      // PAIRING through the arm source, shadow then active, with disabled pairs
      set_channel(0, 1'b0, 3'd0, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b1, 1);
      expect_commit(4'b0001, 1'b0, CODE_PAIRING, "shadow partner not named");
      expect_commit(4'b0011, 1'b0, CODE_OK, "pair named");
      wait_no_pending("pairing");
      set_valid(0, 1'b1);
      expect_commit(4'b0001, 1'b0, CODE_PAIRING, "active partner not named");
      expect_commit(4'b0010, 1'b0, CODE_PAIRING, "channel paired with a named one not named");
      expect_commit(4'b0011, 1'b0, CODE_OK, "pair broken with both named");
      wait_no_pending("pairing");
      set_channel(2, 1'b0, 3'd0, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b1, 3);
      expect_commit(4'b1000, 1'b0, CODE_PAIRING, "disabled channel paired with a named one");
      expect_commit(4'b0100, 1'b0, CODE_PAIRING, "partner of a disabled channel not named");
      expect_commit(4'b1100, 1'b0, CODE_OK, "disabled pair named");
      wait_no_pending("pairing");
      set_valid(2, 1'b0);
      expect_commit(4'b1100, 1'b0, CODE_OK, "disabled pair broken");
      wait_no_pending("pairing");
      set_channel(3, 1'b0, 3'd3, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b0, 0);
      expect_commit(4'b0001, 1'b0, CODE_PAIRING, "time-interval channel paired with a named one");
      expect_commit(4'b1001, 1'b0, CODE_OK, "time-interval pair named");
      wait_no_pending("pairing");
      set_valid(3, 1'b0);
      expect_commit(4'b1001, 1'b0, CODE_OK, "time-interval pair broken");
      wait_no_pending("pairing");
      set_channel(1, 1'b0, 3'd0, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b1, 1);
      expect_commit(4'b0010, 1'b0, CODE_OK, "channel paired with itself");
      wait_no_pending("pairing");
      set_valid(1, 1'b0);
      expect_commit(4'b0010, 1'b0, CODE_OK, "channel 1 off");
      wait_no_pending("pairing");

      // FTB, with channel 0 running
      expect_commit(4'b0000, 1'b1, CODE_OK, "globals with FTB unchanged");
      set_global(ADDR_FTB, 32'd96_000_001);
      expect_commit(4'b0000, 1'b1, CODE_FTB, "FTB change without the running channel");
      expect_commit(4'b0010, 1'b1, CODE_FTB, "FTB change naming a stopped channel");
      expect_commit(4'b0001, 1'b1, CODE_OK, "FTB change naming the running channel");
      wait_no_pending("ftb");
      expect_read(channel_address(0, OFFSET_FTB_ACTIVE), 32'd96_000_001, 1'b0, "FTB_ACTIVE of the switched channel");
      expect_read(channel_address(1, OFFSET_FTB_ACTIVE), 32'd96_000_000, 1'b0, "FTB_ACTIVE of a channel not named");
      expect_read(ADDR_FTB + GLOBALS_ACTIVE, 32'd96_000_001, 1'b0, "active FTB");

      // ROOM
      env.hold_marker[0] = 1'b1;
      env.fin_unreserved = 6'd29;
      expect_commit(4'b0011, 1'b0, CODE_ROOM, "four entries wanted, three free");
      expect_commit(4'b0001, 1'b0, CODE_OK, "two entries wanted, three free");
      wait_cycles(20);
      expect_read(ADDR_FIN_ROOM, 32'h0000_0203, 1'b0, "FIN_ROOM with two reserved");
      expect_commit(4'b0010, 1'b0, CODE_ROOM, "two entries wanted, one left");
      env.fin_unreserved = 6'd28;
      env.hold_marker[1] = 1'b1;
      expect_commit(4'b0010, 1'b0, CODE_OK, "two entries wanted, two left");
      wait_cycles(20);
      expect_read(ADDR_FIN_ROOM, 32'h0000_0404, 1'b0, "FIN_ROOM with four reserved");
      expect_commit(4'b0000, 1'b1, CODE_OK, "globals alone need no room");

      // first failing rule wins
      set_channel(2, 1'b1, 3'd7, 0, 0, 0, 0, 0, 0);
      expect_commit(4'b0101, 1'b0, CODE_OVERLAP, "overlap before mode");
      set_channel(3, 1'b1, 3'd0, 95, 10, 0, 1000, 1, 4);
      expect_commit(4'b1100, 1'b0, CODE_MODE, "mode before range");
      set_global(ADDR_FTB, 32'd0);
      expect_commit(4'b0100, 1'b1, CODE_MODE, "mode before global range");
      set_channel(2, 1'b1, 3'd0, 960, 10, 32'hFFFF_0000, 1000, 1, 4);
      expect_commit(4'b1100, 1'b0, CODE_RANGE, "range before span");
      set_channel(3, 1'b0, 3'd0, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b1, 1);
      expect_commit(4'b1100, 1'b0, CODE_SPAN, "span before pairing");
      set_global(ADDR_FTB, 32'd96_000_002);
      expect_commit(4'b1000, 1'b1, CODE_PAIRING, "pairing before FTB");
      set_valid(3, 1'b0);
      set_valid(2, 1'b0);
      expect_commit(4'b1100, 1'b1, CODE_FTB, "FTB before room");
      expect_commit(4'b1100, 1'b0, CODE_ROOM, "room");
      set_global(ADDR_FTB, 32'd96_000_001);
      env.fin_unreserved = 6'd0;
      env.let_marker(0, cycle + 3);
      env.let_marker(1, cycle + 3);
      wait_no_pending("priority");
      expect_read(ADDR_FIN_ROOM, 32'h0000_0020, 1'b0, "FIN_ROOM after every release");
    endtask

    // Reservations come back when the reserved job's result leaves kt_fin, each queue entry is
    // counted once, and a channel waits for the gate reservation of its last commit.
    task test_room_at_retirement();
      quiet_env();
      env.job_percent = 100;
      env.hold_retire = 1'b1;
      for (int ch = 0; ch < NUM_CH; ch++) set_valid(ch, 1'b0);
      expect_commit(4'b1111, 1'b0, CODE_OK, "four channels stopped");
      wait_no_pending("four channels stopped");
      wait_cycles(20);
      expect_read(ADDR_FIN_ROOM, 32'h0000_041C, 1'b0, "four reserved jobs held, reservations kept");
      expect_commit(4'b0001, 1'b0, CODE_ROOM, "channel 0 while its reserved job is held");
      env.let_retire(0, cycle + 1);
      wait_cycles(10);
      expect_read(ADDR_FIN_ROOM, 32'h0000_031D, 1'b0, "one reserved job retired");
      env.let_retire(1, cycle + 1);
      wait_cycles(10);

      // Entries of reserved jobs count once: 26 + 2 + 4 fits although only 4 entries are free.
      env.fin_unreserved = 6'd26;
      wait_cycles(2);
      expect_read(ADDR_FIN_ROOM, 32'h0000_0204, 1'b0, "26 unreserved and two reserved jobs");
      expect_commit(4'b0011, 1'b0, CODE_OK, "two channels beside two held reserved jobs");
      wait_no_pending("two channels");
      wait_cycles(20);
      expect_read(ADDR_FIN_ROOM, 32'h0000_0402, 1'b0, "four reserved jobs held again");
      expect_commit(4'b0100, 1'b0, CODE_ROOM, "channel 2 while its reserved job is held");
      env.fin_unreserved = 6'd24;
      env.let_retire(-1, cycle + 1);
      wait_cycles(20);

      // four channels at full load
      expect_read(ADDR_FIN_ROOM, 32'h0000_0008, 1'b0, "24 unreserved jobs in flight");
      expect_commit(4'b1111, 1'b0, CODE_OK, "four channels with 24 unreserved jobs in flight");
      wait_no_pending("four channels at full load");
      env.let_retire(-1, cycle + 30);
      wait_cycles(60);
      env.fin_unreserved = 6'd25;
      wait_cycles(2);
      expect_read(ADDR_FIN_ROOM, 32'h0000_0007, 1'b0, "25 unreserved jobs in flight");
      expect_commit(4'b1111, 1'b0, CODE_ROOM, "four channels with 25 unreserved jobs in flight");
      expect_commit(4'b0111, 1'b0, CODE_OK, "three channels with 25 unreserved jobs in flight");
      wait_no_pending("three channels");
      env.let_retire(-1, cycle + 1);
      env.hold_retire = 1'b0;
      env.fin_unreserved = 6'd0;
      wait_cycles(20);
      expect_read(ADDR_FIN_ROOM, 32'h0000_0020, 1'b0, "FIN_ROOM after every retirement");
      env.job_percent = 0;
      set_valid(0, 1'b1);
      expect_commit(4'b0001, 1'b0, CODE_OK, "channel 0 running again");
      wait_no_pending("channel 0 running again");
    endtask

    // Shadow checks of kt_regs_check beyond the plain ranges. SPAN refuses a time interval
    // holdoff above S + TIMEOUT of the schedule the channel follows, because such a measurement
    // can never pair.
    task test_check_rules();
      quiet_env();

      // B is armed on A's ticks, as PAIRING asks
      set_channel(3, 1'b1, 3'd0, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b1, 2);
      set_channel(2, 1'b1, 3'd3, 960, 10, 959, 1000, 1, 4, 1'b0, 1'b0, 3);
      expect_commit(4'b1100, 1'b0, CODE_OK, "time interval, HOLDOFF one below S");
      wait_no_pending("holdoff below S");
      set_channel(2, 1'b1, 3'd3, 960, 10, 960, 1000, 1, 4, 1'b0, 1'b0, 3);
      expect_commit(4'b1100, 1'b0, CODE_OK, "time interval, HOLDOFF equal to S");
      wait_no_pending("holdoff equal to S");
      set_channel(2, 1'b1, 3'd3, 960, 10, 1960, 1000, 1, 4, 1'b0, 1'b0, 3);
      expect_commit(4'b1100, 1'b0, CODE_OK, "time interval, HOLDOFF equal to S + TIMEOUT");
      wait_no_pending("holdoff at the limit");
      set_channel(2, 1'b1, 3'd3, 960, 10, 1961, 1000, 1, 4, 1'b0, 1'b0, 3);
      expect_commit(4'b1100, 1'b0, CODE_SPAN, "time interval, HOLDOFF one above S + TIMEOUT");
      set_channel(2, 1'b1, 3'd3, 96_000, 10, 48_000_000, 96_000_000, 1, 4, 1'b0, 1'b0, 3);
      expect_commit(4'b1100, 1'b0, CODE_OK, "time interval, 0.5 s holdoff at S = 1 ms");
      wait_no_pending("long holdoff");
      set_channel(2, 1'b1, 3'd3, 96_000, 10, 5_000_000, 1000, 1, 4, 1'b0, 1'b0, 3);
      expect_commit(4'b1100, 1'b0, CODE_SPAN, "time interval, HOLDOFF far above S + TIMEOUT");
      expect_commit(4'b0100, 1'b0, CODE_SPAN, "holdoff refused before the unnamed partner");
      set_channel(2, 1'b1, 3'd3, 95, 10, 5000, 1000, 1, 4, 1'b0, 1'b0, 3);
      expect_commit(4'b1100, 1'b0, CODE_RANGE, "range before the holdoff");

      // On its partner's schedule the limit takes the partner's S (2,000 here, own S 960). Such a
      // channel is then refused by PAIRING, because its B runs on its own schedule, so at the
      // limit the commit gets past SPAN and STREAM only.
      set_channel(3, 1'b1, 3'd0, 2000, 10, 0, 1000, 1, 4);
      set_channel(2, 1'b1, 3'd3, 960, 10, 3000, 1000, 1, 4, 1'b0, 1'b1, 3);
      expect_commit(4'b1100, 1'b0, CODE_PAIRING,
                    "time interval on the partner's schedule, at the limit");
      set_channel(2, 1'b1, 3'd3, 960, 10, 3001, 1000, 1, 4, 1'b0, 1'b1, 3);
      expect_commit(4'b1100, 1'b0, CODE_SPAN,
                    "time interval on the partner's schedule, one above the limit");
      set_channel(3, 1'b1, 3'd0, 960, 10, 0, 1000, 1, 4);

      // not checked: another mode and a disabled channel
      set_channel(2, 1'b1, 3'd0, 960, 10, 5000, 1000, 1, 4);
      expect_commit(4'b1100, 1'b0, CODE_OK, "reciprocal mode, HOLDOFF above S + TIMEOUT");
      wait_no_pending("holdoff in reciprocal mode");
      set_channel(2, 1'b0, 3'd3, 960, 10, 5000, 1000, 1, 4, 1'b0, 1'b0, 3);
      expect_commit(4'b1100, 1'b0, CODE_OK, "disabled time interval channel");
      wait_no_pending("disabled time interval channel");

      // a channel armed from its partner still needs its own S and G in range
      set_channel(2, 1'b1, 3'd4, 95, 11, 0, 1000, 1, 4, 1'b0, 1'b1, 3);
      expect_commit(4'b1100, 1'b0, CODE_RANGE, "pulse width on the partner's schedule, S = 95");
      set_channel(2, 1'b1, 3'd5, 96, 9, 0, 1000, 1, 4, 1'b0, 1'b1, 3);
      expect_commit(4'b1100, 1'b0, CODE_RANGE, "totalize gated by the partner, gate span 864");
      set_channel(2, 1'b1, 3'd5, 100, 10, 959_999_901, 1000, 1, 4, 1'b0, 1'b1, 3);
      expect_commit(4'b1100, 1'b0, CODE_SPAN, "totalize gated by the partner over the arm span");
      set_channel(2, 1'b1, 3'd4, 96, 10, 0, 1000, 1, 4, 1'b0, 1'b1, 3);
      expect_commit(4'b1100, 1'b0, CODE_OK, "pulse width on the partner's schedule");
      wait_no_pending("pulse width on the partner's schedule");
      set_channel(2, 1'b1, 3'd5, 96, 10, 0, 1000, 1, 4, 1'b0, 1'b1, 3);
      expect_commit(4'b1100, 1'b0, CODE_OK, "totalize gated by the partner");
      wait_no_pending("totalize gated by the partner");

      set_valid(2, 1'b0);
      set_valid(3, 1'b0);
      expect_commit(4'b1100, 1'b0, CODE_OK, "channels 2 and 3 off");
      wait_no_pending("check rules");

      // STREAM: pulse width makes three captures per tick, so it streams only from S = 288.
      // MODE comes first while pulse width is not built.
      set_channel(1, 1'b1, 3'd4, 287, 10, 0, 1000, 1, 4, 1'b1);
      expect_commit(4'b0010, 1'b0, MODES_BUILT[4] ? CODE_STREAM : CODE_MODE,
                    "pulse width streaming at S = 287");
      set_channel(1, 1'b1, 3'd4, 96, 10, 0, 1000, 1, 4, 1'b1);
      expect_commit(4'b0010, 1'b0, MODES_BUILT[4] ? CODE_STREAM : CODE_MODE,
                    "pulse width streaming at S = 96");
      set_channel(1, 1'b1, 3'd4, 96, 9, 0, 1000, 1, 4, 1'b1);
      expect_commit(4'b0010, 1'b0, MODES_BUILT[4] ? CODE_RANGE : CODE_MODE,
                    "pulse width with a gate span below 960, range before stream");
      set_channel(1, 1'b1, 3'd4, 100, 10, 959_999_901, 1000, 1, 4, 1'b1);
      expect_commit(4'b0010, 1'b0, MODES_BUILT[4] ? CODE_SPAN : CODE_MODE,
                    "pulse width streaming over the span, span before stream");
      set_channel(1, 1'b1, 3'd4, 288, 10, 0, 1000, 1, 4, 1'b1);
      expect_commit(4'b0010, 1'b0, MODES_BUILT[4] ? CODE_OK : CODE_MODE,
                    "pulse width streaming at S = 288");
      wait_no_pending("pulse width streaming");
      set_channel(1, 1'b1, 3'd4, 96, 10, 0, 1000, 1, 4, 1'b0);
      expect_commit(4'b0010, 1'b0, MODES_BUILT[4] ? CODE_OK : CODE_MODE,
                    "pulse width at S = 96 without streaming");
      wait_no_pending("pulse width without streaming");
      set_channel(1, 1'b0, 3'd4, 96, 10, 0, 1000, 1, 4, 1'b1);
      expect_commit(4'b0010, 1'b0, CODE_OK, "disabled pulse width channel streaming at S = 96");
      wait_no_pending("check rules");

      // STREAM on the partner's schedule takes the partner's S: gated totalize makes two
      // records per tick and pulse width three. Channel 2 follows channel 3, and its own S of 96
      // would fail both.
      set_channel(3, 1'b1, 3'd0, 191, 10, 0, 1000, 1, 4);
      set_channel(2, 1'b1, 3'd5, 96, 10, 0, 1000, 1, 4, 1'b1, 1'b1, 3);
      expect_commit(4'b1100, 1'b0, CODE_STREAM, "partner-gated totalize streaming, partner S = 191");
      set_channel(3, 1'b1, 3'd0, 192, 10, 0, 1000, 1, 4);
      expect_commit(4'b1100, 1'b0, CODE_PAIRING,
                    "partner-gated totalize streaming, partner S = 192, pairing after stream");
      set_channel(3, 1'b1, 3'd0, 960, 10, 0, 1000, 1, 4);
      expect_commit(4'b1100, 1'b0, CODE_OK, "partner-gated totalize streaming, partner S = 960");
      wait_no_pending("partner-gated totalize streaming");
      set_channel(3, 1'b1, 3'd0, 287, 10, 0, 1000, 1, 4);
      set_channel(2, 1'b1, 3'd4, 96, 10, 0, 1000, 1, 4, 1'b1, 1'b1, 3);
      expect_commit(4'b1100, 1'b0, CODE_STREAM, "partner-armed pulse width streaming, partner S = 287");
      set_channel(3, 1'b1, 3'd0, 288, 10, 0, 1000, 1, 4);
      expect_commit(4'b1100, 1'b0, CODE_OK, "partner-armed pulse width streaming, partner S = 288");
      wait_no_pending("partner-armed pulse width streaming");

      // B of a time interval pair never streams, in raw mode either, and the time interval
      // channel's shadow counts even when it is not named
      set_channel(3, 1'b1, 3'd3, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b0, 2);
      set_channel(2, 1'b1, 3'd0, 960, 10, 0, 1000, 1, 4, 1'b1, 1'b1, 3);
      expect_commit(4'b1100, 1'b0, CODE_STREAM, "time interval B streaming");
      expect_commit(4'b0100, 1'b0, CODE_STREAM, "time interval B streaming, A not named");
      set_channel(2, 1'b1, 3'd6, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b1, 3);
      expect_commit(4'b1100, 1'b0, CODE_STREAM, "time interval B in raw streaming mode");
      set_channel(2, 1'b1, 3'd0, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b1, 3);
      expect_commit(4'b1100, 1'b0, CODE_OK, "time interval B without streaming");
      wait_no_pending("time interval B");
      set_channel(3, 1'b0, 3'd3, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b0, 2);
      set_channel(2, 1'b1, 3'd0, 960, 10, 0, 1000, 1, 4, 1'b1);
      expect_commit(4'b1100, 1'b0, CODE_OK, "streaming partner of a disabled time interval channel");
      wait_no_pending("partner of a disabled time interval channel");

      set_valid(2, 1'b0);
      set_valid(3, 1'b0);
      expect_commit(4'b1100, 1'b0, CODE_OK, "channels 2 and 3 off after the stream rules");
      wait_no_pending("stream rules");
    endtask

    // settings of the moved-channel cases: a channel on its own schedule, and one armed from
    // its partner
    task set_own(int ch, bit [31:0] sample, bit [2:0] mode = 3'd0, int partner = -1);
      set_channel(ch, 1'b1, mode, sample, 10, 0, 1000, 1, 4, 1'b0, 1'b0, partner);
    endtask

    task set_follower(int ch, bit [2:0] mode, bit stream, int partner);
      set_channel(ch, 1'b1, mode, 960, 10, 0, 1000, 1, 4, stream, 1'b1, partner);
    endtask

    task all_off(string what);
      for (int ch = 0; ch < NUM_CH; ch++) set_valid(ch, 1'b0);
      expect_commit(4'b1111, 1'b0, CODE_OK, what);
      wait_no_pending(what);
    endtask

    // A channel that the commit moves to another partner and that streams in pulse width mode by
    // its active settings is held against S_m, the smallest own S of every channel linked to it by
    // pairings, active or shadow. The old rules alone would accept every refused commit here.
    task test_moved_rules();
      quiet_env();
      all_off("every channel off before the moved-channel rules");

      // channels 0 and 1 streaming pulse width on channel 2 (S = 288), channel 3 own at S = 96
      set_own(2, 288);
      set_own(3, 96);
      set_follower(0, 3'd4, 1'b1, 2);
      set_follower(1, 3'd4, 1'b1, 2);
      expect_commit(4'b1111, 1'b0, CODE_OK, "pulse width followers streaming on S = 288");
      wait_no_pending("pulse width followers");
      set_valid(2, 1'b0);
      set_follower(0, 3'd0, 1'b0, 3);
      set_follower(1, 3'd0, 1'b0, 3);
      expect_commit(4'b1111, 1'b0, CODE_STREAM, "streaming followers moved onto S = 96");
      set_follower(0, 3'd0, 1'b1, 3);
      expect_commit(4'b1111, 1'b0, CODE_STREAM,
                    "streaming followers moved onto S = 96, new mode streaming within its budget");
      expect_commit(4'b1100, 1'b0, CODE_PAIRING, "moved channels not named are left to PAIRING");
      set_own(2, 288);
      set_follower(0, 3'd4, 1'b0, 2);
      set_follower(1, 3'd4, 1'b0, 2);
      expect_commit(4'b0111, 1'b0, CODE_OK, "stream bits cleared on the old partner");
      wait_no_pending("stream bits cleared");
      set_valid(2, 1'b0);
      set_follower(0, 3'd0, 1'b0, 3);
      set_follower(1, 3'd0, 1'b0, 3);
      expect_commit(4'b1111, 1'b0, CODE_OK, "followers without stream bits moved onto S = 96");
      wait_no_pending("followers moved");
      all_off("every channel off after the first move");

      // k = 1: a streaming mode 0 follower may ride S = 96
      set_own(2, 288);
      set_own(3, 96);
      set_follower(0, 3'd0, 1'b1, 2);
      expect_commit(4'b1101, 1'b0, CODE_OK, "mode 0 follower streaming on S = 288");
      wait_no_pending("mode 0 follower");
      set_follower(0, 3'd0, 1'b1, 3);
      expect_commit(4'b1101, 1'b0, CODE_OK, "mode 0 follower streaming moved onto S = 96");
      wait_no_pending("mode 0 follower moved");
      all_off("every channel off after the mode 0 move");

      // the old partner's new shadow S counts, not only the new partner's
      set_own(2, 288);
      set_own(3, 288);
      set_follower(0, 3'd4, 1'b1, 2);
      expect_commit(4'b1101, 1'b0, CODE_OK, "pulse width follower streaming on S = 288");
      wait_no_pending("pulse width follower");
      set_own(2, 96);
      set_follower(0, 3'd4, 1'b1, 3);
      expect_commit(4'b1101, 1'b0, CODE_STREAM,
                    "pulse width follower moved onto S = 288 while its old partner goes to S = 96");
      set_own(2, 288);
      expect_commit(4'b1101, 1'b0, CODE_OK,
                    "pulse width follower moved onto S = 288, old partner kept at S = 288");
      wait_no_pending("pulse width follower moved");
      all_off("every channel off after the pulse width move");

      // Gate-by-partner totalize closes no gate on the schedule it rides and makes one record
      // per tick there, so no floor holds it.
      set_own(2, 960);
      set_own(3, 960);
      set_follower(0, 3'd5, 1'b1, 2);
      expect_commit(4'b1101, 1'b0, CODE_OK, "streaming gate-by-partner totalize on S = 960");
      wait_no_pending("gate-by-partner totalize");
      set_own(3, 96);
      set_follower(0, 3'd0, 1'b0, 3);
      expect_commit(4'b1101, 1'b0, CODE_OK,
                    "streaming gate-by-partner totalize moved onto S = 96");
      wait_no_pending("gate-by-partner totalize moved");
      all_off("every channel off after the totalize move");

      // streaming pulse width against the new partner's S of 287 and 288
      set_own(2, 960);
      set_own(3, 288);
      set_follower(0, 3'd4, 1'b1, 2);
      expect_commit(4'b1101, 1'b0, CODE_OK, "pulse width follower streaming on S = 960");
      wait_no_pending("pulse width on S = 960");
      set_own(3, 287);
      set_follower(0, 3'd4, 1'b0, 3);
      expect_commit(4'b1101, 1'b0, CODE_STREAM, "streaming pulse width moved onto S = 287");
      set_own(3, 288);
      expect_commit(4'b1101, 1'b0, CODE_OK, "streaming pulse width moved onto S = 288");
      wait_no_pending("pulse width moved onto S = 288");
      all_off("every channel off after the pulse width floor");

      // The new partner leaves its own partner, so the schedule it followed is linked through
      // its active copy.
      set_own(2, 288);
      set_own(3, 96);
      set_follower(0, 3'd4, 1'b1, 2);
      set_follower(1, 3'd0, 1'b0, 3);
      expect_commit(4'b1111, 1'b0, CODE_OK, "pulse width on channel 2, channel 1 on channel 3");
      wait_no_pending("chain");
      set_own(1, 288);
      set_valid(3, 1'b0);
      set_follower(0, 3'd4, 1'b1, 1);
      expect_commit(4'b1111, 1'b0, CODE_STREAM,
                    "moved onto a partner that leaves its own, stopping at S = 96");
      set_own(3, 288);
      expect_commit(4'b1111, 1'b0, CODE_STREAM,
                    "moved onto a partner that leaves its own, whose active S is still 96");
      all_off("every channel off after the chain");

      // A follower that names itself in its shadow is refused by PAIRING, but STREAM comes
      // first, and there the schedule three links away counts.
      set_own(1, 288);
      set_follower(0, 3'd4, 1'b1, 1);
      expect_commit(4'b0011, 1'b0, CODE_OK, "pulse width follower streaming on channel 1");
      wait_no_pending("self-named follower");
      set_follower(0, 3'd4, 1'b1, 0);
      set_channel(1, 1'b1, 3'd0, 288, 10, 0, 1000, 1, 4, 1'b0, 1'b1, 2);
      set_channel(2, 1'b0, 3'd0, 288, 10, 0, 1000, 1, 4, 1'b0, 1'b1, 3);
      set_own(3, 96);
      expect_commit(4'b1111, 1'b0, CODE_STREAM, "schedule three links away at S = 96");
      set_own(3, 288);
      expect_commit(4'b1111, 1'b0, CODE_PAIRING, "schedule three links away at S = 288");
      all_off("every channel off after the long chain");

      // Channel 1's active copy at S = 96 is linked through channel 3's shadow, and its switch
      // to off falls in w - offset. From the cycle before w on, the commit sees it off.
      for (int offset = 0; offset <= 2; offset++) begin
        longint planned;
        set_own(2, 288);
        set_own(3, 288);
        set_own(1, 96);
        set_follower(0, 3'd4, 1'b1, 2);
        expect_commit(4'b1111, 1'b0, CODE_OK, "channel 1 own at S = 96 beside the pulse width pair");
        wait_no_pending("channel 1 own");
        set_valid(1, 1'b0);
        env.switch_delay_max = 100_000;
        env.hold_marker[1] = 1'b1;
        expect_commit(4'b0010, 1'b0, CODE_OK, "channel 1 stopped, its switch held");
        set_follower(0, 3'd0, 1'b0, 3);
        set_own(3, 288, 3'd3, 1);
        @(negedge vif.clk);
        #2;
        planned = cycle + 6;
        env.switch_at[1] = planned - longint'(offset);
        commit_at(4'b1101, planned, (offset == 0) ? CODE_STREAM : CODE_PAIRING,
                  $sformatf("linked active S of 96 switched off in w - %0d", offset));
        env.let_marker(1, cycle + 1);
        env.switch_delay_max = 6;
        wait_no_pending("channel 1 stopped");
        set_follower(0, 3'd4, 1'b1, 2);
        set_own(3, 288);
        expect_commit(4'b1101, 1'b0, CODE_OK, "channel 3 unpaired again");
        wait_no_pending("channel 3 unpaired");
      end
      all_off("every channel off after the moved-channel rules");
    endtask

    // A COMMIT submitted now, back to back, completes 6 cycles later: setup, then the access
    // phase with its four wait states.
    task commit_at(bit [3:0] mask, longint planned, bit [3:0] code, string what);
      apb_request_t request;
      apb_response_t response;
      bit [31:0] value;
      bit err;
      request = request_of(1'b1, ADDR_COMMIT, {28'd0, mask}, 4'hF);
      request.gap = 0;
      transfer(request, response);
      check(response.cycle == planned, $sformatf("%s: COMMIT completed in cycle %0d, planned %0d",
                                                 what, response.cycle, planned));
      check(response.err == (code != CODE_OK),
            $sformatf("%s: COMMIT 0x%0h gave PSLVERR %b", what, mask, response.err));
      if (code != CODE_OK) begin
        read_reg(ADDR_COMMIT_ERR, value, err);
        check(value == 32'(code), $sformatf("%s: COMMIT_ERR %0d, expected %0d", what, value, code));
      end
    endtask

    // ROOM sees a return one cycle late: a gate reservation that kt_fin returns in the completing
    // cycle still refuses the commit, and one returned in the cycle before does not. The count of
    // unreserved jobs is the one of the completing cycle.
    task test_room_cycles();
      longint planned;
      quiet_env();
      env.job_percent = 100;
      env.hold_retire = 1'b1;
      set_valid(0, 1'b0);
      expect_commit(4'b0001, 1'b0, CODE_OK, "channel 0 stopped, its job held");
      wait_no_pending("channel 0 stopped");
      wait_cycles(20);

      @(negedge vif.clk);
      #2;
      planned = cycle + 6;
      env.let_retire(0, planned);
      commit_at(4'b0001, planned, CODE_ROOM, "gate reservation returned in the completing cycle");
      wait_cycles(10);
      expect_read(ADDR_FIN_ROOM, 32'h0000_0020, 1'b0, "FIN_ROOM after the return");

      expect_commit(4'b0001, 1'b0, CODE_OK, "channel 0 stopped again, its job held");
      wait_no_pending("channel 0 stopped again");
      wait_cycles(20);
      @(negedge vif.clk);
      #2;
      planned = cycle + 6;
      env.let_retire(0, planned - 1);
      commit_at(4'b0001, planned, CODE_OK, "gate reservation returned the cycle before");
      wait_no_pending("commit after the return");
      env.let_retire(-1, cycle + 1);
      env.hold_retire = 1'b0;
      env.job_percent = 0;
      wait_cycles(80);
      expect_read(ADDR_FIN_ROOM, 32'h0000_0020, 1'b0, "FIN_ROOM with nothing held");

      // 25 unreserved jobs, of which one leaves in the cycle after completion and then in the
      // completing cycle. Four channels need 24 or fewer.
      env.fin_unreserved = 6'd25;
      for (int ch = 0; ch < NUM_CH; ch++) set_valid(ch, 1'b0);
      @(negedge vif.clk);
      #2;
      planned = cycle + 6;
      env.unreserved_at = planned + 1;
      env.unreserved_to = 6'd24;
      commit_at(4'b1111, planned, CODE_ROOM, "25th unreserved job leaving the cycle after");
      env.fin_unreserved = 6'd25;
      wait_cycles(4);
      @(negedge vif.clk);
      #2;
      planned = cycle + 6;
      env.unreserved_at = planned;
      env.unreserved_to = 6'd24;
      commit_at(4'b1111, planned, CODE_OK, "25th unreserved job leaving in the completing cycle");
      wait_no_pending("four channels beside 24 unreserved jobs");
      env.unreserved_at = -1;
      env.fin_unreserved = 6'd0;
      wait_cycles(20);
      set_valid(0, 1'b1);
      expect_commit(4'b0001, 1'b0, CODE_OK, "channel 0 running after the room cycles");
      wait_no_pending("channel 0 running after the room cycles");
    endtask

    // PAIRING on the partners of time interval and ratio channels, and the 10 s limit of SPAN on
    // the channel's own S whatever its arm source
    task test_pairing_rules();
      quiet_env();

      // a channel that is its own partner
      set_valid(0, 1'b0);
      set_channel(1, 1'b1, 3'd3, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b0, 1);
      expect_commit(4'b0010, 1'b0, CODE_PAIRING, "time interval channel that is its own partner");
      set_channel(1, 1'b1, 3'd2, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b0, 1);
      expect_commit(4'b0010, 1'b0, CODE_PAIRING, "ratio channel that is its own partner");
      set_channel(1, 1'b1, 3'd3, 960, 10, 5000, 1000, 1, 4, 1'b0, 1'b0, 1);
      expect_commit(4'b0010, 1'b0, CODE_SPAN, "own partner, span before pairing");
      set_channel(1, 1'b0, 3'd3, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b0, 1);
      expect_commit(4'b0010, 1'b0, CODE_OK, "disabled time interval channel that is its own partner");
      wait_no_pending("disabled own partner");

      // B on its own schedule, or armed from a third channel
      set_channel(1, 1'b1, 3'd3, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b0, 0);
      set_channel(0, 1'b1, 3'd0, 960, 10, 0, 1000, 1, 4);
      expect_commit(4'b0011, 1'b0, CODE_PAIRING, "time interval B on its own schedule");
      set_channel(1, 1'b1, 3'd2, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b0, 0);
      expect_commit(4'b0011, 1'b0, CODE_PAIRING, "ratio B on its own schedule");
      set_channel(2, 1'b1, 3'd0, 960, 10, 0, 1000, 1, 4);
      set_channel(0, 1'b1, 3'd0, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b1, 2);
      expect_commit(4'b0111, 1'b0, CODE_PAIRING, "ratio B armed from a third channel");
      set_channel(1, 1'b1, 3'd2, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b1, 0);
      set_channel(0, 1'b1, 3'd0, 960, 10, 0, 1000, 1, 4);
      expect_commit(4'b0011, 1'b0, CODE_PAIRING, "ratio channel on its partner's schedule");

      // accepted: B armed from A, and a disabled B
      set_channel(1, 1'b1, 3'd3, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b0, 0);
      set_channel(0, 1'b1, 3'd0, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b1, 1);
      expect_commit(4'b0011, 1'b0, CODE_OK, "time interval B armed from A");
      wait_no_pending("time interval pair");
      set_channel(1, 1'b1, 3'd2, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b0, 0);
      expect_commit(4'b0011, 1'b0, CODE_OK, "ratio B armed from A");
      wait_no_pending("ratio pair");
      set_channel(0, 1'b0, 3'd0, 960, 10, 0, 1000, 1, 4);
      expect_commit(4'b0011, 1'b0, CODE_PAIRING, "ratio channel with a disabled B");
      set_channel(1, 1'b1, 3'd3, 960, 10, 0, 1000, 1, 4, 1'b0, 1'b0, 0);
      expect_commit(4'b0011, 1'b0, CODE_OK, "time interval channel with a disabled B");
      wait_no_pending("disabled B");

      // The 10 s limit takes the channel's own S even on its partner's schedule: 96,000,000 +
      // 800,000,000 + 64,000,001 is one above it, while the partner's S of 960 would pass.
      set_valid(1, 1'b0);
      set_channel(2, 1'b1, 3'd0, 960, 10, 0, 1000, 1, 4);
      set_channel(3, 1'b1, 3'd0, 96_000_000, 1, 64_000_001, 800_000_000, 1, 4, 1'b0, 1'b1, 2);
      expect_commit(4'b1100, 1'b0, CODE_SPAN, "own S over the arm span on the partner's schedule");
      set_channel(3, 1'b1, 3'd0, 96_000_000, 1, 64_000_000, 800_000_000, 1, 4, 1'b0, 1'b1, 2);
      expect_commit(4'b1100, 1'b0, CODE_OK, "own S at the arm span on the partner's schedule");
      wait_no_pending("own S at the arm span");

      for (int ch = 0; ch < NUM_CH; ch++) set_valid(ch, 1'b0);
      expect_commit(4'b1111, 1'b0, CODE_OK, "every channel off after the pairing rules");
      wait_no_pending("pairing rules");
    endtask

    task test_lock_and_disjoint();
      quiet_env();
      for (int ch = 0; ch < NUM_CH; ch++) env.hold_marker[ch] = 1'b1;
      expect_write(ADDR_STATUS, 32'hFFFF_FFFF, 1'b0, "STATUS clear");
      expect_commit(4'b0001, 1'b0, CODE_OK, "commit A on channel 0");
      expect_commit(4'b0010, 1'b0, CODE_OK, "commit B on channel 1");
      expect_commit(4'b1100, 1'b0, CODE_OK, "commit C on channels 2 and 3");
      expect_commit(4'b0001, 1'b0, CODE_OVERLAP, "commit on channel 0 while A is pending");
      expect_read(ADDR_PENDING, 32'hF, 1'b0, "three commits pending");
      expect_read(channel_address(2, OFFSET_STATE), 32'h2, 1'b0, "STATE pending, stopped");
      expect_read(channel_address(0, OFFSET_STATE), 32'h3, 1'b0, "STATE pending, running");

      // shadow lock
      expect_write(channel_address(2, OFFSET_SAMPLE), 32'd5000, 1'b1, "locked SAMPLE");
      expect_write(channel_address(3, OFFSET_CFG), 32'h1, 1'b1, "locked CFG");
      expect_read(channel_address(2, OFFSET_SAMPLE), 32'd960, 1'b0, "locked SAMPLE unchanged");
      expect_write(ADDR_CAL_INTERVAL, 32'd1234, 1'b0, "globals are never locked");
      expect_read(ADDR_CAL_INTERVAL, 32'd1234, 1'b0, "global shadow written");

      // B completes alone
      env.let_marker(1, cycle + 2);
      wait_cycles(30);
      expect_read(ADDR_PENDING, 32'hD, 1'b0, "B complete");
      expect_read(ADDR_STATUS, 32'h1, 1'b0, "COMMIT_DONE after B");
      expect_write(ADDR_STATUS, 32'h1, 1'b0, "COMMIT_DONE clear");
      expect_write(channel_address(1, OFFSET_SAMPLE), 32'd960, 1'b0, "channel 1 unlocked");

      // C is pending on both channels until its last marker
      env.let_marker(2, cycle + 2);
      wait_cycles(30);
      expect_read(ADDR_PENDING, 32'hD, 1'b0, "C waits for channel 3");
      expect_read(ADDR_STATUS, 32'h0, 1'b0, "no COMMIT_DONE before C completes");
      expect_write(channel_address(2, OFFSET_SAMPLE), 32'd5000, 1'b1, "channel 2 locked until C completes");
      env.let_marker(3, cycle + 2);
      wait_cycles(30);
      expect_read(ADDR_PENDING, 32'h1, 1'b0, "C complete");
      expect_read(ADDR_STATUS, 32'h1, 1'b0, "COMMIT_DONE after C");
      expect_write(channel_address(2, OFFSET_SAMPLE), 32'd960, 1'b0, "channel 2 unlocked");

      // two commits completing in one cycle
      expect_write(ADDR_STATUS, 32'h1, 1'b0, "COMMIT_DONE clear");
      env.hold_marker[1] = 1'b1;
      expect_commit(4'b0010, 1'b0, CODE_OK, "commit D on channel 1");
      wait_cycles(20);
      env.let_marker(0, cycle + 5);
      env.let_marker(1, cycle + 5);
      wait_cycles(30);
      expect_read(ADDR_PENDING, 32'h0, 1'b0, "A and D complete together");
      expect_read(ADDR_STATUS, 32'h1, 1'b0, "COMMIT_DONE after A and D");
      expect_write(ADDR_STATUS, 32'h1, 1'b0, "COMMIT_DONE clear");
      quiet_env();
    endtask

    task test_status();
      quiet_env();
      expect_write(ADDR_STATUS, 32'hFFFF_FFFF, 1'b0, "STATUS clear");
      read_with(4'b0100, 1'b0, '0);
      expect_read(ADDR_STATUS, 32'h0000_0400, 1'b0, "NO_SIGNAL[2] set");

      // set wins over a clear in the same cycle
      begin
        apb_request_t request;
        apb_response_t response;
        request = request_of(1'b1, ADDR_STATUS, 32'h0000_0400, 4'hF);
        request.no_signal_in_access = 4'b0100;
        transfer(request, response);
        check(!response.err, "STATUS write");
        expect_read(ADDR_STATUS, 32'h0000_0400, 1'b0, "NO_SIGNAL[2] set and cleared in one cycle");
        request = request_of(1'b1, ADDR_STATUS, 32'h0000_0020, 4'hF);
        request.result_in_access = 1'b1;
        request.result = make_result(1, 7);
        transfer(request, response);
        expect_read(ADDR_STATUS, 32'h0000_0420, 1'b0, "RESULT[1] set by a result in the clearing cycle");
      end

      // strobes select the bytes cleared
      expect_write(ADDR_STATUS, 32'hFFFF_FFFF, 1'b0, "STATUS clear without byte 1", 4'b1101);
      expect_read(ADDR_STATUS, 32'h0000_0400, 1'b0, "byte 1 kept");
      expect_write(ADDR_STATUS, 32'hFFFF_FFFF, 1'b0, "STATUS clear byte 1", 4'b0010);
      expect_read(ADDR_STATUS, 32'h0000_0000, 1'b0, "STATUS clear");

      // a global-only commit completes at once
      expect_commit(4'b0000, 1'b1, CODE_OK, "globals alone");
      expect_read(ADDR_STATUS, 32'h0000_0001, 1'b0, "COMMIT_DONE after a global-only commit");
      expect_write(ADDR_STATUS, 32'h0000_0001, 1'b0, "COMMIT_DONE clear");
    endtask

    task test_irq();
      quiet_env();
      expect_write(ADDR_STATUS, 32'hFFFF_FFFF, 1'b0, "STATUS clear");
      expect_write(ADDR_IRQ_EN, 32'h0000_0001, 1'b0, "COMMIT_DONE enabled");
      wait_cycles(2);
      check(vif.irq === 1'b0, "irq_o low with STATUS clear");
      expect_commit(4'b0000, 1'b1, CODE_OK, "globals alone");
      wait_cycles(2);
      check(vif.irq === 1'b1, "irq_o after COMMIT_DONE");
      read_with(4'b1000, 1'b0, '0);
      expect_write(ADDR_STATUS, 32'h0000_0001, 1'b0, "COMMIT_DONE clear");
      wait_cycles(2);
      check(vif.irq === 1'b0, "irq_o with only a disabled bit set");
      expect_write(ADDR_IRQ_EN, 32'h0000_0800, 1'b0, "NO_SIGNAL[3] enabled");
      wait_cycles(2);
      check(vif.irq === 1'b1, "irq_o when the enable follows the status");
      expect_write(ADDR_IRQ_EN, 32'h0, 1'b0, "enables off");
      wait_cycles(2);
      check(vif.irq === 1'b0, "irq_o with every enable off");
      expect_write(ADDR_STATUS, 32'hFFFF_FFFF, 1'b0, "STATUS clear");
    endtask

    task test_windows();
      bit [511:0] first;
      bit [511:0] second;
      bit [511:0] third;
      bit [511:0] other;
      quiet_env();
      first = make_result(1, 11);
      second = make_result(1, 22);
      third = make_result(1, 33);
      other = make_result(2, 44);

      read_with(4'b0000, 1'b1, first);
      expect_read(channel_address(1, OFFSET_RESULT), first[31:0], 1'b0, "word 0 of the first result");
      for (int word = 1; word < 16; word++) begin
        expect_read(channel_address(1, OFFSET_RESULT + 4 * word), first[word*32+:32], 1'b0,
                    "first result");
      end

      // a new result does not reach the buffer until word 0 is read again
      read_with(4'b0000, 1'b1, second);
      for (int word = 1; word < 16; word++) begin
        expect_read(channel_address(1, OFFSET_RESULT + 4 * word), first[word*32+:32], 1'b0,
                    "buffer keeps the first result");
      end
      expect_read(channel_address(1, OFFSET_RESULT), second[31:0], 1'b0, "word 0 of the second result");
      for (int word = 1; word < 16; word++) begin
        expect_read(channel_address(1, OFFSET_RESULT + 4 * word), second[word*32+:32], 1'b0,
                    "second result");
      end

      // a result that lands with the read of word 0
      begin
        apb_request_t request;
        apb_response_t response;
        request = request_of(1'b0, channel_address(1, OFFSET_RESULT), '0, '0);
        request.result_in_access = 1'b1;
        request.result = third;
        transfer(request, response);
        check(response.rdata == second[31:0] && !response.err,
              "word 0 read in the cycle of a new result gives the old one");
      end
      for (int word = 1; word < 16; word++) begin
        expect_read(channel_address(1, OFFSET_RESULT + 4 * word), second[word*32+:32], 1'b0,
                    "buffer holds the previous result");
      end
      expect_read(channel_address(1, OFFSET_RESULT), third[31:0], 1'b0, "word 0 of the third result");
      expect_read(channel_address(1, OFFSET_RESULT + 'h3C), third[511:480], 1'b0, "third result");

      // channels have their own buffers
      read_with(4'b0000, 1'b1, other);
      expect_read(channel_address(2, OFFSET_RESULT + 'h14), 32'd0, 1'b0, "channel 2 buffer before its word 0");
      expect_read(channel_address(2, OFFSET_RESULT), other[31:0], 1'b0, "channel 2 word 0");
      expect_read(channel_address(2, OFFSET_RESULT + 'h14), other[191:160], 1'b0, "channel 2 word 5");
      expect_read(channel_address(1, OFFSET_RESULT + 'h14), third[191:160], 1'b0, "channel 1 word 5");
      expect_read(ADDR_STATUS, 32'h0000_0060, 1'b0, "RESULT[1] and RESULT[2]");
      expect_write(ADDR_STATUS, 32'hFFFF_FFFF, 1'b0, "STATUS clear");
    endtask

    // ring and calibration state read straight from the ports, and the tails driven out
    task test_live_registers();
      quiet_env();
      env.cal_calibrated = 4'b1010;
      env.cal_bank = 4'b0110;
      env.cal_failed = 4'b0001;
      env.cal_outcome = 3'd5;
      env.cal_channel = 2'd2;
      env.cal_busy = 1'b1;
      env.ring_head = {32'h0000_3000, 32'h0000_0100};
      env.ring_lost = {32'd7, 32'd123_456};
      env.ring_old_head = {32'h00AB_CDE0, 32'h0000_0FF0};
      wait_cycles(2);
      expect_read(ADDR_CAL_STATUS, 32'h0012_516A, 1'b0, "CAL_STATUS fields");
      expect_read(ADDR_STREAM_HEAD, 32'h0000_0100, 1'b0, "STREAM_HEAD");
      expect_read(ADDR_STREAM_LOST, 32'd123_456, 1'b0, "STREAM_LOST");
      expect_read(ADDR_STREAM_OLD_HEAD, 32'h0000_0FF0, 1'b0, "STREAM_OLD_HEAD");
      expect_read(ADDR_RESULT_HEAD, 32'h0000_3000, 1'b0, "RESULT_HEAD");
      expect_read(ADDR_RESULT_LOST, 32'd7, 1'b0, "RESULT_LOST");
      expect_read(ADDR_RESULT_OLD_HEAD, 32'h00AB_CDE0, 1'b0, "RESULT_OLD_HEAD");
      expect_write(ADDR_CAL_STATUS, 32'h0, 1'b1, "CAL_STATUS is read-only");
      expect_write(ADDR_STREAM_HEAD, 32'h0, 1'b1, "STREAM_HEAD is read-only");
      expect_write(ADDR_RESULT_LOST, 32'h0, 1'b1, "RESULT_LOST is read-only");
      env.cal_calibrated = 4'b0101;
      env.cal_busy = 1'b0;
      env.cal_outcome = 3'd1;
      wait_cycles(1);
      expect_read(ADDR_CAL_STATUS, 32'h0002_1165, 1'b0, "CAL_STATUS follows its port");

      expect_write(ADDR_STREAM_TAIL, 32'h0000_1230, 1'b0, "STREAM_TAIL");
      expect_write(ADDR_RESULT_TAIL, 32'hFFFF_FFC0, 1'b0, "RESULT_TAIL");
      wait_cycles(1);
      check(vif.ring_tail[0] == 32'h0000_1230 && vif.ring_tail[1] == 32'hFFFF_FFC0,
            "ring_tail_o after the tail writes");
      expect_write(ADDR_STREAM_TAIL, 32'h0000_0000, 1'b0, "STREAM_TAIL low byte only", 4'b0001);
      expect_read(ADDR_STREAM_TAIL, 32'h0000_1200, 1'b0, "STREAM_TAIL after a byte write");
    endtask

    // a global commit that changes a ring's base, size or enable clears that ring's tail only
    task test_ring_change();
      bit [31:0] ftb;
      bit err;
      quiet_env();
      // the running channels keep FTB as it is active, so FTB cannot refuse these commits
      read_reg(ADDR_FTB + GLOBALS_ACTIVE, ftb, err);
      check(!err, "active FTB read");
      set_global(ADDR_FTB, ftb);
      set_global(ADDR_STREAM_BASE, 32'h0010_0000);
      set_global(ADDR_STREAM_SIZE, 32'd12);
      set_global(ADDR_RESULT_BASE, 32'h0020_0000);
      set_global(ADDR_RESULT_SIZE, 32'd12);
      set_global(ADDR_DMA_CTRL, 32'd3);
      expect_commit(4'b0000, 1'b1, CODE_OK, "rings enabled");
      expect_read(ADDR_STREAM_TAIL, 32'd0, 1'b0, "STREAM_TAIL after the rings move");
      expect_read(ADDR_RESULT_TAIL, 32'd0, 1'b0, "RESULT_TAIL after the rings move");

      // no change
      expect_write(ADDR_STREAM_TAIL, 32'h0000_0340, 1'b0, "STREAM_TAIL");
      expect_write(ADDR_RESULT_TAIL, 32'h0000_07C0, 1'b0, "RESULT_TAIL");
      set_global(ADDR_STREAM_WM, 32'd1024);
      expect_commit(4'b0000, 1'b1, CODE_OK, "watermark only");
      expect_read(ADDR_STREAM_TAIL, 32'h0000_0340, 1'b0, "STREAM_TAIL kept by a watermark change");
      expect_read(ADDR_RESULT_TAIL, 32'h0000_07C0, 1'b0, "RESULT_TAIL kept by a watermark change");
      set_global(ADDR_STREAM_BASE, 32'h0030_0000);
      expect_commit(4'b0001, 1'b0, CODE_OK, "new ring base without the global bit");
      wait_no_pending("ring change");
      expect_read(ADDR_STREAM_TAIL, 32'h0000_0340, 1'b0, "STREAM_TAIL kept without the global bit");
      set_global(ADDR_FTB, 32'd0);
      expect_commit(4'b0000, 1'b1, CODE_RANGE, "refused global commit");
      expect_read(ADDR_STREAM_TAIL, 32'h0000_0340, 1'b0, "STREAM_TAIL kept by a refused commit");
      set_global(ADDR_FTB, ftb);

      // base, size and enable, one ring at a time
      expect_commit(4'b0000, 1'b1, CODE_OK, "stream base");
      check(vif.ring_tail[0] == 32'd0 && vif.ring_tail[1] == 32'h0000_07C0,
            $sformatf("ring_tail_o 0x%0h after a stream base change", vif.ring_tail));
      expect_read(ADDR_STREAM_TAIL, 32'd0, 1'b0, "STREAM_TAIL after a base change");
      expect_read(ADDR_RESULT_TAIL, 32'h0000_07C0, 1'b0, "RESULT_TAIL kept by a stream change");
      expect_write(ADDR_STREAM_TAIL, 32'h0000_0100, 1'b0, "STREAM_TAIL");
      set_global(ADDR_RESULT_SIZE, 32'd13);
      expect_commit(4'b0000, 1'b1, CODE_OK, "result size");
      expect_read(ADDR_RESULT_TAIL, 32'd0, 1'b0, "RESULT_TAIL after a size change");
      expect_read(ADDR_STREAM_TAIL, 32'h0000_0100, 1'b0, "STREAM_TAIL kept by a result change");
      expect_write(ADDR_RESULT_TAIL, 32'h0000_0040, 1'b0, "RESULT_TAIL");
      set_global(ADDR_DMA_CTRL, 32'd1);
      expect_commit(4'b0000, 1'b1, CODE_OK, "result ring disabled");
      expect_read(ADDR_RESULT_TAIL, 32'd0, 1'b0, "RESULT_TAIL after the enable bit drops");
      expect_read(ADDR_STREAM_TAIL, 32'h0000_0100, 1'b0, "STREAM_TAIL kept by the result enable");
      expect_write(ADDR_RESULT_TAIL, 32'h0000_0080, 1'b0, "RESULT_TAIL");
      set_global(ADDR_DMA_CTRL, 32'd2);
      expect_commit(4'b0000, 1'b1, CODE_OK, "both enable bits flip");
      expect_read(ADDR_STREAM_TAIL, 32'd0, 1'b0, "STREAM_TAIL after its enable bit drops");
      expect_read(ADDR_RESULT_TAIL, 32'd0, 1'b0, "RESULT_TAIL after its enable bit rises");

      // a shadow change undone before the commit is no change
      expect_write(ADDR_STREAM_TAIL, 32'h0000_0200, 1'b0, "STREAM_TAIL");
      set_global(ADDR_STREAM_SIZE, 32'd14);
      set_global(ADDR_STREAM_SIZE, 32'd12);
      expect_commit(4'b0000, 1'b1, CODE_OK, "stream size written back");
      expect_read(ADDR_STREAM_TAIL, 32'h0000_0200, 1'b0, "STREAM_TAIL kept");

      set_global(ADDR_STREAM_BASE, 32'h0);
      set_global(ADDR_RESULT_BASE, 32'h0);
      set_global(ADDR_RESULT_SIZE, 32'd12);
      set_global(ADDR_STREAM_WM, 32'd2048);
      set_global(ADDR_DMA_CTRL, 32'd0);
      expect_commit(4'b0000, 1'b1, CODE_OK, "rings back to their reset values");
    endtask

    // each status pulse sets its own bit, and a set wins over a clear in the same cycle
    task test_new_status();
      // pulse bits as the driver packs them: CAL_DONE, CAL_FAIL, ring_wm[1:0], ring_ovf[1:0],
      // DMA_ERR, with ring 0 the stream ring
      int bits[7] = '{STATUS_CAL_DONE, STATUS_CAL_FAIL, STATUS_RESULT_WM, STATUS_STREAM_WM,
                      STATUS_RESULT_OVF, STATUS_STREAM_OVF, STATUS_DMA_ERR};
      quiet_env();
      expect_write(ADDR_STATUS, 32'hFFFF_FFFF, 1'b0, "STATUS clear");
      for (int index = 0; index < 7; index++) begin
        env.pulse_once = 7'(1 << (6 - index));
        wait_cycles(2);
        expect_read(ADDR_STATUS, 32'(1) << bits[index], 1'b0,
                    $sformatf("STATUS bit %0d from its pulse", bits[index]));
        expect_write(ADDR_STATUS, 32'(1) << bits[index], 1'b0, "STATUS clear");
        expect_read(ADDR_STATUS, 32'h0, 1'b0, $sformatf("STATUS bit %0d cleared", bits[index]));
      end

      begin
        apb_request_t request;
        apb_response_t response;
        request = request_of(1'b1, ADDR_STATUS, 32'h0000_2000, 4'hF);
        request.pulses_in_access = 7'b0100000;
        transfer(request, response);
        expect_read(ADDR_STATUS, 32'h0000_2000, 1'b0, "CAL_FAIL set and cleared in one cycle");
        request = request_of(1'b1, ADDR_STATUS, 32'h0010_2000, 4'hF);
        request.pulses_in_access = 7'b0000001;
        transfer(request, response);
        expect_read(ADDR_STATUS, 32'h0010_0000, 1'b0, "DMA_ERR set and cleared in one cycle");
        expect_write(ADDR_STATUS, 32'hFFFF_FFFF, 1'b0, "STATUS clear");
      end

      // the interrupt of a calibration failure
      expect_write(ADDR_IRQ_EN, 32'h0000_2000, 1'b0, "CAL_FAIL enabled");
      wait_cycles(2);
      check(vif.irq === 1'b0, "irq_o low before CAL_FAIL");
      env.pulse_once = 7'b0100000;
      wait_cycles(3);
      check(vif.irq === 1'b1, "irq_o after CAL_FAIL");
      expect_write(ADDR_STATUS, 32'h0000_2000, 1'b0, "CAL_FAIL clear");
      wait_cycles(2);
      check(vif.irq === 1'b0, "irq_o after CAL_FAIL is cleared");
      expect_write(ADDR_IRQ_EN, 32'h0, 1'b0, "enables off");
    endtask

    // statistics results go to their own window and STATS bit
    task test_stats_window();
      bit [511:0] gate;
      bit [511:0] stats;
      bit [511:0] later;
      quiet_env();
      expect_write(ADDR_STATUS, 32'hFFFF_FFFF, 1'b0, "STATUS clear");
      gate = make_result(3, 51);
      stats = make_stats(3, 52);
      later = make_stats(3, 53);
      read_with(4'b0000, 1'b1, gate);
      read_with(4'b0000, 1'b1, stats);
      expect_read(ADDR_STATUS, 32'h0800_0080, 1'b0, "RESULT[3] and STATS[3]");
      expect_read(channel_address(3, OFFSET_RESULT), gate[31:0], 1'b0, "result window word 0");
      expect_read(channel_address(3, OFFSET_STATS), stats[31:0], 1'b0, "statistics window word 0");
      for (int word = 1; word < 16; word++) begin
        expect_read(channel_address(3, OFFSET_STATS + 4 * word), stats[word*32+:32], 1'b0,
                    "statistics window");
        expect_read(channel_address(3, OFFSET_RESULT + 4 * word), gate[word*32+:32], 1'b0,
                    "result window beside it");
      end

      // the statistics buffer is latched by its own word 0
      read_with(4'b0000, 1'b1, later);
      expect_read(channel_address(3, OFFSET_STATS + 'h10), stats[159:128], 1'b0,
                  "statistics buffer before its word 0");
      expect_read(channel_address(3, OFFSET_RESULT), gate[31:0], 1'b0, "result word 0 latches only results");
      expect_read(channel_address(3, OFFSET_STATS + 'h10), stats[159:128], 1'b0,
                  "statistics buffer after the result word 0");
      expect_read(channel_address(3, OFFSET_STATS), later[31:0], 1'b0, "statistics word 0 again");
      expect_read(channel_address(3, OFFSET_STATS + 'h10), later[159:128], 1'b0,
                  "statistics buffer after its word 0");
      expect_read(channel_address(0, OFFSET_STATS + 'h10), 32'd0, 1'b0, "channel 0 statistics empty");
      expect_write(ADDR_STATUS, 32'hFFFF_FFFF, 1'b0, "STATUS clear");
    endtask

    task test_reset();
      apb_request_t request;
      apb_response_t response;
      int id;
      quiet_env();

      // reset with a commit pending and status set
      env.hold_marker[0] = 1'b1;
      expect_commit(4'b0001, 1'b0, CODE_OK, "commit before reset");
      read_with(4'b0011, 1'b0, '0);
      expect_write(ADDR_IRQ_EN, 32'hFFFF_FFFF, 1'b0, "every enable");
      wait_cycles(3);
      check(vif.irq === 1'b1, "irq_o before reset");
      reset_pulse(3);
      quiet_env();
      expect_read(ADDR_PENDING, 32'd0, 1'b0, "PENDING after reset");
      expect_read(ADDR_EPOCH, 32'd0, 1'b0, "EPOCH after reset");
      expect_read(ADDR_STATUS, 32'd0, 1'b0, "STATUS after reset");
      expect_read(channel_address(0, OFFSET_ACTIVE), 32'h0, 1'b0, "active CFG after reset");
      check(vif.irq === 1'b0, "irq_o after reset");

      // a COMMIT write held through reset completes after it
      id = driver.submit(request_of(1'b1, ADDR_COMMIT, 32'h10, 4'hF));
      while (driver.phase != kt_regs_driver::ACCESS) @(negedge vif.clk);
      wait_cycles(1);
      reset_pulse(2);
      while (!(driver.responses.exists(id) && driver.responses[id].done)) @(negedge vif.clk);
      response = driver.responses[id];
      check(!response.err && response.waits >= COMMIT_WAIT, "COMMIT across reset accepted");
      check(response.cycle == released_cycle + 64'(COMMIT_WAIT),
            $sformatf("COMMIT across reset completed in cycle %0d, reset released in %0d",
                      response.cycle, released_cycle));
      expect_read(ADDR_EPOCH, 32'd1, 1'b0, "EPOCH after the commit across reset");

      // accesses in the first cycle after reset: set up during reset, completed after it
      request = request_of(1'b0, ADDR_ID, '0, '0);
      request.gap = 0;
      fork
        reset_pulse(4);
        begin
          wait_cycles(1);
          transfer(request, response);
        end
      join
      check(response.cycle == released_cycle && response.rdata == 32'h4B54_4943 && !response.err,
            $sformatf("read completed in cycle %0d, first cycle after reset %0d", response.cycle,
                      released_cycle));
      request = request_of(1'b1, channel_address(0, OFFSET_SAMPLE), 32'd1234, 4'hF);
      request.gap = 0;
      fork
        reset_pulse(4);
        begin
          wait_cycles(1);
          transfer(request, response);
        end
      join
      check(response.cycle == released_cycle && !response.err,
            $sformatf("write completed in cycle %0d, first cycle after reset %0d", response.cycle,
                      released_cycle));
      expect_read(channel_address(0, OFFSET_SAMPLE), 32'd1234, 1'b0, "write in the first cycle after reset");
      request = request_of(1'b1, ADDR_COMMIT, 32'h1, 4'hF);
      request.gap = 0;
      fork
        reset_pulse(4);
        begin
          wait_cycles(1);
          transfer(request, response);
        end
      join
      check(response.cycle == released_cycle + 64'(COMMIT_WAIT) && !response.err,
            $sformatf("COMMIT completed in cycle %0d, first cycle after reset %0d", response.cycle,
                      released_cycle));
      wait_no_pending("commit after reset");
      expect_read(channel_address(0, OFFSET_ACTIVE + OFFSET_SAMPLE), 32'd96_000, 1'b0,
                  "active SAMPLE from the shadow after reset");

      // an access abandoned at reset
      driver.hold_through_reset = 1'b0;
      id = driver.submit(request_of(1'b1, ADDR_COMMIT, 32'h10, 4'hF));
      while (driver.phase != kt_regs_driver::ACCESS) @(negedge vif.clk);
      reset_pulse(1);
      while (!(driver.responses.exists(id) && driver.responses[id].done)) @(negedge vif.clk);
      check(driver.responses[id].aborted, "COMMIT abandoned at reset");
      driver.hold_through_reset = 1'b1;
      expect_read(ADDR_EPOCH, 32'd0, 1'b0, "EPOCH after the abandoned COMMIT and reset");
    endtask

    task test_random(int requests);
      int resets;
      int changes_before;
      int moved_named_before;
      int moved_refused_before;
      changes_before = model.ring_changes;
      moved_named_before = model.moved_named;
      moved_refused_before = model.moved_refused;
      env.switch_delay_max = 40;
      env.marker_delay_max = 60;
      env.no_signal_per_mille = 4;
      env.result_per_mille = 8;
      env.fin_change_per_mille = 20;
      env.job_percent = 50;
      env.pulse_per_mille = 5;
      env.live_change_per_mille = 10;
      for (int ch = 0; ch < NUM_CH; ch++) env.hold_marker[ch] = 1'b0;
      for (int count = 0; count < requests; count++) begin
        void'(driver.submit(generator.next()));
        while (driver.queue.size() > 1) @(negedge vif.clk);
        if ($urandom_range(999, 0) == 0) begin
          fork
            reset_pulse($urandom_range(3, 1));
          join_none
          resets++;
        end
      end
      while (driver.busy()) @(negedge vif.clk);
      wait_cycles(200);
      $display("random run: %0d requests, %0d resets; commit verdicts: ok %0d, empty %0d, overlap %0d, mode %0d, range %0d, span %0d, stream %0d, pairing %0d, ftb %0d, room %0d",
               requests, resets, model.verdicts[CODE_OK], model.verdicts[CODE_EMPTY],
               model.verdicts[CODE_OVERLAP], model.verdicts[CODE_MODE], model.verdicts[CODE_RANGE],
               model.verdicts[CODE_SPAN], model.verdicts[CODE_STREAM], model.verdicts[CODE_PAIRING],
               model.verdicts[CODE_FTB], model.verdicts[CODE_ROOM]);
      $display("random run: %0d moved channels named, %0d of them refused by the moved-channel rules",
               model.moved_named - moved_named_before, model.moved_refused - moved_refused_before);
      check(model.verdicts[CODE_OK] > 0 && model.completions > 0, "random run accepted and completed commits");
      check(model.ring_changes > changes_before, "random run changed a ring");
    endtask

    task run_tests();
      vif.rst_n = 1'b0;
      wait_cycles(3);
      @(posedge vif.clk);
      #1;
      vif.rst_n = 1'b1;
      released_cycle = cycle + 1;

      test_reset_values();
      test_access_rules();
      test_widths_and_strobes();
      test_time();
      test_commit_after_write();
      test_refusals();
      test_check_rules();
      test_pairing_rules();
      test_moved_rules();
      test_room_at_retirement();
      test_room_cycles();
      test_lock_and_disjoint();
      test_status();
      test_irq();
      test_windows();
      test_live_registers();
      test_ring_change();
      test_new_status();
      test_stats_window();
      test_reset();
      test_random(RANDOM_REQUESTS);

    endtask
  endclass

endpackage
