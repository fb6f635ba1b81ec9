// APB4 host: one access at a time, random idle gaps, abandons an access at reset

typedef struct {
  bit              write;
  bit [11:0]       addr;
  bit [31:0]       wdata;
  bit [3:0]        strb;
  bit [31:0]       rdata;
  bit              err;
  bit              aborted;
  longint unsigned cycle;
} kt_apb_result_t;

class kt_apb_host;

  virtual kt_apb_if  vif;
  virtual kt_sys_if  sys;
  real               drive_ps;
  int unsigned       max_idle = 2;
  int unsigned       max_wait = 64;
  int                next_gap = -1;
  bit                early_setup;
  bit                busy;
  bit                driving;
  int unsigned       access_count;
  int unsigned       abort_count;

  function new(virtual kt_apb_if vif, virtual kt_sys_if sys, real drive_ps);
    this.vif = vif;
    this.sys = sys;
    this.drive_ps = drive_ps;
  endfunction

  function void idle_bus();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // Parks the bus in every cycle that no transfer drives; it runs earlier in
  // each cycle than the accesses so that a back-to-back setup phase wins.
  task run();
    idle_bus();
    forever begin
      @(posedge vif.clk);
      #(drive_ps / 2.0);
      if (!driving) idle_bus();
    end
  endtask

  task access(bit is_write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb, output kt_apb_result_t result);
    int unsigned gap;
    int unsigned waited;
    int unsigned resets_before;

    while (busy) @(posedge vif.clk);
    busy = 1'b1;
    result.write = is_write;
    result.addr = addr;
    result.wdata = is_write ? wdata : '0;
    result.strb = is_write ? strb : '0;
    result.rdata = '0;
    result.err = 1'b0;
    result.aborted = 1'b0;
    result.cycle = 0;

    gap = (next_gap >= 0) ? next_gap : $urandom_range(max_idle, 0);
    next_gap = -1;
    repeat (gap) begin
      @(posedge vif.clk);
      #(drive_ps);
      idle_bus();
    end

    // No transfer is offered while the block is in reset, except that an
    // early setup phase may sit in the last cycle of reset.
    forever begin
      @(posedge vif.clk);
      #(drive_ps);
      if (!sys.in_reset) break;
      if (early_setup && sys.rst_ni === 1'b1 && sys.sync_q == 2'd1) break;
      idle_bus();
    end
    early_setup = 1'b0;

    resets_before = sys.reset_count;
    driving = 1'b1;
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = is_write;
    vif.paddr = addr;
    vif.pwdata = is_write ? wdata : $urandom();
    vif.pstrb = is_write ? strb : 4'h0;
    vif.pprot = 3'($urandom_range(7, 0));

    @(posedge vif.clk);
    #(drive_ps);
    vif.penable = 1'b1;

    waited = 0;
    forever begin
      @(negedge vif.clk);
      if (sys.reset_count != resets_before || sys.rst_ni !== 1'b1 || sys.in_reset) begin
        result.aborted = 1'b1;
        break;
      end
      if (vif.pready === 1'b1) begin
        result.rdata = vif.prdata;
        result.err = (vif.pslverr === 1'b1);
        result.cycle = sys.cycle;
        break;
      end
      waited++;
      if (waited > max_wait) begin
        $error("APB host: no PREADY after %0d cycles at 0x%03h", waited, addr);
        note_error();
        result.aborted = 1'b1;
        break;
      end
      @(posedge vif.clk);
    end

    driving = 1'b0;
    if (result.aborted) abort_count++;
    else access_count++;
    busy = 1'b0;
  endtask

  task write(bit [11:0] addr, bit [31:0] data, output kt_apb_result_t result, input bit [3:0] strb = 4'hF);
    access(1'b1, addr, data, strb, result);
  endtask

  task read(bit [11:0] addr, output kt_apb_result_t result);
    access(1'b0, addr, '0, 4'h0, result);
  endtask

endclass
