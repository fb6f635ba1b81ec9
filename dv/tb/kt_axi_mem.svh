// AXI4 write-slave memory with random backpressure, long stalls and rule checks

typedef struct {
  bit [3:0]  id;
  bit [31:0] addr;
  bit [7:0]  len;
  bit [2:0]  size;
  int        beats_seen;
} kt_axi_burst_t;

typedef struct {
  bit [3:0]        id;
  bit [1:0]        resp;
  longint unsigned ready_tick;
} kt_axi_response_t;

class kt_axi_mem;

  virtual kt_axi_if  vif;
  virtual kt_sys_if  sys;
  real               drive_ps;

  // Until the ring writer exists the port must stay silent.
  bit                expect_idle = 1'b1;

  real               aw_ready_chance = 0.5;
  real               w_ready_chance = 0.25;
  real               stall_chance = 0.0005;
  int unsigned       stall_max = 480;
  int unsigned       response_delay_max = 20;
  int unsigned       max_beats = 16;

  bit [7:0]          memory[bit [31:0]];
  kt_axi_burst_t     addresses[$];
  kt_axi_response_t  responses[$];
  bit [63:0]         early_data[$];
  bit [7:0]          early_strb[$];
  bit                early_last[$];

  longint unsigned   tick;
  int unsigned       stall_left;
  int unsigned       burst_count;
  int unsigned       beat_count;
  int unsigned       idle_violations;
  int unsigned       rule_violations;
  int unsigned       checked_cycles;

  function new(virtual kt_axi_if vif, virtual kt_sys_if sys, real drive_ps);
    this.vif = vif;
    this.sys = sys;
    this.drive_ps = drive_ps;
  endfunction

  function void rule(bit ok, string what);
    if (ok) return;
    rule_violations++;
    if (rule_violations <= 10) $error("AXI: %s", what);
    note_error();
  endfunction

  // the memory side is reset with the block
  function void clear();
    addresses.delete();
    responses.delete();
    early_data.delete();
    early_strb.delete();
    early_last.delete();
    stall_left = 0;
  endfunction

  function void take_address();
    kt_axi_burst_t burst;
    longint unsigned bytes;
    burst.id = vif.awid;
    burst.addr = vif.awaddr;
    burst.len = vif.awlen;
    burst.size = vif.awsize;
    burst.beats_seen = 0;
    bytes = (uint64_t'(burst.len) + 1) << burst.size;
    rule(vif.awburst == 2'b01, $sformatf("burst type %0d, only INCR is used", vif.awburst));
    rule(burst.size <= 3'd3, $sformatf("AWSIZE %0d wider than the bus", burst.size));
    rule(uint32_t'(burst.len) + 1 <= max_beats, $sformatf("burst of %0d beats", int'(burst.len) + 1));
    rule((burst.addr & ((32'd1 << burst.size) - 1)) == 0, $sformatf("address 0x%08h not aligned to its size", burst.addr));
    rule((uint64_t'(burst.addr[11:0]) + bytes) <= 4096,
         $sformatf("burst at 0x%08h of %0d bytes crosses 4 KB", burst.addr, bytes));
    rule(vif.awlock == 1'b0, "exclusive access");
    addresses.push_back(burst);
    burst_count++;
  endfunction

  function void take_beat(bit [63:0] data, bit [7:0] strb, bit last);
    kt_axi_response_t response;
    bit [31:0] beat_addr;
    bit [7:0]  lanes;
    int        index;
    if (addresses.size() == 0) begin
      early_data.push_back(data);
      early_strb.push_back(strb);
      early_last.push_back(last);
      return;
    end
    index = addresses[0].beats_seen;
    beat_addr = addresses[0].addr + (index << addresses[0].size);
    lanes = 8'((32'd1 << (32'd1 << addresses[0].size)) - 32'd1) << beat_addr[2:0];
    rule((strb & ~lanes) == 0, $sformatf("WSTRB 0x%02h outside the lanes of 0x%08h", strb, beat_addr));
    for (int b = 0; b < 8; b++) begin
      if (strb[b]) memory[{beat_addr[31:3], 3'b000} + b] = data[8*b +: 8];
    end
    rule(last == (index == int'(addresses[0].len)),
         $sformatf("WLAST %0d on beat %0d of %0d", last, index + 1, int'(addresses[0].len) + 1));
    addresses[0].beats_seen++;
    beat_count++;
    if (last || addresses[0].beats_seen > int'(addresses[0].len)) begin
      response.id = addresses[0].id;
      response.resp = 2'b00;
      response.ready_tick = tick + 1 + uint64_t'($urandom_range(response_delay_max, 0));
      responses.push_back(response);
      void'(addresses.pop_front());
    end
  endfunction

  function int unsigned bytes_written();
    return memory.size();
  endfunction

  task run();
    bit aw_go;
    bit w_go;
    bit b_go;
    bit [63:0] data;
    bit [7:0]  strb;
    bit        last;

    vif.awready = 1'b0;
    vif.wready = 1'b0;
    vif.bvalid = 1'b0;
    vif.bid = '0;
    vif.bresp = '0;
    tick = 0;

    forever begin
      @(negedge vif.clk);
      tick++;
      if (sys.in_reset) begin
        clear();
        @(posedge vif.clk);
        #(drive_ps);
        vif.awready = 1'b0;
        vif.wready = 1'b0;
        vif.bvalid = 1'b0;
        continue;
      end
      checked_cycles++;

      if (expect_idle && (vif.awvalid !== 1'b0 || vif.wvalid !== 1'b0)) begin
        idle_violations++;
        if (idle_violations <= 5) $error("AXI: write traffic before the ring writer exists (AWVALID %b WVALID %b)", vif.awvalid, vif.wvalid);
        note_error();
      end

      // handshakes of this cycle
      aw_go = (vif.awvalid === 1'b1) && (vif.awready === 1'b1);
      w_go = (vif.wvalid === 1'b1) && (vif.wready === 1'b1);
      b_go = (vif.bvalid === 1'b1) && (vif.bready === 1'b1);
      if (aw_go) take_address();
      while (addresses.size() != 0 && early_data.size() != 0) begin
        data = early_data.pop_front();
        strb = early_strb.pop_front();
        last = early_last.pop_front();
        take_beat(data, strb, last);
      end
      if (w_go) take_beat(vif.wdata, vif.wstrb, vif.wlast);
      if (b_go) void'(responses.pop_front());

      @(posedge vif.clk);
      #(drive_ps);
      if (stall_left == 0 && $urandom_range(1000000, 1) <= int'(stall_chance * 1000000.0)) begin
        stall_left = $urandom_range(stall_max, 1);
      end
      if (stall_left != 0) begin
        stall_left--;
        vif.awready = 1'b0;
        vif.wready = 1'b0;
      end else begin
        vif.awready = ($urandom_range(999, 0) < int'(aw_ready_chance * 1000.0));
        vif.wready = ($urandom_range(999, 0) < int'(w_ready_chance * 1000.0));
      end
      // responses in order; a shown response is held until taken
      if (vif.bvalid === 1'b1 && !b_go) begin
      end else if (responses.size() != 0 && responses[0].ready_tick <= tick && stall_left == 0) begin
        vif.bvalid = 1'b1;
        vif.bid = responses[0].id;
        vif.bresp = responses[0].resp;
      end else begin
        vif.bvalid = 1'b0;
      end
    end
  endtask

endclass
