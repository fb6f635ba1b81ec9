// Stimulus, reference model and scoreboard of the capture and fine-table unit tests
package tb_kt_capture_pkg;
  import kt_pkg::*;

  // Fixed interface latencies: a record leaves CAP_LATENCY cycles after its
  // response or token pop, and a lookup answers LOOKUP_LATENCY cycles after it starts.
  localparam longint unsigned CAP_LATENCY = 3;
  localparam longint unsigned LOOKUP_LATENCY = 2;

  // checks and errors of the whole run
  class tb_report;
    static int unsigned checks = 0;
    static int unsigned errors = 0;

    static function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        if (errors <= 30) begin
          $display("ERROR at %0t: %s", $time, what);
        end
      end
    endfunction
  endclass

  function automatic logic [GRAY_W-1:0] to_gray(logic [GRAY_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  function automatic logic [GRAY_W-1:0] from_gray(logic [GRAY_W-1:0] gray);
    logic [GRAY_W-1:0] value;
    value[GRAY_W-1] = gray[GRAY_W-1];
    for (int i = GRAY_W - 2; i >= 0; i--) begin
      value[i] = value[i+1] ^ gray[i];
    end
    return value;
  endfunction

  function automatic string cap_text(kt_cap_t rec);
    return $sformatf(
        "kind=%0d tagkind=%0d epoch=%h code=%0d sample=%h count=%h ovr=%0b sp=%0b bs=%0b",
        rec.kind,
        rec.tag.kind,
        rec.tag.epoch,
        rec.code,
        rec.sample_cycle,
        rec.count,
        rec.overrange,
        rec.spacing,
        rec.by_stop
    );
  endfunction

  // stimulus item: one arm with its response, and the tokens around it

  typedef enum int {
    SHAPE_THERMO,
    SHAPE_BUBBLES,
    SHAPE_ZEROS,
    SHAPE_ONES,
    SHAPE_SCRAMBLED
  } tap_shape_e;

  typedef enum int {
    BEHIND_NONE,
    BEHIND_STOP,
    BEHIND_SWITCH
  } behind_e;

  class capture_item;
    rand bit                           cal;
    rand bit                           empty;
    rand int unsigned                  gap;
    rand int unsigned                  delay;
    rand tap_shape_e                   shape;
    rand int unsigned                  step_range;
    rand int unsigned                  tokens_before;
    rand behind_e                      behind;

    // free fields, drawn in post_randomize to keep the solver's work small
    logic             [          31:0] step;
    int unsigned                       level;
    bit                                before_stop;
    int unsigned                       behind_offset;
    logic             [   EPOCH_W-1:0] epoch;
    logic             [GATE_IDX_W-1:0] gate;
    bit                                boundary;
    bit                                epoch_switch;
    bit                                fall_edge;

    // directed only: place the response this many cycles after the previous
    // non-empty response (0 leaves the random delay)
    int unsigned                       spacing_target = 0;

    constraint gap_c {
      gap dist {
        0 := 60,
        [1 : 8] := 25,
        [9 : 250] := 15
      };
    }
    constraint delay_c {
      delay dist {
        0 := 50,
        [1 : 12] := 35,
        [13 : 260] := 15
      };
    }
    constraint shape_c {
      shape dist {
        SHAPE_THERMO := 30,
        SHAPE_BUBBLES := 40,
        SHAPE_ZEROS := 5,
        SHAPE_ONES := 10,
        SHAPE_SCRAMBLED := 15
      };
    }
    // event count advance: small, up to half the Gray range, or beyond it
    constraint step_c {
      step_range dist {
        0 := 80,
        1 := 15,
        2 := 5
      };
    }
    constraint tokens_c {
      tokens_before dist {
        0 := 85,
        1 := 12,
        2 := 3
      };
      behind dist {
        BEHIND_NONE   := 80,
        BEHIND_STOP   := 15,
        BEHIND_SWITCH := 5
      };
    }
    constraint kind_c {
      cal dist {
        0 := 85,
        1 := 15
      };
      (behind == BEHIND_STOP) ->
      empty dist {
        1 := 80,
        0 := 20
      };
      (behind != BEHIND_STOP) ->
      empty dist {
        1 := 10,
        0 := 90
      };
    }

    function void post_randomize();
      case (step_range)
        0:       step = $urandom_range(2000);
        1:       step = $urandom_range(32'h7FFF_FFFF, 2001);
        default: step = $urandom_range(32'hFFFF_FFFF, 32'h8000_0000);
      endcase
      level         = $urandom_range(TAPS);
      before_stop   = 1'($urandom());
      behind_offset = $urandom_range(999);
      epoch         = $urandom();
      gate          = $urandom();
      boundary      = 1'($urandom());
      epoch_switch  = 1'($urandom());
      fall_edge     = 1'($urandom());
      // half the calibration captures land in the one sample cycle that counts
      if (cal && $urandom_range(1, 0) == 1) delay = 1;
    endfunction
  endclass

  // one sampled cycle of the interface (values during the cycle that just ended)

  typedef struct {
    logic                rst_n;
    logic [COARSE_W-1:0] coarse;
    logic                tag_valid;
    kt_tag_t             tag;
    logic                fe_valid;
    logic                fe_empty;
    logic [TAPS-1:0]     fe_taps;
    logic [GRAY_W-1:0]   fe_count;
    logic                response;
    logic                cap_valid;
    kt_cap_t             cap;
    logic                cal_valid;
    logic                cal_hit;
    logic [CODE_W-1:0]   cal_code;
  } capture_sample_t;

  typedef struct {
    bit                response;
    bit                cap_valid;
    kt_cap_t           cap;
    bit                cal_valid;
    bit                cal_hit;
    logic [CODE_W-1:0] cal_code;
  } capture_expect_t;

  function automatic capture_expect_t no_output();
    capture_expect_t nothing;
    nothing.response  = 1'b0;
    nothing.cap_valid = 1'b0;
    nothing.cap       = '0;
    nothing.cal_valid = 1'b0;
    nothing.cal_hit   = 1'b0;
    nothing.cal_code  = '0;
    return nothing;
  endfunction

  // scenario tallies, counted on records that matched the model

  class capture_tally;
    int unsigned stamps;
    int unsigned empties;
    int unsigned tokens;
    int unsigned by_stop;
    int unsigned by_stop_same_cycle;
    int unsigned overrange;
    int unsigned zero_code;
    int unsigned bubbles;
    int unsigned spacing;
    int unsigned spacing_edge_clear;
    int unsigned late_first;
    int unsigned full_queue;
    int unsigned cal_codes;
    int unsigned cal_empties;
    int unsigned cal_hits;
    int unsigned cal_off_time;
    int unsigned cal_stopped;
    int unsigned spacing_held;
    int unsigned gray_wraps;
    int unsigned top_wraps;
    int unsigned discarded;
    int unsigned fastest;
    int unsigned tokens_behind_arm;
    int unsigned resets;
    int unsigned borrows_one_chunk;
    int unsigned borrows_two_chunks;
    int unsigned borrows_all_chunks;
  endclass

  // reference model: the capture rules, one cycle at a time

  class capture_model;
    longint unsigned                   fe_latency;
    logic            [COUNT_TOP_W-1:0] count_top_preset;
    longint unsigned                   spacing_cycles;
    capture_tally                      tally;

    kt_tag_t                           queue                       [$];
    bit                                in_reset;
    longint unsigned                   since_reset;
    longint unsigned                   now;
    bit                                have_count;
    logic            [    COUNT_W-1:0] count;
    longint unsigned                   count_cycle;
    longint unsigned                   last_accept;
    bit                                have_accept;
    capture_expect_t                   expect_at[longint unsigned];
    bit                                have_cal_arm;
    logic            [   COARSE_W-1:0] cal_arm_coarse;
    bit                                spacing_held;

    function new(int unsigned fe_latency, logic [COUNT_TOP_W-1:0] count_top_preset,
                 int unsigned spacing_cycles, capture_tally tally);
      this.fe_latency       = longint'(fe_latency);
      this.count_top_preset = count_top_preset;
      this.spacing_cycles   = longint'(spacing_cycles);
      this.tally            = tally;
      this.in_reset         = 1'b1;
      this.now              = 0;
      clear();
    endfunction

    function void clear();
      queue.delete();
      expect_at.delete();
      have_count  = 1'b0;
      count       = '0;
      have_accept = 1'b0;
      have_cal_arm = 1'b0;
      spacing_held = 1'b0;
    endfunction

    function logic [COUNT_W-1:0] last_count();
      return have_count ? count : {count_top_preset, {GRAY_W{1'b0}}};
    endfunction

    function void make_room(longint unsigned cycle);
      if (!expect_at.exists(cycle)) begin
        expect_at[cycle] = no_output();
      end
    endfunction

    function void expect_record(longint unsigned cycle, kt_cap_t rec);
      make_room(cycle);
      expect_at[cycle].cap_valid = 1'b1;
      expect_at[cycle].cap       = rec;
    endfunction

    // how far the borrow of the sample cycle subtraction runs up the 16-bit chunks
    function void tally_borrow(logic [COARSE_W-1:0] coarse);
      if (longint'(coarse[15:0]) >= fe_latency) begin
        return;
      end
      if (coarse[47:16] == '0) begin
        tally.borrows_all_chunks++;
      end else if (coarse[31:16] == '0) begin
        tally.borrows_two_chunks++;
      end else begin
        tally.borrows_one_chunk++;
      end
    endfunction

    // inputs of one cycle; outputs are checked by the scoreboard first
    function void step(capture_sample_t s);
      now++;
      if (!s.rst_n) begin
        if (!in_reset) begin
          tally.resets++;
        end
        in_reset = 1'b1;
        clear();
        return;
      end
      if (in_reset) begin
        since_reset = 0;
        in_reset    = 1'b0;
      end else begin
        since_reset++;
      end

      if (s.fe_valid && since_reset <= fe_latency) begin
        tally.discarded++;
      end
      if (s.fe_valid && since_reset > fe_latency) begin
        accept(s);
      end else if (queue.size() != 0 && queue[0].kind == TAG_SWITCH) begin
        pop_token(s);
      end

      if (s.tag_valid) begin
        queue.push_back(s.tag);
        if (s.tag.kind == TAG_CAL) begin
          have_cal_arm   = 1'b1;
          cal_arm_coarse = s.coarse;
        end
      end
    endfunction

    function void accept(capture_sample_t s);
      kt_tag_t                   head;
      bit                        stop_behind;
      bit                        same_cycle;
      kt_cap_t                   rec;
      logic        [ GRAY_W-1:0] binary;
      logic        [COUNT_W-1:0] extended;
      bit                        late;
      bit                        at_limit;
      bit                        hit;
      int unsigned               code;

      if (queue.size() == 0 || queue[0].kind == TAG_SWITCH) begin
        tb_report::check(1'b0, "model: response finds no arm tag at the head of the queue");
        return;
      end
      head       = queue.pop_front();
      same_cycle = 1'b0;
      if (queue.size() != 0) begin
        stop_behind = queue[0].kind == TAG_SWITCH && queue[0].stop;
      end else begin
        stop_behind = s.tag_valid && s.tag.kind == TAG_SWITCH && s.tag.stop;
        same_cycle  = stop_behind;
      end

      make_room(now + 1);
      expect_at[now+1].response = 1'b1;
      if (have_accept && now - last_accept == longint'(3 + fe_latency)) begin
        tally.fastest++;
      end
      have_accept = 1'b1;
      last_accept = now;

      late        = 1'b0;
      at_limit    = 1'b0;
      if (!s.fe_empty) begin
        binary = from_gray(s.fe_count);
        if (have_count) begin
          extended = count + COUNT_W'(GRAY_W'(binary - count[GRAY_W-1:0]));
          late     = now - count_cycle > longint'(spacing_cycles);
          at_limit = now - count_cycle == longint'(spacing_cycles);
          if (binary < count[GRAY_W-1:0]) begin
            tally.gray_wraps++;
          end
          if (extended[COUNT_W-1:GRAY_W] < count[COUNT_W-1:GRAY_W]) begin
            tally.top_wraps++;
          end
        end else begin
          extended = {count_top_preset, binary};
          if (since_reset > longint'(spacing_cycles)) begin
            tally.late_first++;
          end
        end
        count       = extended;
        have_count  = 1'b1;
        count_cycle = now;
      end

      code = $countones(s.fe_taps);
      if (head.kind == TAG_CAL) begin
        // a hit: non-empty, sample cycle = arm cycle + 2, and no stop token behind the arm
        hit = !s.fe_empty && have_cal_arm && !stop_behind &&
              s.coarse - COARSE_W'(fe_latency) == cal_arm_coarse + COARSE_W'(2);
        make_room(now + CAP_LATENCY);
        expect_at[now+CAP_LATENCY].cal_valid = 1'b1;
        expect_at[now+CAP_LATENCY].cal_hit   = hit;
        expect_at[now+CAP_LATENCY].cal_code  = hit ? CODE_W'(code) : '0;
        if (s.fe_empty) tally.cal_empties++;
        else if (hit) tally.cal_hits++;
        else if (stop_behind) tally.cal_stopped++;
        else tally.cal_off_time++;
        if (late) spacing_held = 1'b1;
        return;
      end

      rec              = '0;
      rec.tag          = head;
      rec.sample_cycle = s.coarse - COARSE_W'(fe_latency);
      tally_borrow(s.coarse);
      if (s.fe_empty) begin
        rec.kind    = REC_EMPTY;
        rec.count   = last_count();
        rec.by_stop = stop_behind;
        if (stop_behind && same_cycle) begin
          tally.by_stop_same_cycle++;
        end
      end else begin
        rec.kind      = REC_STAMP;
        rec.code      = CODE_W'(code);
        rec.count     = count;
        rec.overrange = code == TAPS;
        rec.spacing   = late || spacing_held;
        if (spacing_held && !late) tally.spacing_held++;
        spacing_held = 1'b0;
        if (at_limit) begin
          tally.spacing_edge_clear++;
        end
      end
      expect_record(now + CAP_LATENCY, rec);
    endfunction

    function void pop_token(capture_sample_t s);
      kt_cap_t rec;
      rec              = '0;
      rec.kind         = REC_TOKEN;
      rec.tag          = queue.pop_front();
      rec.sample_cycle = s.coarse - COARSE_W'(fe_latency);
      rec.count        = last_count();
      tally_borrow(s.coarse);
      expect_record(now + CAP_LATENCY, rec);
    endfunction
  endclass

  // scoreboard: outputs of every cycle against the model's expectations

  class capture_scoreboard;
    string        name;
    capture_model model;
    capture_tally tally;

    function new(string name, capture_model model, capture_tally tally);
      this.name  = name;
      this.model = model;
      this.tally = tally;
    endfunction

    function void compare(capture_sample_t s);
      capture_expect_t expected;
      longint unsigned cycle;

      if (!s.rst_n) begin
        tb_report::check(!s.response && !s.cap_valid && !s.cal_valid, $sformatf(
                         "%s: output valid during reset", name));
        return;
      end

      // the cycle that is ending is the model's next one
      cycle    = model.now + 1;
      expected = no_output();
      if (model.expect_at.exists(cycle)) begin
        expected = model.expect_at[cycle];
        model.expect_at.delete(cycle);
      end

      tb_report::check(s.response === expected.response, $sformatf(
                       "%s: response_o %b, expected %b", name, s.response, expected.response));
      tb_report::check(s.cap_valid === expected.cap_valid, $sformatf(
                       "%s: cap_valid_o %b, expected %b (expected %s)",
                       name,
                       s.cap_valid,
                       expected.cap_valid,
                       cap_text(
                           expected.cap
                       )
                       ));
      if (s.cap_valid && expected.cap_valid) begin
        tb_report::check(s.cap === expected.cap, $sformatf(
                         "%s: record\n  got      %s\n  expected %s",
                         name,
                         cap_text(
                             s.cap
                         ),
                         cap_text(
                             expected.cap
                         )
                         ));
        if (s.cap === expected.cap) begin
          tally_record(s.cap);
        end
      end
      tb_report::check(s.cal_valid === expected.cal_valid, $sformatf(
                       "%s: cal_valid_o %b, expected %b", name, s.cal_valid, expected.cal_valid));
      tb_report::check(s.cal_hit === expected.cal_hit, $sformatf(
                       "%s: cal_hit_o %b, expected %b", name, s.cal_hit, expected.cal_hit));
      if (s.cal_valid && expected.cal_valid) begin
        tb_report::check(s.cal_code === expected.cal_code, $sformatf(
                         "%s: cal_code_o %0d, expected %0d", name, s.cal_code, expected.cal_code));
        tally.cal_codes++;
      end
    endfunction

    function void tally_record(kt_cap_t rec);
      case (rec.kind)
        REC_STAMP: begin
          tally.stamps++;
          if (rec.overrange) tally.overrange++;
          if (rec.code == 0) tally.zero_code++;
          if (rec.spacing) tally.spacing++;
        end
        REC_EMPTY: begin
          tally.empties++;
          if (rec.by_stop) tally.by_stop++;
        end
        REC_TOKEN: begin
          tally.tokens++;
        end
        default: ;
      endcase
    endfunction

    function void final_check();
      tb_report::check(model.expect_at.size() == 0, $sformatf(
                       "%s: %0d expected outputs never appeared", name, model.expect_at.size()));
    endfunction
  endclass

  // monitor: samples the interface at every clock edge

  class capture_monitor;
    virtual tb_kt_capture_if vif;
    capture_model            model;
    capture_scoreboard       scoreboard;

    function new(virtual tb_kt_capture_if vif, capture_model model, capture_scoreboard scoreboard);
      this.vif        = vif;
      this.model      = model;
      this.scoreboard = scoreboard;
    endfunction

    task run();
      capture_sample_t s;
      forever begin
        @(posedge vif.clk);
        s.rst_n     = vif.rst_n;
        s.coarse    = vif.coarse;
        s.tag_valid = vif.tag_valid;
        s.tag       = vif.tag;
        s.fe_valid  = vif.fe_valid;
        s.fe_empty  = vif.fe_empty;
        s.fe_taps   = vif.fe_taps;
        s.fe_count  = vif.fe_count;
        s.response  = vif.response;
        s.cap_valid = vif.cap_valid;
        s.cap       = vif.cap;
        s.cal_valid = vif.cal_valid;
        s.cal_hit   = vif.cal_hit;
        s.cal_code  = vif.cal_code;
        scoreboard.compare(s);
        model.step(s);
      end
    endtask
  endclass

  // driver: plays the timebase (tags) and the front-end macro (responses)

  class capture_driver;
    virtual tb_kt_capture_if        vif;
    longint                         fe_latency;
    capture_tally                   tally;

    longint unsigned                cycle;
    longint                         last_arm;
    longint                         last_response;
    longint                         last_filled;
    logic                    [63:0] events;
    bit                             preset_next;
    logic                    [COARSE_W-1:0] preset_value;

    function new(virtual tb_kt_capture_if vif, int unsigned fe_latency, capture_tally tally);
      this.vif        = vif;
      this.fe_latency = longint'(fe_latency);
      this.tally      = tally;
      this.cycle      = 0;
      this.events     = 64'd0;
      forget();
    endfunction

    function void forget();
      last_arm      = -1000;
      last_response = -1000;
      last_filled   = -1000;
    endfunction

    // drive one cycle's inputs, then let it end
    task drive(bit tag_valid, kt_tag_t tag, bit fe_valid, bit fe_empty, logic [TAPS-1:0] taps,
               logic [GRAY_W-1:0] count);
      vif.tag_valid <= tag_valid;
      vif.tag       <= tag;
      vif.fe_valid  <= fe_valid;
      vif.fe_empty  <= fe_empty;
      vif.fe_taps   <= taps;
      vif.fe_count  <= count;
      vif.coarse_load  <= preset_next;
      vif.coarse_value <= preset_value;
      preset_next = 1'b0;
      @(posedge vif.clk);
      cycle++;
    endtask

    // an idle cycle after which the coarse count reads value
    task preset_coarse(logic [COARSE_W-1:0] value);
      preset_next  = 1'b1;
      preset_value = value;
      idle(1);
    endtask

    task idle(int unsigned cycles);
      repeat (cycles) begin
        drive(1'b0, kt_tag_t'($urandom()), 1'b0, 1'($urandom()), random_taps(),
              GRAY_W'($urandom()));
      end
    endtask

    // Reset is asserted just after a clock edge, or asynchronously in mid-cycle,
    // and released at a clock edge; the cycle after the release is cycle 0.
    task reset(int unsigned cycles, bit mid_cycle);
      if (mid_cycle) begin
        #2;
        vif.rst_n = 1'b0;
      end else begin
        vif.rst_n <= 1'b0;
      end
      repeat (cycles) begin
        drive(1'b0, '0, 1'($urandom()), 1'($urandom()), random_taps(), GRAY_W'($urandom()));
      end
      vif.rst_n <= 1'b1;
      cycle = 0;
      forget();
    endtask

    function logic [TAPS-1:0] random_taps();
      logic [TAPS-1:0] taps;
      for (int i = 0; i < TAPS; i += 32) begin
        taps[i+:32] = $urandom();
      end
      return taps;
    endfunction

    function logic [TAPS-1:0] make_taps(tap_shape_e shape, int unsigned level);
      logic        [TAPS-1:0] taps;
      int unsigned            low;
      int unsigned            high;
      case (shape)
        SHAPE_ZEROS:     taps = '0;
        SHAPE_ONES:      taps = '1;
        SHAPE_SCRAMBLED: taps = random_taps();
        default: begin
          taps = '0;
          for (int i = 0; i < TAPS; i++) begin
            taps[i] = i < int'(level);
          end
          if (shape == SHAPE_BUBBLES && level > 0 && level < TAPS) begin
            // swap out-of-order neighbours around the transition, keeping the count
            low  = level > 6 ? level - 6 : 0;
            high = level + 6 < TAPS ? level + 6 : TAPS - 1;
            repeat (1 + $urandom_range(
                5
            )) begin
              int unsigned i;
              logic        bit_i;
              i         = $urandom_range(high - 1, low);
              bit_i     = taps[i];
              taps[i]   = taps[i+1];
              taps[i+1] = bit_i;
            end
            if (taps != ((TAPS'(1) << level) - 1)) begin
              tally.bubbles++;
            end
          end
        end
      endcase
      return taps;
    endfunction

    function kt_tag_t arm_tag(capture_item item);
      kt_tag_t tag;
      tag.kind         = item.cal ? TAG_CAL : TAG_MEAS;
      tag.epoch        = item.epoch;
      tag.gate         = item.gate;
      tag.boundary     = item.boundary;
      tag.epoch_switch = item.epoch_switch;
      tag.stop         = 1'b0;
      tag.fall_edge    = item.fall_edge;
      return tag;
    endfunction

    function kt_tag_t token_tag(bit stop);
      kt_tag_t tag;
      tag              = kt_tag_t'({$urandom(), $urandom(), $urandom()});
      tag.kind         = TAG_SWITCH;
      tag.epoch_switch = 1'b1;
      tag.stop         = stop;
      return tag;
    endfunction

    // one arm: tokens before it, the arm, a token behind it, and its response
    task run_item(capture_item item);
      longint               start;
      longint               arm;
      longint               respond;
      longint               behind_at;
      kt_tag_t              pushes    [longint];
      logic    [  TAPS-1:0] taps;
      logic    [GRAY_W-1:0] count;

      start = longint'(cycle);
      if (last_arm + 4 > start) start = last_arm + 4;
      if (last_response + 2 > start) start = last_response + 2;
      for (int i = 0; i < int'(item.tokens_before); i++) begin
        pushes[start+longint'(i)] = token_tag(item.before_stop);
      end
      arm         = start + longint'(item.tokens_before) + longint'(item.gap);
      pushes[arm] = arm_tag(item);

      respond     = arm + 1 + fe_latency + longint'(item.delay);
      if (item.spacing_target != 0) begin
        respond = last_filled + longint'(item.spacing_target);
        if (respond < arm + 1 + fe_latency) begin
          $fatal(1, "spacing target %0d cannot be met", item.spacing_target);
        end
      end
      if (item.behind != BEHIND_NONE) begin
        behind_at         = arm + 1 + longint'(item.behind_offset) % (respond - arm);
        pushes[behind_at] = token_tag(item.behind == BEHIND_STOP);
        tally.tokens_behind_arm++;
      end

      if (!item.empty) begin
        events += 64'(item.step);
      end
      count = item.empty ? GRAY_W'($urandom()) : to_gray(events[GRAY_W-1:0]);
      taps  = item.empty ? random_taps() : make_taps(item.shape, item.level);

      while (longint'(cycle) <= respond) begin
        longint c;
        c = longint'(cycle);
        if (c == respond) begin
          drive(pushes.exists(c), pushes.exists(c) ? pushes[c] : '0, 1'b1, item.empty, taps, count);
        end else begin
          drive(pushes.exists(c), pushes.exists(c) ? pushes[c] : '0, 1'b0, 1'($urandom()),
                random_taps(), GRAY_W'($urandom()));
        end
      end
      last_arm      = arm;
      last_response = respond;
      if (!item.empty) begin
        last_filled = respond;
      end
    endtask
  endclass

  // one capture channel's environment and its test sequence

  class capture_env;
    string                   name;
    virtual tb_kt_capture_if vif;
    int unsigned             fe_latency;
    int unsigned             spacing_cycles;
    int unsigned             random_items;
    capture_tally            tally;
    capture_model            model;
    capture_scoreboard       scoreboard;
    capture_monitor          monitor;
    capture_driver           driver;

    function new(string name, virtual tb_kt_capture_if vif, int unsigned fe_latency,
                 logic [COUNT_TOP_W-1:0] count_top_preset, int unsigned spacing_cycles,
                 int unsigned random_items);
      this.name           = name;
      this.vif            = vif;
      this.fe_latency     = fe_latency;
      this.spacing_cycles = spacing_cycles;
      this.random_items   = random_items;
      tally               = new();
      model               = new(fe_latency, count_top_preset, spacing_cycles, tally);
      scoreboard          = new(name, model, tally);
      monitor             = new(vif, model, scoreboard);
      driver              = new(vif, fe_latency, tally);
    endfunction

    function capture_item plain(bit cal, bit empty, tap_shape_e shape, int unsigned level,
                                logic [31:0] step);
      capture_item item;
      item               = new();
      item.cal           = cal;
      item.empty         = empty;
      item.gap           = 0;
      item.delay         = 0;
      item.shape         = shape;
      item.level         = level;
      item.step          = step;
      item.tokens_before = 0;
      item.before_stop   = 1'b0;
      item.behind        = BEHIND_NONE;
      item.behind_offset = 0;
      item.epoch         = $urandom();
      item.gate          = $urandom();
      item.boundary      = 1'($urandom());
      item.epoch_switch  = 1'($urandom());
      item.fall_edge     = 1'($urandom());
      return item;
    endfunction

    task run();
      // a real falling edge, so that reset acts before the first clock edge
      vif.rst_n = 1'b1;
      #1;
      vif.rst_n     = 1'b0;
      vif.tag_valid = 1'b0;
      vif.fe_valid  = 1'b0;
      vif.coarse_load = 1'b0;
      fork
        monitor.run();
      join_none
      driver.reset(3, 1'b0);
      discard_window();
      tap_shapes();
      count_wraps();
      spacing();
      tokens();
      sample_borrows();
      random_traffic(random_items / 2);
      reset_in_traffic();
      random_traffic(random_items - random_items / 2);
      driver.idle(int'(2 * CAP_LATENCY + 4));
      scoreboard.final_check();
    endtask

    // Responses in the first FE_LATENCY + 1 cycles after reset are stale and
    // dropped; the next cycle's response pairs with a tag queued meanwhile. A
    // token queued in the window leaves beside the stale responses.
    task discard_window();
      capture_item item;
      kt_tag_t     tag;
      for (int c = 0; c <= int'(fe_latency); c++) begin
        item = plain(1'b0, 1'b0, SHAPE_THERMO, 10, 5);
        tag  = c == 0 ? driver.token_tag(1'b0) : driver.arm_tag(item);
        driver.drive(c <= 1, tag, 1'b1, 1'($urandom()), driver.random_taps(), GRAY_W'($urandom()));
      end
      driver.drive(1'b0, '0, 1'b1, 1'b0, driver.make_taps(SHAPE_THERMO, 77), to_gray(
                   driver.events[GRAY_W-1:0]));
      driver.last_arm      = 1;
      driver.last_response = longint'(driver.cycle) - 1;
      driver.last_filled   = driver.last_response;
    endtask

    task tap_shapes();
      driver.run_item(plain(1'b0, 1'b0, SHAPE_ZEROS, 0, 1));
      driver.run_item(plain(1'b0, 1'b0, SHAPE_ONES, TAPS, 1));
      driver.run_item(plain(1'b0, 1'b0, SHAPE_THERMO, 255, 1));
      driver.run_item(plain(1'b0, 1'b0, SHAPE_THERMO, 1, 1));
      for (int i = 0; i < 12; i++) begin
        driver.run_item(plain(1'b0, 1'b0, SHAPE_BUBBLES, 8 + 20 * i, 3));
        driver.run_item(plain(1'b0, 1'b0, SHAPE_SCRAMBLED, 0, 0));
      end
      driver.run_item(plain(1'b1, 1'b0, SHAPE_ONES, TAPS, 2));
      driver.run_item(plain(1'b1, 1'b0, SHAPE_ZEROS, 0, 2));
      driver.run_item(plain(1'b1, 1'b0, SHAPE_BUBBLES, 100, 2));
    endtask

    // The 32-bit Gray count passes its wrap; with a top preset of 16'hFFFF the
    // first wrap is also the 48-bit wrap.
    task count_wraps();
      driver.events = {driver.events[63:32] + 32'd1, 32'hFFFF_FF00} - 64'd1;
      for (int i = 0; i < 8; i++) begin
        driver.run_item(plain(i % 3 == 2, 1'b0, SHAPE_BUBBLES, 30 + i, 32'd60));
        driver.run_item(plain(1'b0, 1'b1, SHAPE_THERMO, 0, 0));
      end
      driver.run_item(plain(1'b0, 1'b0, SHAPE_THERMO, 9, 32'hFFFF_FFFF));
      driver.run_item(plain(1'b0, 1'b0, SHAPE_THERMO, 9, 32'h8000_0000));
      driver.run_item(plain(1'b0, 1'b0, SHAPE_THERMO, 9, 32'h8000_0001));
      driver.run_item(plain(1'b0, 1'b0, SHAPE_THERMO, 9, 32'd0));
    endtask

    // responses exactly at and one cycle past the spacing limit, with
    // calibration and empty responses in between
    task spacing();
      capture_item item;
      if (spacing_cycles > 2000) begin
        return;
      end
      for (int i = 0; i < 3; i++) begin
        item                = plain(1'b0, 1'b0, SHAPE_THERMO, 40, 7);
        item.spacing_target = spacing_cycles;
        driver.run_item(item);
        item                = plain(1'b0, 1'b0, SHAPE_THERMO, 41, 7);
        item.spacing_target = spacing_cycles + 1;
        driver.run_item(item);
        item                = plain(1'b1, 1'b0, SHAPE_THERMO, 42, 7);
        item.spacing_target = spacing_cycles + 1 + i;
        driver.run_item(item);
        item = plain(1'b0, 1'b0, SHAPE_THERMO, 43, 7);
        driver.run_item(item);
        item       = plain(1'b0, 1'b1, SHAPE_THERMO, 0, 0);
        item.delay = spacing_cycles / 2;
        driver.run_item(item);
        item                = plain(1'b0, 1'b0, SHAPE_THERMO, 44, 7);
        item.spacing_target = spacing_cycles + 2;
        driver.run_item(item);
      end

      // a late calibration hit, then an empty response and a token: the flag waits for the
      // next stamp, and the stamp after that is clear
      item                = plain(1'b1, 1'b0, SHAPE_THERMO, 45, 7);
      item.spacing_target = spacing_cycles + 5;
      driver.run_item(item);
      driver.run_item(plain(1'b0, 1'b1, SHAPE_THERMO, 0, 0));
      item               = plain(1'b0, 1'b0, SHAPE_THERMO, 46, 7);
      item.tokens_before = 1;
      driver.run_item(item);
      driver.run_item(plain(1'b0, 1'b0, SHAPE_THERMO, 47, 7));
    endtask

    task tokens();
      capture_item item;
      // stop token behind an arm that is then disarmed
      for (int offset = 0; offset < 8; offset++) begin
        item               = plain(1'b0, 1'b1, SHAPE_THERMO, 0, 0);
        item.delay         = 3;
        item.behind        = BEHIND_STOP;
        item.behind_offset = offset;
        driver.run_item(item);
      end
      // stop token racing a capture, a plain switch token behind an arm
      item               = plain(1'b0, 1'b0, SHAPE_THERMO, 50, 9);
      item.behind        = BEHIND_STOP;
      item.behind_offset = 2;
      driver.run_item(item);
      item               = plain(1'b0, 1'b1, SHAPE_THERMO, 0, 0);
      item.behind        = BEHIND_SWITCH;
      item.behind_offset = 1;
      driver.run_item(item);
      // stop token behind a calibration arm
      item        = plain(1'b1, 1'b1, SHAPE_THERMO, 0, 0);
      item.delay  = 2;
      item.behind = BEHIND_STOP;
      driver.run_item(item);
      // calibration captures in the counted sample cycle, one cycle early and late, and one
      // with a stop token behind it
      for (int delay = 0; delay < 3; delay++) begin
        item       = plain(1'b1, 1'b0, SHAPE_BUBBLES, 70 + delay, 3);
        item.delay = delay;
        driver.run_item(item);
      end
      item               = plain(1'b1, 1'b0, SHAPE_THERMO, 80, 3);
      item.delay         = 1;
      item.behind        = BEHIND_STOP;
      item.behind_offset = 0;
      driver.run_item(item);
      // empty response of a timeout, no token
      driver.run_item(plain(1'b0, 1'b1, SHAPE_THERMO, 0, 0));
      // tokens of an idle channel, one and two in a row
      item               = plain(1'b0, 1'b0, SHAPE_THERMO, 60, 1);
      item.tokens_before = 1;
      driver.run_item(item);
      item               = plain(1'b0, 1'b0, SHAPE_THERMO, 61, 1);
      item.tokens_before = 2;
      item.before_stop   = 1'b1;
      driver.run_item(item);
      // a full queue (an arm and three tokens) takes a fourth token in the
      // cycle that the response frees an entry
      full_queue();
      // a token pushed in the cycle after an empty response does not mark it
      driver.run_item(plain(1'b0, 1'b1, SHAPE_THERMO, 0, 0));
      driver.drive(1'b1, driver.token_tag(1'b1), 1'b0, 1'b0, '0, '0);
      driver.idle(2);
    endtask

    // Responses and tokens that pop a few cycles either side of a 16-bit chunk boundary of the
    // coarse count, so that the sample cycle borrows into one, two or all chunks above the
    // lowest, or just misses doing so.
    task sample_borrows();
      logic [COARSE_W-1:0] boundaries[4];
      capture_item         item;
      boundaries = '{48'h0000_0001_0000, 48'h0001_0000_0000, 48'h0000_0000_0000,
                     48'h8000_0000_0000};
      foreach (boundaries[index]) begin
        for (int offset = -3; offset <= int'(fe_latency) + 2; offset++) begin
          // The arm goes out in the cycle after the preset and is answered fe_latency + 1
          // cycles later, at boundary + offset.
          item = plain(1'b0, offset % 3 == 1, SHAPE_THERMO, 20 + index, 3);
          driver.idle(6);
          driver.preset_coarse(boundaries[index] + COARSE_W'(offset) - COARSE_W'(fe_latency)
                               - COARSE_W'(1));
          driver.run_item(item);

          // a token pushed in the cycle after the preset pops one cycle later
          driver.idle(6);
          driver.preset_coarse(boundaries[index] + COARSE_W'(offset) - COARSE_W'(1));
          driver.drive(1'b1, driver.token_tag(1'b0), 1'b0, 1'b0, driver.random_taps(),
                       GRAY_W'($urandom()));
          driver.idle(2);
        end
      end
    endtask

    task full_queue();
      capture_item item;
      kt_tag_t     tag;
      item = plain(1'b0, 1'b0, SHAPE_BUBBLES, 90, 4);
      tag  = driver.arm_tag(item);
      driver.idle(2);
      driver.drive(1'b1, tag, 1'b0, 1'b0, '0, '0);
      for (int i = 0; i < 3; i++) begin
        driver.drive(1'b1, driver.token_tag(i == 2), 1'b0, 1'b0, '0, '0);
      end
      for (int i = 3; i < int'(fe_latency); i++) begin
        driver.idle(1);
      end
      driver.events += 64'd4;
      driver.drive(1'b1, driver.token_tag(1'b0), 1'b1, 1'b0, driver.make_taps(SHAPE_BUBBLES, 90),
                   to_gray(driver.events[GRAY_W-1:0]));
      tally.full_queue++;
      driver.idle(6);
      driver.last_arm      = longint'(driver.cycle) - 7;
      driver.last_response = longint'(driver.cycle) - 7;
      driver.last_filled   = driver.last_response;
    endtask

    task random_traffic(int unsigned items);
      capture_item item;
      item = new();
      for (int unsigned i = 0; i < items; i++) begin
        if (item.randomize() == 0) begin
          $fatal(1, "randomize failed");
        end
        driver.run_item(item);
      end
    endtask

    // reset with a record in flight, then with an arm and a token queued, and
    // stale responses inside the discard window afterwards
    task reset_in_traffic();
      capture_item item;
      kt_tag_t     tag;
      driver.run_item(plain(1'b0, 1'b0, SHAPE_THERMO, 70, 11));
      driver.reset(2, 1'b1);
      discard_window();
      driver.run_item(plain(1'b0, 1'b0, SHAPE_THERMO, 71, 11));

      item = plain(1'b0, 1'b0, SHAPE_THERMO, 72, 11);
      tag  = driver.arm_tag(item);
      driver.drive(1'b1, tag, 1'b0, 1'b0, '0, '0);
      driver.drive(1'b1, driver.token_tag(1'b1), 1'b0, 1'b0, '0, '0);
      driver.drive(1'b0, '0, 1'b0, 1'b0, '0, '0);
      driver.reset(4, 1'b0);
      for (int c = 0; c <= int'(fe_latency); c++) begin
        driver.drive(1'b0, '0, c == int'(fe_latency), 1'b0, driver.random_taps(),
                     GRAY_W'($urandom()));
      end
      // a token and an empty record before the first count carry the preset, and
      // the first response after reset is never flagged for spacing
      if (spacing_cycles <= 2000) begin
        driver.idle(spacing_cycles + 10);
      end
      item               = plain(1'b0, 1'b1, SHAPE_THERMO, 0, 0);
      item.tokens_before = 1;
      driver.run_item(item);
      driver.run_item(plain(1'b0, 1'b0, SHAPE_BUBBLES, 73, 11));
      driver.run_item(plain(1'b0, 1'b1, SHAPE_THERMO, 0, 0));
    endtask

    // every scenario of the test must have been seen at least once
    function void coverage_check();
      need(tally.stamps, "stamp records");
      need(tally.empties, "empty records");
      need(tally.tokens, "token records");
      need(tally.by_stop, "empty records marked by stop");
      need(tally.by_stop_same_cycle, "stop token pushed in the empty response's cycle");
      need(tally.tokens_behind_arm, "tokens behind an outstanding arm");
      need(tally.overrange, "overrange snapshots");
      need(tally.zero_code, "all-zero snapshots");
      need(tally.bubbles, "snapshots with bubbles");
      need(tally.cal_codes, "calibration codes");
      need(tally.cal_empties, "empty calibration responses");
      need(tally.cal_hits, "calibration hits");
      need(tally.cal_off_time, "calibration captures outside the counted sample cycle");
      need(tally.cal_stopped, "calibration captures with a stop token behind the arm");
      need(tally.gray_wraps, "Gray count wraps");
      need(tally.discarded, "responses discarded after reset");
      need(tally.fastest, "responses at the fastest legal rate");
      need(tally.resets, "resets in traffic");
      need(tally.full_queue, "pushes into a full queue beside a response");
      need(tally.borrows_one_chunk, "sample cycles borrowing into the second 16-bit chunk only");
      need(tally.borrows_two_chunks, "sample cycles borrowing into the third 16-bit chunk");
      need(tally.borrows_all_chunks, "sample cycles borrowing through every chunk");
      if (spacing_cycles <= 2000) begin
        need(tally.spacing, "records flagged for spacing");
        need(tally.spacing_edge_clear, "stamps exactly at the spacing limit");
        need(tally.spacing_held, "spacing flags carried from a calibration response");
        need(tally.late_first, "first responses after reset later than the spacing limit");
        need(tally.top_wraps, "48-bit count wraps");
      end
    endfunction

    function void need(int unsigned seen, string what);
      tb_report::check(seen != 0, $sformatf("%s: no %s seen", name, what));
      $display("%s: %0d %s", name, seen, what);
    endfunction
  endclass

  // fine tables: nominal lookups on four channels, table lookups on one

  class calib_check;
    virtual tb_kt_calib_if                           vif;
    longint unsigned                                 now;

    // four-channel lookups issued, by cycle
    logic                  [ NUM_CH-1:0]             issued_valid[longint unsigned];
    logic                  [ NUM_CH-1:0][CODE_W-1:0] issued_code[longint unsigned];

    // single-channel table model
    logic                  [TABLE_W-1:0]             bank_table                       [2][TAPS];
    bit                                              bank;
    bit                                              calibrated;
    logic                  [        7:0]             top;
    kt_fine_t                                        table_expected[longint unsigned];
    int unsigned                                     table_reads;
    int unsigned                                     table_clamps;
    int unsigned                                     swap_cycle_lookups;

    function new(virtual tb_kt_calib_if vif);
      this.vif = vif;
      this.now = 0;
    endfunction

    function kt_fine_t nominal(logic [CODE_W-1:0] code, bit bank_used);
      kt_fine_t    fine;
      int unsigned product;
      product    = int'(code) * NOMINAL_STEP;
      fine.uncal = 1'b1;
      fine.clamp = product >= FULL_PERIOD || code == CODE_W'(TAPS);
      fine.fine  = fine.clamp ? FINE_W'(FULL_PERIOD) : FINE_W'(product);
      fine.bank  = bank_used;
      return fine;
    endfunction

    function kt_fine_t table_value(logic [CODE_W-1:0] code);
      kt_fine_t fine;
      if (!calibrated) begin
        return nominal(code, bank);
      end
      fine.uncal = 1'b0;
      fine.bank  = bank;
      if (code == CODE_W'(TAPS) || code[7:0] > top) begin
        fine.clamp = 1'b1;
        fine.fine  = FINE_W'(FULL_PERIOD);
        table_clamps++;
      end else begin
        fine.clamp = 1'b0;
        fine.fine  = FINE_W'(bank_table[bank][code[7:0]]);
        table_reads++;
      end
      return fine;
    endfunction

    // checks outputs of the ending cycle, then records its lookups
    task monitor();
      forever begin
        @(posedge vif.clk);
        now++;
        if (!vif.rst_n) begin
          issued_valid.delete();
          issued_code.delete();
        end else if (issued_valid.exists(now - LOOKUP_LATENCY)) begin
          for (int c = 0; c < NUM_CH; c++) begin
            if (issued_valid[now-LOOKUP_LATENCY][c]) begin
              tb_report::check(vif.lookup[c] === nominal(issued_code[now-LOOKUP_LATENCY][c], 1'b0),
                               $sformatf(
                               "calib ch%0d code %0d: got %h expected %h",
                               c,
                               issued_code[now-LOOKUP_LATENCY][c],
                               vif.lookup[c],
                               nominal(
                                   issued_code[now-LOOKUP_LATENCY][c], 1'b0
                               )
                               ));
            end
          end
          issued_valid.delete(now - LOOKUP_LATENCY);
          issued_code.delete(now - LOOKUP_LATENCY);
        end
        if (vif.rst_n && vif.lookup_valid != '0) begin
          issued_valid[now] = vif.lookup_valid;
          issued_code[now]  = vif.lookup_code;
        end

        if (vif.table_rst_n && table_expected.exists(now - LOOKUP_LATENCY)) begin
          tb_report::check(vif.table_lookup === table_expected[now-LOOKUP_LATENCY], $sformatf(
                           "table lookup: got %h expected %h",
                           vif.table_lookup,
                           table_expected[now-LOOKUP_LATENCY]
                           ));
          table_expected.delete(now - LOOKUP_LATENCY);
        end
        if (!vif.table_rst_n) begin
          table_expected.delete();
          bank       = 1'b0;
          calibrated = 1'b0;
        end else begin
          if (vif.table_lookup_valid) begin
            table_expected[now] = table_value(vif.table_lookup_code);
            if (vif.swap) begin
              swap_cycle_lookups++;
            end
          end
          if (vif.table_write) begin
            bank_table[!bank][vif.table_code] = vif.table_data;
          end
          if (vif.swap) begin
            bank       = !bank;
            calibrated = 1'b1;
            top        = vif.swap_top;
          end
        end
      end
    endtask

    function logic [CODE_W-1:0] random_code();
      int unsigned pick;
      pick = $urandom_range(99);
      if (pick < 5) return CODE_W'(TAPS);
      if (pick < 10) return CODE_W'(231 + $urandom_range(2));
      return CODE_W'($urandom_range(TAPS));
    endfunction

    task nominal_lookups();
      vif.rst_n        <= 1'b0;
      vif.lookup_valid <= '0;
      vif.cal_valid    <= '0;
      repeat (3) @(posedge vif.clk);
      vif.rst_n <= 1'b1;
      // every code on every channel, back to back
      for (int i = 0; i <= TAPS; i++) begin
        for (int c = 0; c < NUM_CH; c++) begin
          vif.lookup_valid[c] <= 1'b1;
          vif.lookup_code[c]  <= CODE_W'((i + 67 * c) % (TAPS + 1));
          vif.cal_valid[c]    <= 1'($urandom());
          vif.cal_code[c]     <= CODE_W'($urandom_range(TAPS));
        end
        @(posedge vif.clk);
      end
      // random lookups, with a reset in mid-traffic
      for (int i = 0; i < 2000; i++) begin
        for (int c = 0; c < NUM_CH; c++) begin
          vif.lookup_valid[c] <= 1'($urandom_range(2) != 0);
          vif.lookup_code[c]  <= random_code();
        end
        if (i == 1000) begin
          vif.rst_n <= 1'b0;
        end else if (i == 1003) begin
          vif.rst_n <= 1'b1;
        end
        @(posedge vif.clk);
      end
      vif.lookup_valid <= '0;
      repeat (int'(LOOKUP_LATENCY + 2)) @(posedge vif.clk);
    endtask

    task write_table(logic [7:0] table_top, int unsigned seed_step);
      int unsigned value;
      value = $urandom_range(seed_step);
      for (int code = 0; code <= int'(table_top); code++) begin
        table_lookup_cycle(1'b1, 1'b0, 8'd0, code[7:0], TABLE_W'(value));
        value += $urandom_range(seed_step, 1);
      end
    endtask

    task table_lookup_cycle(bit write, bit swap, logic [7:0] swap_top, logic [7:0] code,
                            logic [TABLE_W-1:0] data);
      vif.table_lookup_valid <= 1'($urandom_range(3) != 0);
      vif.table_lookup_code  <= random_code();
      vif.swap               <= swap;
      vif.swap_top           <= swap_top;
      vif.table_write        <= write;
      vif.table_code         <= code;
      vif.table_data         <= data;
      @(posedge vif.clk);
    endtask

    task table_lookups();
      vif.table_rst_n        <= 1'b0;
      vif.table_lookup_valid <= 1'b0;
      vif.swap               <= 1'b0;
      vif.table_write        <= 1'b0;
      repeat (3) @(posedge vif.clk);
      vif.table_rst_n <= 1'b1;
      repeat (50) table_lookup_cycle(1'b0, 1'b0, 8'd0, 8'd0, '0);

      // two tables, each swapped in beside a lookup in the swap's own cycle
      for (int round = 0; round < 3; round++) begin
        logic [7:0] table_top;
        table_top = 8'(200 + $urandom_range(50));
        write_table(table_top, 250);
        repeat (20) table_lookup_cycle(1'b0, 1'b0, 8'd0, 8'd0, '0);
        vif.table_lookup_valid <= 1'b1;
        vif.table_lookup_code  <= CODE_W'($urandom_range(int'(table_top)));
        vif.swap               <= 1'b1;
        vif.swap_top           <= table_top;
        vif.table_write        <= 1'b0;
        @(posedge vif.clk);
        vif.swap              <= 1'b0;
        vif.table_lookup_code <= CODE_W'($urandom_range(int'(table_top)));
        @(posedge vif.clk);
        repeat (400) table_lookup_cycle(1'b0, 1'b0, 8'd0, 8'd0, '0);
      end

      // reset in traffic: no table afterwards
      vif.table_rst_n <= 1'b0;
      repeat (2) table_lookup_cycle(1'b0, 1'b0, 8'd0, 8'd0, '0);
      vif.table_rst_n <= 1'b1;
      repeat (300) table_lookup_cycle(1'b0, 1'b0, 8'd0, 8'd0, '0);
      vif.table_lookup_valid <= 1'b0;
      repeat (int'(LOOKUP_LATENCY + 2)) @(posedge vif.clk);
    endtask

    task run();
      fork
        monitor();
      join_none
      fork
        nominal_lookups();
        table_lookups();
      join
      tb_report::check(table_reads != 0, "table: no lookup read a table entry");
      tb_report::check(table_clamps != 0, "table: no lookup clamped above the table");
      tb_report::check(swap_cycle_lookups >= 3, "table: no lookup in a swap's own cycle");
      tb_report::check(issued_valid.size() == 0, "calib: lookups left unchecked");
      tb_report::check(table_expected.size() == 0, "table: lookups left unchecked");
      $display("table: %0d entry reads, %0d clamps, %0d lookups in a swap cycle", table_reads,
               table_clamps, swap_cycle_lookups);
    endtask
  endclass

endpackage
