// Reports every APB access, macro event and irq change to the reference model

class kt_monitor;

  virtual kt_sys_if  sys;
  virtual kt_apb_if  apb;
  virtual kt_fe_if   fe[NUM_CH];
  kt_ref_model       model;

  bit                in_reset;
  bit                irq_level;
  int unsigned       resets;
  int unsigned       reads;
  int unsigned       writes;
  int unsigned       errors_seen;
  int unsigned       arms[NUM_CH];
  int unsigned       cal_arms[NUM_CH];
  int unsigned       fall_arms[NUM_CH];
  int unsigned       disarms[NUM_CH];
  int unsigned       responses[NUM_CH];
  int unsigned       empties[NUM_CH];
  int unsigned       irq_changes;
  bit                log_apb;
  bit                log_fe;

  function new(virtual kt_sys_if sys, virtual kt_apb_if apb, kt_ref_model model);
    this.sys = sys;
    this.apb = apb;
    this.model = model;
  endfunction

  // Within one cycle the calls come in this order: responses, the APB
  // access, disarms, arms, irq.
  task run();
    longint unsigned cycle;
    in_reset = 1'b1;
    irq_level = 1'b0;
    model.reset_begin();
    forever begin
      @(negedge sys.clk);
      if (sys.in_reset || sys.rst_ni !== 1'b1) begin
        if (!in_reset) begin
          model.reset_begin();
          in_reset = 1'b1;
        end
        continue;
      end
      cycle = sys.cycle;
      if (in_reset) begin
        model.reset_end(cycle);
        in_reset = 1'b0;
        irq_level = 1'b0;
        resets++;
      end

      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (fe[ch].valid === 1'b1) begin
          responses[ch]++;
          if (log_fe) $display("[cycle %0d] macro %0d response%s code %0d", cycle, ch,
                               fe[ch].empty === 1'b1 ? " empty" : "", $countones(fe[ch].taps));
          if (fe[ch].empty === 1'b1) empties[ch]++;
          model.fe_response(ch, cycle, fe[ch].empty === 1'b1, fe[ch].taps, fe[ch].count);
        end
      end

      if (log_apb && apb.psel === 1'b1 && apb.pready !== 1'b1) begin
        $display("[cycle %0d] APB %s phase 0x%03h %s", cycle, apb.penable === 1'b1 ? "wait" : "setup", apb.paddr,
                 apb.pwrite === 1'b1 ? "write" : "read");
      end
      if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1) begin
        if (apb.pslverr === 1'b1) errors_seen++;
        if (log_apb) begin
          $display("[cycle %0d] APB %s 0x%03h data 0x%08h%s", cycle, apb.pwrite === 1'b1 ? "write" : "read ",
                   apb.paddr, apb.pwrite === 1'b1 ? apb.pwdata : apb.prdata, apb.pslverr === 1'b1 ? " PSLVERR" : "");
        end
        if (apb.pwrite === 1'b1) begin
          writes++;
          model.apb_write(cycle, apb.paddr, apb.pwdata, apb.pstrb, apb.pslverr === 1'b1);
        end else begin
          reads++;
          model.apb_read(cycle, apb.paddr, apb.prdata, apb.pslverr === 1'b1);
        end
      end

      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (fe[ch].disarm === 1'b1) begin
          disarms[ch]++;
          if (log_fe) $display("[cycle %0d] macro %0d disarm", cycle, ch);
          model.fe_disarm(ch, cycle);
        end
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (fe[ch].arm === 1'b1) begin
          arms[ch]++;
          if (log_fe) $display("[cycle %0d] macro %0d arm%s%s", cycle, ch, fe[ch].fall === 1'b1 ? " falling" : "",
                               fe[ch].cal === 1'b1 ? " calibration" : "");
          if (fe[ch].cal === 1'b1) cal_arms[ch]++;
          if (fe[ch].fall === 1'b1) fall_arms[ch]++;
          model.fe_arm(ch, cycle, fe[ch].fall === 1'b1, fe[ch].cal === 1'b1);
        end
      end

      if ((apb.irq === 1'b1) != irq_level) begin
        irq_level = (apb.irq === 1'b1);
        irq_changes++;
        model.irq(cycle, irq_level);
      end
    end
  endtask

  function string summary();
    string text;
    text = $sformatf("resets %0d, APB reads %0d writes %0d (%0d PSLVERR), irq changes %0d",
                     resets, reads, writes, errors_seen, irq_changes);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      text = {text, $sformatf("\n  channel %0d: arms %0d (falling %0d, calibration %0d), disarms %0d, responses %0d (empty %0d)",
                              ch, arms[ch], fall_arms[ch], cal_arms[ch], disarms[ch], responses[ch], empties[ch])};
    end
    return text;
  endfunction

endclass
