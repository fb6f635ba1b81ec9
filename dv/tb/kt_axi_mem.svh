// AXI4 write-slave memory with random backpressure, long stalls, error responses and rule checks

typedef struct {
  bit [3:0]  id;
  bit [31:0] addr;
  bit [7:0]  len;
  bit [2:0]  size;
  int        ring;
  int        beats_seen;
  bit [1:0]  resp;
  // cycles of the first AWVALID, the address handshake and the response
  longint unsigned valid_cycle;
  longint unsigned address_cycle;
  longint unsigned response_cycle;
  bit [63:0] beats[16];
} kt_axi_burst_t;

typedef struct {
  bit [3:0]        id;
  bit [1:0]        resp;
  bit [31:0]       addr;
  int unsigned     bytes;
  int              ring;
  longint unsigned ready_tick;
  kt_axi_burst_t   burst;
} kt_axi_response_t;

// steps of a planned error response
typedef enum int {
  PLAN_OFF,
  PLAN_HOLD,
  PLAN_RELEASE,
  PLAN_LAST_BEAT,
  PLAN_RESPONSE
} kt_axi_plan_t;

// one address range that a ring may write, the current one or one being drained
typedef struct {
  int        ring;
  bit [31:0] base;
  bit [31:0] size;
} kt_axi_region_t;

class kt_axi_mem;

  virtual kt_axi_if  vif;
  virtual kt_sys_if  sys;
  real               drive_ps;

  // The port must stay silent while no test turns the ring writer on.
  bit                expect_idle = 1'b1;

  real               aw_ready_chance = 0.5;
  real               w_ready_chance = 0.25;
  real               stall_chance = 0.0005;
  int unsigned       stall_max = 480;
  int unsigned       response_delay_max = 20;
  // cycles from the last beat to BVALID, before the random part
  int unsigned       response_lead = 2;
  int unsigned       max_beats = 16;

  // ready in the first cycle after a reset, for the handshake-after-reset test
  bit                ready_after_reset;

  // error injection: the next burst of a ring after `error_after[ring]`
  // more bursts gets `error_resp[ring]`; -1 injects nothing
  int                error_after[2] = '{-1, -1};
  bit [1:0]          error_resp[2] = '{2'b10, 2'b10};
  int unsigned       errors_sent[2];

  bit [7:0]          memory[bit [31:0]];
  kt_axi_region_t    regions[$];
  bit                acked[bit [31:0]];
  bit [31:0]         unread_from[2];
  bit [31:0]         unread_to[2];
  bit                unread_set[2];
  bit [31:0]         error_addr[2];
  int unsigned       max_outstanding = 4;

  kt_axi_burst_t     addresses[$];
  kt_axi_burst_t     finished[$];
  bit                keep_finished;
  longint unsigned   valid_since;
  bit                valid_seen;
  kt_axi_response_t  responses[$];
  bit [63:0]         early_data[$];
  bit [7:0]          early_strb[$];
  bit                early_last[$];

  longint unsigned   tick;
  int unsigned       stall_left;
  int unsigned       burst_count;
  int unsigned       ring_bursts[2];
  int unsigned       beat_count;
  int unsigned       idle_violations;
  int unsigned       rule_violations;
  int unsigned       checked_cycles;
  int unsigned       stall_count;
  int unsigned       outstanding[2];
  int unsigned       outstanding_max[2];
  int unsigned       first_cycle_handshakes;

  // A planned error: the memory holds the ring's write data once no more
  // than `plan_limit` of its bursts are out and takes no further address,
  // so records pile up in the FIFO behind a waiting address. The oldest
  // burst then gets the error, BVALID comes `plan_delay` + 1 cycles after
  // its last beat, and the waiting address is taken in the cycle before
  // that response.
  kt_axi_plan_t      plan = PLAN_OFF;
  int                plan_ring;
  int unsigned       plan_limit;
  int unsigned       plan_delay;
  longint unsigned   plan_last_cycle;
  longint unsigned   plan_address_cycle;
  longint unsigned   plan_error_cycle;
  int unsigned       plan_outstanding;
  // With plan_address_wait set, the waiting address is not taken before the
  // error response but only plan_address_wait cycles after it.
  int unsigned       plan_address_wait;
  int unsigned       address_hold_left;
  // AWREADY low for as long as a test holds it
  bit                address_hold;
  bit                aw_waiting;
  bit                w_waiting;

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

  // rings

  function void add_region(int ring, bit [31:0] base, bit [31:0] size);
    kt_axi_region_t region;
    region.ring = ring;
    region.base = base;
    region.size = size;
    regions.push_back(region);
  endfunction

  // keep only the newest region of a ring, once the old one is drained
  function void retire_regions(int ring);
    kt_axi_region_t keep[$];
    int newest = -1;
    foreach (regions[i]) if (regions[i].ring == ring) newest = i;
    foreach (regions[i]) if (regions[i].ring != ring || i == newest) keep.push_back(regions[i]);
    regions = keep;
  endfunction

  function int region_of(bit [31:0] addr, int unsigned bytes);
    foreach (regions[i]) begin
      if (addr >= regions[i].base
          && uint64_t'(addr) + uint64_t'(bytes) <= uint64_t'(regions[i].base) + uint64_t'(regions[i].size))
        return i;
    end
    return -1;
  endfunction

  // software's view: [from, to) of a ring holds records not yet read
  function void set_unread(int ring, bit [31:0] from, bit [31:0] to);
    unread_from[ring] = from;
    unread_to[ring] = to;
    unread_set[ring] = 1'b1;
  endfunction

  function bit in_unread(int ring, bit [31:0] addr);
    if (!unread_set[ring] || unread_from[ring] == unread_to[ring]) return 1'b0;
    if (unread_from[ring] < unread_to[ring]) return addr >= unread_from[ring] && addr < unread_to[ring];
    return addr >= unread_from[ring] || addr < unread_to[ring];
  endfunction

  // bytes that a write response reported OKAY for; software consumes them
  function bit all_acked(bit [31:0] addr, int unsigned bytes);
    for (int unsigned i = 0; i < bytes; i++) if (!acked.exists(addr + i)) return 1'b0;
    return 1'b1;
  endfunction

  function void consume(bit [31:0] addr, int unsigned bytes);
    for (int unsigned i = 0; i < bytes; i++) acked.delete(addr + i);
  endfunction

  function bit [7:0] byte_at(bit [31:0] addr);
    if (memory.exists(addr)) return memory[addr];
    return 8'h00;
  endfunction

  // the memory side is reset with the block
  function void clear();
    addresses.delete();
    responses.delete();
    early_data.delete();
    early_strb.delete();
    early_last.delete();
    acked.delete();
    stall_left = 0;
    address_hold_left = 0;
    outstanding = '{0, 0};
    valid_seen = 1'b0;
    plan = PLAN_OFF;
  endfunction

  function void take_address();
    kt_axi_burst_t burst;
    longint unsigned bytes;
    int region;
    burst.id = vif.awid;
    burst.addr = vif.awaddr;
    burst.len = vif.awlen;
    burst.size = vif.awsize;
    burst.beats_seen = 0;
    burst.resp = 2'b00;
    burst.valid_cycle = valid_since;
    burst.address_cycle = sys.cycle;
    burst.response_cycle = 0;
    bytes = (uint64_t'(burst.len) + 1) << burst.size;
    rule(vif.awburst == 2'b01, $sformatf("burst type %0d, only INCR is used", vif.awburst));
    rule(burst.size == 3'd3, $sformatf("AWSIZE %0d, the rings are written in 64-bit beats", burst.size));
    rule(uint32_t'(burst.len) + 1 <= max_beats, $sformatf("burst of %0d beats", int'(burst.len) + 1));
    rule((burst.addr & ((32'd1 << burst.size) - 1)) == 0, $sformatf("address 0x%08h not aligned to its size", burst.addr));
    rule((uint64_t'(burst.addr[11:0]) + bytes) <= 4096,
         $sformatf("burst at 0x%08h of %0d bytes crosses 4 KB", burst.addr, bytes));
    rule(vif.awlock == 1'b0, "exclusive access");
    rule(vif.awcache == 4'b0010 && vif.awprot == 3'b000,
         $sformatf("AWCACHE 0x%0h AWPROT %0d, expected 0x2 and 0", vif.awcache, vif.awprot));
    rule((uint64_t'(burst.addr[6:0]) + bytes) <= 128,
         $sformatf("burst at 0x%08h of %0d bytes crosses a 128-byte boundary", burst.addr, bytes));

    // inside one ring and never across its end; the stream ring has ID 0, the result ring ID 1
    region = region_of(burst.addr, int'(bytes));
    burst.ring = region < 0 ? 0 : regions[region].ring;
    rule(region >= 0, $sformatf("burst at 0x%08h of %0d bytes outside every ring or across a ring's end",
                                burst.addr, bytes));
    if (region >= 0) begin
      rule(int'(burst.id) == burst.ring, $sformatf("ring %0d written with ID %0d", burst.ring, burst.id));
      rule(bytes % (burst.ring == 0 ? 16 : 64) == 0 && (burst.addr % (burst.ring == 0 ? 16 : 64)) == 0,
           $sformatf("burst at 0x%08h of %0d bytes does not hold whole records of ring %0d", burst.addr,
                     bytes, burst.ring));
      ring_bursts[burst.ring]++;
      if (error_after[burst.ring] == 0) begin
        burst.resp = error_resp[burst.ring];
        errors_sent[burst.ring]++;
        error_addr[burst.ring] = burst.addr;
      end
      if (error_after[burst.ring] >= 0) error_after[burst.ring]--;
    end
    outstanding[burst.ring]++;
    rule(outstanding[burst.ring] <= max_outstanding,
         $sformatf("%0d bursts of ring %0d outstanding", outstanding[burst.ring], burst.ring));
    if (outstanding[burst.ring] > outstanding_max[burst.ring]) outstanding_max[burst.ring] = outstanding[burst.ring];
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
    rule(strb == lanes, $sformatf("WSTRB 0x%02h at 0x%08h leaves part of a record unwritten", strb, beat_addr));
    rule(!in_unread(addresses[0].ring, beat_addr),
         $sformatf("beat at 0x%08h overwrites ring %0d bytes that software has not read", beat_addr,
                   addresses[0].ring));
    for (int b = 0; b < 8; b++) begin
      if (strb[b]) memory[{beat_addr[31:3], 3'b000} + b] = data[8*b +: 8];
    end
    if (index < 16) addresses[0].beats[index] = data;
    rule(last == (index == int'(addresses[0].len)),
         $sformatf("WLAST %0d on beat %0d of %0d", last, index + 1, int'(addresses[0].len) + 1));
    addresses[0].beats_seen++;
    beat_count++;
    if (last || addresses[0].beats_seen > int'(addresses[0].len)) begin
      response.id = addresses[0].id;
      response.resp = addresses[0].resp;
      response.addr = addresses[0].addr;
      response.bytes = (int'(addresses[0].len) + 1) << addresses[0].size;
      response.ring = addresses[0].ring;
      response.ready_tick = tick + uint64_t'(response_lead) - 1 + uint64_t'($urandom_range(response_delay_max, 0));
      if (plan == PLAN_LAST_BEAT && addresses[0].resp != 2'b00) begin
        response.ready_tick = tick + uint64_t'(plan_delay);
        plan_last_cycle = sys.cycle;
      end
      response.burst = addresses[0];
      responses.push_back(response);
      void'(addresses.pop_front());
    end
  endfunction

  function void take_response();
    kt_axi_response_t response;
    response = responses.pop_front();
    if (plan == PLAN_RESPONSE && response.resp != 2'b00 && response.ring == plan_ring) begin
      plan_error_cycle = sys.cycle;
      plan_outstanding = outstanding[response.ring];
      address_hold_left = plan_address_wait;
      plan = PLAN_OFF;
    end
    response.burst.response_cycle = sys.cycle;
    if (keep_finished) finished.push_back(response.burst);
    outstanding[response.ring]--;
    if (response.resp == 2'b00) begin
      for (int unsigned i = 0; i < response.bytes; i++) acked[response.addr + i] = 1'b1;
    end
  endfunction

  // hold the ring's data and let at most `limit` of its bursts be outstanding
  function void plan_hold(int ring, int unsigned limit);
    plan_ring = ring;
    plan_limit = limit;
    plan_error_cycle = 0;
    plan_address_cycle = 0;
    plan_last_cycle = 0;
    plan = PLAN_HOLD;
  endfunction

  // the oldest burst of the ring that waits for data gets `resp`; returns 0
  // when none waits
  function bit plan_error(bit [1:0] resp, int unsigned delay);
    foreach (addresses[i]) begin
      if (addresses[i].ring != plan_ring) continue;
      if (i != 0) return 1'b0;
      addresses[i].resp = resp;
      errors_sent[plan_ring]++;
      error_addr[plan_ring] = addresses[i].addr;
      plan_delay = delay;
      plan = PLAN_RELEASE;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // readies of the next cycle while a plan runs
  function void drive_plan();
    case (plan)
      PLAN_HOLD: begin
        vif.wready = outstanding[plan_ring] > plan_limit && vif.wready;
        vif.awready = outstanding[plan_ring] < plan_limit && vif.awready;
      end
      PLAN_RELEASE: begin
        // the last beat of the error burst is taken only once it waits, so
        // that its cycle is known one cycle ahead
        vif.awready = 1'b0;
        vif.wready = 1'b0;
        if (addresses.size() != 0 && addresses[0].beats_seen < int'(addresses[0].len)) vif.wready = 1'b1;
        else if (addresses.size() != 0 && w_waiting) begin
          vif.wready = 1'b1;
          vif.awready = plan_delay == 0 && plan_address_wait == 0;
          plan = PLAN_LAST_BEAT;
        end
      end
      PLAN_LAST_BEAT: begin
        vif.wready = 1'b0;
        vif.awready = plan_delay == 1 && plan_address_wait == 0;
        plan = PLAN_RESPONSE;
      end
      default: begin
        vif.wready = 1'b0;
        vif.awready = 1'b0;
      end
    endcase
  endfunction

  function int unsigned bytes_written();
    return memory.size();
  endfunction

  task run();
    bit aw_go;
    bit w_go;
    bit b_go;
    bit first_cycle;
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
        // readies may be high in the first cycle after reset; the valids must not
        // be, except as a new handshake that the block starts in that cycle
        vif.awready = ready_after_reset && !sys.in_reset;
        vif.wready = ready_after_reset && !sys.in_reset;
        vif.bvalid = 1'b0;
        first_cycle = !sys.in_reset;
        continue;
      end
      checked_cycles++;

      if (expect_idle && (vif.awvalid !== 1'b0 || vif.wvalid !== 1'b0)) begin
        idle_violations++;
        if (idle_violations <= 5) $error("AXI: write traffic while no ring is enabled (AWVALID %b WVALID %b)", vif.awvalid, vif.wvalid);
        note_error();
      end

      // handshakes of this cycle
      aw_go = (vif.awvalid === 1'b1) && (vif.awready === 1'b1);
      w_go = (vif.wvalid === 1'b1) && (vif.wready === 1'b1);
      b_go = (vif.bvalid === 1'b1) && (vif.bready === 1'b1);
      if (first_cycle && (aw_go || w_go)) first_cycle_handshakes++;
      first_cycle = 1'b0;
      if (vif.awvalid === 1'b1 && !valid_seen) begin
        valid_seen = 1'b1;
        valid_since = sys.cycle;
      end
      aw_waiting = vif.awvalid === 1'b1 && !aw_go;
      w_waiting = vif.wvalid === 1'b1 && !w_go;
      if (aw_go) begin
        take_address();
        valid_seen = 1'b0;
        if (plan == PLAN_LAST_BEAT || plan == PLAN_RESPONSE) plan_address_cycle = sys.cycle;
      end
      while (addresses.size() != 0 && early_data.size() != 0) begin
        data = early_data.pop_front();
        strb = early_strb.pop_front();
        last = early_last.pop_front();
        take_beat(data, strb, last);
      end
      if (w_go) take_beat(vif.wdata, vif.wstrb, vif.wlast);
      if (b_go) take_response();

      @(posedge vif.clk);
      #(drive_ps);
      if (stall_left == 0 && $urandom_range(1000000, 1) <= int'(stall_chance * 1000000.0)) begin
        stall_left = $urandom_range(stall_max, 1);
        stall_count++;
      end
      if (stall_left != 0) begin
        stall_left--;
        vif.awready = 1'b0;
        vif.wready = 1'b0;
      end else begin
        vif.awready = ($urandom_range(999, 0) < int'(aw_ready_chance * 1000.0));
        vif.wready = ($urandom_range(999, 0) < int'(w_ready_chance * 1000.0));
      end
      if (plan != PLAN_OFF) drive_plan();
      if (address_hold || address_hold_left != 0) vif.awready = 1'b0;
      if (address_hold_left != 0) address_hold_left--;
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
