module tb_gcl_engine;
  import ct_pkg::*;

  localparam int unsigned CLK_HALF_NS = 2;
  localparam int unsigned TTC_W = 20;
  // closes are counted up to this far ahead
  localparam longint RUN_MAX = (1 << GCL_RUN_W) - 1;
  localparam longint NEVER = 64'h1000_0000_0000_0000;
  localparam int unsigned SETTLE_CYCLES = 4;
  // resume of a list after a step: lead to the resume time, and the cycles in which the
  // window is rebuilt and closes can come early
  localparam longint RESUME_LEAD_NS = 4096;
  // a cancel that finds a stretch past the old cycle's own end resumes the old list sooner
  localparam longint CANCEL_LEAD_NS = 1536;
  localparam int unsigned RESUME_CYCLES = 400;
  // a cancel that returns to the old list: late transitions and early closes
  localparam int unsigned CANCEL_LATE_CYCLES = 8;
  localparam int unsigned CANCEL_EARLY_CYCLES = 32;
  localparam int CANCEL_HOLD_ADV_NS = 128;
  // an edge of hold_o at an effective time inside the hold, advanced to before the engine has
  // joined the new list, can come this late after the step
  localparam int unsigned STEP_HOLD_LATE_CYCLES = 16;
  // After a step the close of the held state is given from the sixth cycle on. The walk of the
  // resume divides over 64 cycles, so for the span after that the window holds only the held
  // segment and its close is exactly the resume time.
  localparam int unsigned STEP_BLIND_CYCLES = 5;
  localparam int unsigned STEP_EXACT_CYCLES = 32;
  // closes can come early while the engine computes the open runs after an event
  localparam int unsigned EVENT_EARLY_CYCLES = 16;

  typedef struct {
    gcl_entry_t entries[GCL_DEPTH];
    int len;
    longint cycle;
    longint ext;
  } list_t;

  typedef struct {
    longint start;
    longint stop;
    logic [NUM_TC-1:0] gates;
    bit hold;
  } seg_t;

  // design under test
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  time_t now = '0;
  logic time_step;
  sched_cfg_t [1:0] sched_cfg = '0;
  logic ver = 1'b0;
  logic flip = 1'b0;
  logic pending = 1'b0;
  time_t eff = '0;
  logic cancel = 1'b0;
  logic written = 1'b0;
  logic check_busy = 1'b0;
  logic [NUM_TC-1:0] tc_preempt = '0;
  logic [1:0][WIRE_NS_W:0] busy = '0;
  logic rd_en;
  logic rd_bank;
  logic [GCL_AW-1:0] rd_addr;
  gcl_word_t rd_data;
  logic [NUM_TC-1:0] gate;
  logic [NUM_TC-1:0][TTC_W-1:0] ttc;
  logic [NUM_TC-1:0] gate_ahead;
  logic [NUM_TC-1:0][TTC_W-1:0] ttc_ahead;
  logic hold;

  gcl_word_t ram[2][GCL_DEPTH];

  always #(CLK_HALF_NS) clk = !clk;

  ct_gcl_engine dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .now_i           (now),
      .time_step_i     (time_step),
      .sched_cfg_i     (sched_cfg),
      .ver_i           (ver),
      .flip_i          (flip),
      .commit_pending_i(pending),
      .commit_eff_i    (eff),
      .commit_cancel_i (cancel),
      .written_i       (written),
      .check_busy_i    (check_busy),
      .tc_preempt_i    (tc_preempt),
      .busy_ns_i       (busy),
      .rd_en_o         (rd_en),
      .rd_bank_o       (rd_bank),
      .rd_addr_o       (rd_addr),
      .rd_data_i       (rd_data),
      .gate_o          (gate),
      .ttc_o           (ttc),
      .gate_ahead_o    (gate_ahead),
      .ttc_ahead_o     (ttc_ahead),
      .hold_o          (hold)
  );

  // list memory with one cycle of read latency
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= ram[rd_bank][rd_addr];
    end
  end

  // test state
  string test_name;
  int unsigned seed;
  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  longint now_hist[3];
  int skip = 0;
  bit checking = 1'b0;
  longint fraction = 0;
  seg_t timeline[$];
  // end of the open run of each class from each segment, redone when the timeline changes
  longint run_stop[];
  bit runs_dirty = 1'b1;
  int hold_adv = 0;
  int rel_adv = 0;
  int cuts = 0;
  int stretches = 0;
  int holds_seen = 0;
  int fits_checked = 0;
  int ahead_checks = 0;
  int openings_seen = 0;
  int busy_hist[2][2];
  longint late_until = -1;
  logic [NUM_TC-1:0] late_gates;
  bit late_hold;
  longint early_until = -1;
  longint hold_late_until = -1;
  int restores = 0;
  int cancels_joined = 0;
  int cancels_saved = 0;
  int resumes = 0;
  int tolerated = 0;
  int cancels_in_hold = 0;
  int second_steps = 0;
  // cycles in which closes are capped at the end of a held state and never taken early
  longint exact_from = -1;
  longint exact_until = -1;
  longint exact_close = 0;
  int exact_checks = 0;
  int steps_in_check = 0;
  int steps_at_check_end = 0;
  int refusals = 0;
  // lists of short segments with long runs, how far ahead their commits are made, and
  // the classes whose run goes on through an effective time
  bit run_lists = 1'b0;
  int checks_run = 0;
  int reach_cycles = 8;
  int continued = 0;
  // longest time the far close was withheld outside a resume
  int far_gap = 0;
  int far_gap_max = 0;

  function automatic int urand(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // reference timeline, built from the list rules in absolute time
  function automatic void emit(longint start, longint stop, logic [NUM_TC-1:0] gates, gcl_op_e op,
                               bit first);
    seg_t seg;
    bit   previous;
    if (stop <= start) begin
      return;
    end
    previous  = (timeline.size() == 0 || first) ? 1'b0 : timeline[$].hold;
    seg.start = start;
    seg.stop  = stop;
    seg.gates = gates;
    seg.hold  = (op == GCL_SET_AND_HOLD) ? 1'b1 : (op == GCL_SET_AND_RELEASE) ? 1'b0 : previous;
    timeline.push_back(seg);
    runs_dirty = 1'b1;
  endfunction

  function automatic void emit_hold(longint start, longint stop, logic [NUM_TC-1:0] gates,
                                    bit hold);
    seg_t seg;
    if (stop <= start) begin
      return;
    end
    seg.start = start;
    seg.stop  = stop;
    seg.gates = gates;
    seg.hold  = hold;
    timeline.push_back(seg);
    runs_dirty = 1'b1;
  endfunction

  // A stretched cycle extends the segment that reaches the nominal end, and a cut one ends
  // the segment in force at its end.
  function automatic void emit_cycle(const ref list_t list, input longint start,
                                     input longint length, ref bit first);
    longint offset;
    offset = 0;
    for (int index = 0; index < list.len; index++) begin
      longint stop;
      if (offset >= length || offset >= list.cycle) begin
        break;
      end
      stop = offset + longint'(list.entries[index].interval);
      if (index == list.len - 1 || stop >= list.cycle) begin
        stop = (length > list.cycle) ? length : list.cycle;
      end
      if (stop > length) begin
        stop = length;
      end
      if (stop > offset) begin
        emit(start + offset, start + stop, list.entries[index].gates, list.entries[index].op,
             first);
        first = 1'b0;
      end
      offset = stop;
    end
  endfunction

  // a list from start to horizon, or up to a commit at switch_time where the new list takes over
  function automatic void build(const ref list_t list, input longint base, input longint from,
                                input longint horizon, input longint switch_time,
                                input bit first_in);
    longint start;
    bit first;
    first = first_in;
    if (list.len == 0 || list.cycle == 0) begin
      emit(from, (switch_time > 0) ? switch_time : horizon, '1, GCL_SET_GATES, 1'b1);
      return;
    end
    start = base;
    while (start < horizon && (switch_time <= 0 || start < switch_time)) begin
      longint length;
      length = list.cycle;
      // the cycle in force at a resume is cut at a commit, never stretched
      if (switch_time > 0 &&
          switch_time <= start + list.cycle + ((start < clip_before) ? 0 : list.ext)) begin
        length = switch_time - start;
        if (switch_time > start + list.cycle) begin
          stretches++;
        end else begin
          cuts++;
        end
      end
      emit_cycle(list, start, length, first);
      start += length;
    end
  endfunction

  function automatic int find(longint at);
    int low;
    int high;
    low  = 0;
    high = timeline.size() - 1;
    while (low <= high) begin
      int middle;
      middle = (low + high) / 2;
      if (timeline[middle].stop <= at) begin
        low = middle + 1;
      end else if (timeline[middle].start > at) begin
        high = middle - 1;
      end else begin
        return middle;
      end
    end
    return -1;
  endfunction

  function automatic bit hold_at(longint at);
    int index;
    index = find(at);
    return (index < 0) ? 1'b0 : timeline[index].hold;
  endfunction

  // A run that reaches the end of the reference timeline, far beyond any counted close, never
  // closes.
  function automatic void refresh_runs();
    int count;
    count = timeline.size();
    run_stop = new[count * NUM_TC];
    for (int index = count - 1; index >= 0; index--) begin
      for (int tc = 0; tc < NUM_TC; tc++) begin
        longint value;
        value = timeline[index].stop;
        if (index == count - 1) begin
          value = NEVER;
        end else if (timeline[index+1].start == timeline[index].stop &&
                     timeline[index+1].gates[tc]) begin
          value = run_stop[(index+1)*NUM_TC+tc];
        end
        run_stop[index*NUM_TC+tc] = value;
      end
    end
    runs_dirty = 1'b0;
  endfunction

  // end of the unbroken open run of a class from a segment in which it is open
  function automatic longint close_of(int first, int tc);
    if (runs_dirty) begin
      refresh_runs();
    end
    return run_stop[first*NUM_TC+tc];
  endfunction

  function automatic longint clamp_ttc(longint value);
    if (value > RUN_MAX) begin
      return RUN_MAX;
    end
    return (value < 0) ? 0 : value;
  endfunction

  // Run values of a list as the list check writes them: for each entry and class, the open
  // time after the entry's segment up to the first closed segment of the same cycle.
  function automatic void store_list(bit bank, const ref list_t list);
    longint duration[GCL_DEPTH];
    longint offset;
    offset = 0;
    for (int index = 0; index < GCL_DEPTH; index++) begin
      duration[index] = 0;
      if (index < list.len && list.cycle > 0 && offset < list.cycle) begin
        longint stop;
        stop = offset + longint'(list.entries[index].interval);
        if (index == list.len - 1 || stop > list.cycle) begin
          stop = list.cycle;
        end
        duration[index] = stop - offset;
        offset = stop;
      end
    end
    for (int index = 0; index < GCL_DEPTH; index++) begin
      ram[bank][index].entry = list.entries[index];
      for (int tc = 0; tc < NUM_TC; tc++) begin
        longint sum;
        sum = 0;
        for (int next = index + 1; next < list.len; next++) begin
          if (duration[next] == 0) begin
            continue;
          end
          if (!list.entries[next].gates[tc]) begin
            break;
          end
          sum += duration[next];
        end
        ram[bank][index].run[tc] = gcl_run_t'((sum > RUN_MAX) ? RUN_MAX : sum);
      end
    end
  endfunction

  function automatic logic [NUM_TC-1:0] gates_at(longint at);
    int index;
    index = find(at);
    return (index < 0) ? '0 : timeline[index].gates;
  endfunction

  // hold_o of the list at the previous now, by the advance rule
  function automatic bit hold_expect(longint previous);
    bit hold_h;
    bit hold_r;
    hold_h = hold_at(previous + hold_adv);
    hold_r = hold_at(previous + rel_adv);
    return (hold_adv >= rel_adv) ? (hold_h || hold_r) : (hold_h && hold_r);
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR %s cycle %0d now %0d: %s", test_name, cycle, now_hist[0], what);
    end
    if (errors == 1 && $test$plusargs("trace")) begin
      int index;
      index = find(now_hist[1]);
      for (
          int seg = (index > 3) ? index - 3 : 0; seg < index + 6 && seg < timeline.size(); seg++
      ) begin
        $display("  segment %0d: %0d..%0d gates %b hold %b", seg, timeline[seg].start,
                 timeline[seg].stop, timeline[seg].gates, timeline[seg].hold);
      end
    end
  endtask

  function automatic bit exact_now();
    return cycle >= exact_from && cycle <= exact_until;
  endfunction

  // The look-ahead view of edge j + 1 shows the gates at now(j - 1) + lead. Its closes are
  // measured from the latest of now(j - 1) + lead - 4, 1 ns before a gate that opens inside
  // the lead, and now(j - 1) plus the busy time of the class's stream. Checked while the
  // look-ahead segment is at most four past the current one, so the window holds it.
  task automatic check_ahead();
    int current;
    int ahead;
    longint base_ns;
    current = find(now_hist[2]);
    ahead   = find(now_hist[2] + longint'(EGRESS_LEAD_NS));
    if (current < 0 || ahead < 0 || ahead > current + 4) begin
      return;
    end
    ahead_checks++;
    if (gate_ahead !== timeline[ahead].gates && (exact_now() ||
        !(cycle <= early_until && (gate_ahead & ~timeline[ahead].gates) == '0))) begin
      fail($sformatf("look-ahead gates %b, expected %b", gate_ahead, timeline[ahead].gates));
    end
    for (int tc = 0; tc < NUM_TC; tc++) begin
      longint expected;
      longint close;
      expected = 0;
      if (timeline[ahead].gates[tc]) begin
        base_ns = now_hist[2] + longint'(EGRESS_LEAD_NS) - 4;
        if (ahead > current && !timeline[ahead-1].gates[tc] &&
            timeline[ahead].start - 1 > base_ns) begin
          base_ns = timeline[ahead].start - 1;
          openings_seen++;
        end
        if (now_hist[2] + longint'(busy_hist[1][tc_preempt[tc]]) > base_ns) begin
          base_ns = now_hist[2] + longint'(busy_hist[1][tc_preempt[tc]]);
        end
        close = close_of(ahead, tc);
        if (exact_now() && close > exact_close) begin
          close = exact_close;
        end
        if (close > now_hist[2] + RUN_MAX) begin
          close = now_hist[2] + RUN_MAX;
        end
        expected = clamp_ttc(close - base_ns);
      end
      if (!exact_now() && cycle <= early_until && longint'(ttc_ahead[tc]) <= expected) begin
        expected = longint'(ttc_ahead[tc]);
      end
      if (longint'(ttc_ahead[tc]) != expected) begin
        fail($sformatf(
             "class %0d look-ahead time to close %0d, expected %0d", tc, ttc_ahead[tc], expected));
      end
    end
  endtask

  // outputs after clock edge j + 1 describe now(j), and closes and hold are measured from now(j - 1)
  task automatic check_outputs();
    int index;
    bit hold_h;
    bit hold_r;
    bit expect_hold;
    index = find(now_hist[1]);
    if (index < 0) begin
      fail("no reference segment");
      return;
    end
    checks++;
    if (gate !== timeline[index].gates) begin
      if (cycle <= late_until && gate === late_gates) begin
        tolerated++;
      end else begin
        fail($sformatf("gates %b, expected %b", gate, timeline[index].gates));
      end
    end
    if (exact_now()) begin
      exact_checks++;
    end
    for (int tc = 0; tc < NUM_TC; tc++) begin
      longint expected;
      longint close;
      expected = 0;
      if (timeline[index].gates[tc]) begin
        close = close_of(index, tc);
        if (exact_now() && close > exact_close) begin
          close = exact_close;
        end
        expected = clamp_ttc(close - now_hist[2]);
      end
      if (!exact_now() && cycle <= early_until && longint'(ttc[tc]) <= expected) begin
        expected = longint'(ttc[tc]);
      end
      if (longint'(ttc[tc]) != expected) begin
        fail($sformatf("class %0d time to close %0d, expected %0d", tc, ttc[tc], expected));
      end
    end
    check_ahead();
    hold_h = hold_at(now_hist[2] + hold_adv);
    hold_r = hold_at(now_hist[2] + rel_adv);
    expect_hold = (hold_adv >= rel_adv) ? (hold_h || hold_r) : (hold_h && hold_r);
    if (hold !== expect_hold && ((cycle <= late_until && hold === late_hold) ||
                                 cycle <= hold_late_until ||
                                 (cycle <= early_until &&
                                  (hold_adv > CANCEL_HOLD_ADV_NS || rel_adv > CANCEL_HOLD_ADV_NS)))) begin
      tolerated++;
    end else if (hold !== expect_hold) begin
      fail($sformatf("hold %b, expected %b (advances %0d %0d)", hold, expect_hold, hold_adv, rel_adv
           ));
      if (errors < 3) begin
        for (
            int seg = (index > 2) ? index - 2 : 0; seg < index + 5 && seg < timeline.size(); seg++
        ) begin
          $display("  segment %0d..%0d gates %b hold %b", timeline[seg].start - now_hist[2],
                   timeline[seg].stop - now_hist[2], timeline[seg].gates, timeline[seg].hold);
        end
      end
    end
    if (hold) begin
      holds_seen++;
    end
  endtask

  // block time advances 3.125 ns a cycle on average, in steps of 3 and 4
  longint jump_to = 0;
  bit jump = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    fraction = fraction + 3125;
    time_step <= jump;
    if (jump) begin
      now <= time_t'(jump_to);
      jump = 1'b0;
    end else begin
      now <= now + time_t'(fraction / 1000);
    end
    fraction = fraction % 1000;
  end

  // stream busy times change now and then, from idle to longer than a window segment
  always @(posedge clk) begin
    if ($urandom % 500 == 0) begin
      busy[$urandom%2] <= (WIRE_NS_W + 1)'(($urandom % 4 == 0) ? 0 : $urandom % 3000);
    end
  end

  always @(negedge clk) begin
    busy_hist[1] = busy_hist[0];
    busy_hist[0][0] = int'(busy[0]);
    busy_hist[0][1] = int'(busy[1]);
    now_hist[2] = now_hist[1];
    now_hist[1] = now_hist[0];
    now_hist[0] = longint'(now);
    if (skip > 0) begin
      skip--;
    end else if (checking && rst_n) begin
      check_outputs();
    end
    far_gap = (dut.far_valid || dut.gen_q == dut.G_RESUME || !checking) ? 0 : far_gap + 1;
    if (far_gap > far_gap_max) begin
      far_gap_max = far_gap;
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // the admin bank and registers equal the operational ones again, as after a sync
  task automatic restore_admin();
    for (int index = 0; index < GCL_DEPTH; index++) begin
      ram[!ver][index] = ram[ver][index];
    end
    sched_cfg[!ver] = sched_cfg[ver];
    written <= 1'b0;
  endtask

  task automatic flip_at(longint at);
    wait_until(at);
    flip <= 1'b1;
    @(posedge clk);
    flip <= 1'b0;
    pending <= 1'b0;
    ver <= !ver;
    wait_cycles(SETTLE_CYCLES);
    restore_admin();
  endtask

  task automatic wait_until(longint at);
    while (longint'(now) < at) begin
      @(posedge clk);
    end
  endtask

  // Lists of up to 256 entries of 128 ns and somewhat longer, with zero intervals now and
  // then. Each class follows one pattern, the patterns dealt out at random: open in every
  // entry, in all but one, in runs of up to 256 and of up to 64 entries, in every other
  // entry, never, at both ends of the cycle only, and at random.
  function automatic list_t run_list();
    list_t list;
    longint offset[GCL_DEPTH];
    longint sum;
    int kinds[NUM_TC];
    int zeros;
    list.len = urand(0, 1) ? urand(200, GCL_DEPTH) : urand(1, GCL_DEPTH);
    for (int index = 0; index < GCL_DEPTH; index++) begin
      list.entries[index] = '0;
    end
    sum = 0;
    zeros = 0;
    for (int index = 0; index < list.len; index++) begin
      int pick;
      pick = urand(0, 9);
      offset[index] = sum;
      if (pick == 9 && zeros < 3 && index < list.len - 1) begin
        list.entries[index].interval = '0;
        zeros++;
      end else begin
        list.entries[index].interval = 32'((pick < 6) ? 128 : urand(129, 400));
        zeros = 0;
      end
      sum += longint'(list.entries[index].interval);
      list.entries[index].op = (urand(0, 9) < 7) ? GCL_SET_GATES :
          (urand(0, 1) ? GCL_SET_AND_HOLD : GCL_SET_AND_RELEASE);
    end
    for (int tc = 0; tc < NUM_TC; tc++) begin
      kinds[tc] = tc;
    end
    kinds.shuffle();
    for (int tc = 0; tc < NUM_TC; tc++) begin
      int left;
      bit open;
      int closed_at;
      int head_len;
      int tail_len;
      left = 0;
      open = 1'b0;
      closed_at = urand(0, list.len - 1);
      head_len = urand(1, (list.len + 1) / 2);
      tail_len = urand(1, (list.len + 1) / 2);
      for (int index = 0; index < list.len; index++) begin
        bit gate;
        if (left == 0) begin
          open = !open;
          left = (kinds[tc] == 2) ? (open ? urand(1, 256) : urand(1, 4)) :
              (open ? urand(1, 64) : urand(1, 3));
        end
        left--;
        case (kinds[tc])
          0: gate = 1'b1;
          1: gate = index != closed_at;
          2, 6: gate = open;
          3: gate = index % 2 == 0;
          4: gate = 1'b0;
          5: gate = index < head_len || index >= list.len - tail_len;
          default: gate = urand(0, 9) < 7;
        endcase
        list.entries[index].gates[tc] = gate;
      end
    end
    // the cycle ends with the last entry, stretches it, or ends inside an earlier entry
    // of 128 ns or more, after which no entry forms a segment
    case (urand(0, 2))
      0: list.cycle = sum;
      1: list.cycle = sum + urand(0, 300);
      default: begin
        int last;
        last = urand(0, list.len - 1);
        while (last > 0 && list.entries[last].interval < 128) begin
          last--;
        end
        list.cycle = offset[last] + ((list.entries[last].interval < 128) ? 128 :
            urand(128, int'(list.entries[last].interval)));
      end
    endcase
    if (list.cycle < 128) begin
      list.cycle = 128;
    end
    list.ext = urand(0, 1) ? 0 : urand(int'(list.cycle / 4), int'(list.cycle));
    return list;
  endfunction

  function automatic list_t random_list(int max_len, int min_interval, int max_interval);
    list_t  list;
    longint sum;
    if (run_lists) begin
      return run_list();
    end
    list.len = urand(1, max_len);
    sum = 0;
    for (int index = 0; index < GCL_DEPTH; index++) begin
      list.entries[index] = '0;
    end
    for (int index = 0; index < list.len; index++) begin
      list.entries[index].gates = NUM_TC'($urandom);
      list.entries[index].op = gcl_op_e'($urandom % 4);
      list.entries[index].interval = 32'(urand(min_interval, max_interval));
      sum += longint'(list.entries[index].interval);
    end
    // the cycle is sometimes longer than the entries, so the last one is stretched, and
    // sometimes shorter, so entries are cut
    case ($urandom % 3)
      0: list.cycle = sum;
      1: list.cycle = sum + urand(min_interval, max_interval);
      default: list.cycle = (sum > longint'(2 * min_interval)) ? sum - min_interval / 2 : sum;
    endcase
    list.ext = urand(0, 1) ? 0 : urand(min_interval, 2 * max_interval);
    return list;
  endfunction

  function automatic sched_cfg_t cfg_of(const ref list_t list);
    sched_cfg_t cfg;
    cfg.gcl_len = GCL_LEN_W'(list.len);
    cfg.cycle_time = 32'(list.cycle);
    cfg.cycle_ext = 32'(list.ext);
    cfg.hold_adv = HOLD_ADV_W'(hold_adv);
    cfg.rel_adv = HOLD_ADV_W'(rel_adv);
    return cfg;
  endfunction

  // stage a list in the admin bank and commit it at an effective time, as the commit engine
  // and the table sync would
  task automatic commit(const ref list_t list, input longint at, input bit write,
                        input bit cancel_it, output longint cancel_time);
    int check_cycles;
    cancel_time = 0;
    check_cycles = 0;
    if (write) begin
      store_list(!ver, list);
      sched_cfg[!ver] = cfg_of(list);
      written <= 1'b1;
      // the list check runs now and then: its run values are not written yet, and the
      // engine must not take them before it ends
      if (urand(0, 1)) begin
        check_cycles = urand(1, 20);
        for (int index = 0; index < GCL_DEPTH; index++) begin
          ram[!ver][index].run = {NUM_TC{gcl_run_t'($urandom)}};
        end
        check_busy <= 1'b1;
      end
    end
    @(posedge clk);
    eff <= time_t'(at);
    pending <= 1'b1;
    // the engine needs some cycles to see a new effective time and build past it
    skip = 40;
    if (check_cycles > 0) begin
      wait_cycles(check_cycles);
      store_list(!ver, list);
      check_busy <= 1'b0;
      checks_run++;
    end
    if (cancel_it) begin
      wait_cycles(urand(20, 200));
      cancel  <= 1'b1;
      pending <= 1'b0;
      @(posedge clk);
      // sampled before this edge's update, so this is the time of the cancel cycle
      cancel_time = longint'(now);
      cancel <= 1'b0;
      restore_admin();
      return;
    end
    flip_at(at);
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < GCL_DEPTH; index++) begin
        ram[bank][index] = '0;
      end
    end
    sched_cfg = '0;
    ver <= 1'b0;
    wait_cycles(3);
    rst_n <= 1'b1;
    wait_cycles(3);
  endtask

  // reference of the running list: what came before it, and the list from its start
  // A resumed list is built from the cycle start at or before its resume time, and what lies
  // before the resume time is left out.
  seg_t prefix[$];
  list_t current;
  longint base;
  longint build_start;
  longint clip_before = 0;

  function automatic void rebuild(longint switch_time);
    int first;
    timeline = prefix;
    runs_dirty = 1'b1;
    first = timeline.size();
    if (current.len == 0 || current.cycle == 0) begin
      emit(base, (switch_time > 0) ? switch_time : 64'h7fff_ffff_ffff_ffff, '1, GCL_SET_GATES,
           1'b1);
    end else begin
      build(current, build_start, build_start,
            ((longint'(now) > build_start) ? longint'(now) : build_start) +
                60 * (current.cycle + current.ext + 1) + 400_000,
            switch_time, 1'b1);
    end
    while (timeline.size() > first && timeline[first].stop <= clip_before) begin
      timeline.delete(first);
    end
    if (timeline.size() > first && timeline[first].start < clip_before) begin
      timeline[first].start = clip_before;
    end
    if (switch_time > 0) begin
      cut_at(switch_time);
    end
  endfunction

  function automatic void start_list(const ref list_t list, input longint at);
    prefix = timeline;
    while (prefix.size() > 1 && prefix[0].stop <= longint'(now) - 20_000) begin
      void'(prefix.pop_front());
    end
    current = list;
    base = at;
    build_start = at;
    clip_before = 0;
    rebuild(0);
  endfunction

  function automatic void count_continued(longint at);
    int old_index;
    int new_index;
    old_index = find(at - 1);
    new_index = find(at);
    if (old_index >= 0 && new_index >= 0) begin
      continued += $countones(timeline[old_index].gates & timeline[new_index].gates);
    end
  endfunction

  function automatic longint last_boundary(longint origin, longint period, longint at);
    if (at >= origin) begin
      return origin + ((at - origin) / period) * period;
    end
    return origin - ((origin - at + period - 1) / period) * period;
  endfunction

  // held state from ts to the resume time, then the list in its own phase
  function automatic void resume_model(longint ts, longint resume_time,
                                       logic [NUM_TC-1:0] held_gates, bit held_hold,
                                       const ref list_t list, input longint list_base);
    cut_at(ts);
    trim_before(ts);
    emit_hold(ts, resume_time, held_gates, held_hold);
    prefix = timeline;
    current = list;
    base = list_base;
    build_start = last_boundary(list_base, list.cycle, resume_time);
    clip_before = resume_time;
    rebuild(0);
    early_until = cycle + RESUME_CYCLES;
    resumes++;
  endfunction

  task automatic run_commits(int commits, bit late, bit unwritten_some, bit cancel_some);
    list_t  next;
    longint at;
    current.len = 0;
    current.cycle = 0;
    current.ext = 0;
    base = 0;
    prefix.delete();
    rebuild(0);
    checking = 1'b1;
    for (int round = 0; round < commits; round++) begin
      bit write;
      bit cancel_it;
      longint reach;
      next = random_list(8, 200, 1500);
      write = !(unwritten_some && round > 0 && urand(0, 2) == 0);
      cancel_it = cancel_some && round > 0 && urand(0, 2) == 0;
      if (late) begin
        next.ext = 0;
      end
      reach = (current.len == 0) ? 4000 : reach_cycles * (current.cycle + current.ext) + 12_000;
      at = longint'(now) + (late ? 4000 + urand(0, 400) : reach + urand(0, 3000));
      if (cancel_it) begin
        longint cancel_time;
        commit(next, at, 1'b1, 1'b1, cancel_time);
        rebuild(0);
      end else if (write) begin
        skip = 40;
        rebuild(at);
        start_list(next, at);
        count_continued(at);
        commit(next, at, 1'b1, 1'b0, at);
      end else begin
        // a commit that leaves the list unwritten changes nothing in its timeline
        commit(next, at, 1'b0, 1'b0, at);
      end
      wait_cycles(urand(100, 3000));
    end
    wait_cycles(2000);
    checking = 1'b0;
  endtask

  function automatic longint next_boundary(longint base, longint period, longint threshold);
    longint remainder;
    if (period == 0) begin
      return threshold;
    end
    if (threshold >= base) begin
      remainder = (threshold - base) % period;
      return (remainder == 0) ? threshold : threshold + period - remainder;
    end
    return threshold + ((base - threshold) % period);
  endfunction

  function automatic void trim_before(longint at);
    while (timeline.size() > 1 && timeline[0].stop <= at - 20_000) begin
      void'(timeline.pop_front());
    end
    runs_dirty = 1'b1;
  endfunction

  function automatic void cut_at(longint at);
    while (timeline.size() > 0 && timeline[$].start >= at) begin
      void'(timeline.pop_back());
    end
    if (timeline.size() > 0 && timeline[$].stop > at) begin
      timeline[$].stop = at;
    end
    runs_dirty = 1'b1;
  endfunction

  // time steps restart the running list at its next boundary after a closed gap
  task automatic run_steps(int steps);
    list_t  list;
    longint at;
    current.len = 0;
    current.cycle = 0;
    base = 0;
    prefix.delete();
    list = random_list(6, 200, 1500);
    hold_adv = urand(0, 150);
    rel_adv = urand(0, 150);
    for (int bank = 0; bank < 2; bank++) begin
      sched_cfg[bank].hold_adv = HOLD_ADV_W'(hold_adv);
      sched_cfg[bank].rel_adv  = HOLD_ADV_W'(rel_adv);
    end
    if (run_lists) begin
      pick_advances(1'b0);
    end
    at   = longint'(now) + 6000;
    skip = 40;
    rebuild(at);
    start_list(list, at);
    checking = 1'b1;
    commit(list, at, 1'b1, 1'b0, at);
    for (int round = 0; round < steps; round++) begin
      longint target;
      wait_cycles(urand(500, 4000));
      target = longint'(now) +
          (urand(0, 1) ? -longint'(urand(1000, 90_000)) : longint'(urand(100, 2_000_000)));
      @(negedge clk);
      jump_to = target;
      jump = 1'b1;
      @(posedge clk);
      // the step cycle and the one after, whose close times are not given
      skip = 2;
      begin
        logic [NUM_TC-1:0] held_gates;
        bit held_hold;
        held_gates = gates_at(now_hist[0]);
        held_hold  = hold_expect(now_hist[1]);
        resume_model(target, target + RESUME_LEAD_NS, held_gates, held_hold, current, base);
        if ($test$plusargs("trace")) begin
          $display(
              "step at cycle %0d to %0d, resume at %0d from cycle start %0d (base %0d cycle %0d)",
              cycle, target, target + RESUME_LEAD_NS, build_start, base, current.cycle);
        end
      end
      wait_cycles(urand(500, 4000));
    end
    wait_cycles(3000);
    checking = 1'b0;
  endtask

  // first cycle of a list that a commit at at ends, and whether it is stretched
  function automatic bit stretched_at(const ref list_t list, input longint origin, input longint at,
                                      output longint own_end);
    longint start;
    own_end = at;
    if (list.len == 0 || list.cycle == 0) begin
      return 1'b0;
    end
    start = origin;
    if (at - list.cycle - list.ext > origin) begin
      start = origin + ((at - list.cycle - list.ext - origin + list.cycle - 1) / list.cycle) *
          list.cycle;
    end
    own_end = start + list.cycle;
    return at > own_end;
  endfunction

  // stage a list and cancel it shortly before its effective time
  task automatic commit_cancel_at(const ref list_t list, input longint at, input longint target,
                                  output longint cancel_time, output logic [NUM_TC-1:0] held_gates,
                                  output bit held_hold);
    store_list(!ver, list);
    sched_cfg[!ver] = cfg_of(list);
    written <= 1'b1;
    @(posedge clk);
    eff <= time_t'(at);
    pending <= 1'b1;
    skip = 40;
    while (longint'(now) < target) begin
      @(posedge clk);
    end
    cancel  <= 1'b1;
    pending <= 1'b0;
    // coverage only: how far the engine had gone when the cancel came
    cancels_joined += int'(dut.joined_q);
    cancels_saved += int'(dut.sv_valid_q);
    @(posedge clk);
    cancel_time = longint'(now);
    held_gates  = gates_at(now_hist[1]);
    held_hold   = hold_expect(now_hist[2]);
    cancel <= 1'b0;
    if (cancel_time >= at) begin
      fail($sformatf("cancel at %0d is not before the effective time %0d", cancel_time, at));
    end
    restore_admin();
  endtask

  // Cancels after the engine has joined the new list, and in stretched cycles before and
  // after the old cycle's own end. The old list must go on unchanged, or resume in its phase
  // after a stretch.
  task automatic run_cancels(int commits);
    list_t  next;
    longint at;
    current.len = 0;
    current.cycle = 0;
    current.ext = 0;
    base = 0;
    build_start = 0;
    prefix.delete();
    rebuild(0);
    hold_adv = urand(0, 150);
    rel_adv  = urand(0, 150);
    for (int bank = 0; bank < 2; bank++) begin
      sched_cfg[bank].hold_adv = HOLD_ADV_W'(hold_adv);
      sched_cfg[bank].rel_adv  = HOLD_ADV_W'(rel_adv);
    end
    if (run_lists) begin
      pick_advances(1'b0);
    end
    checking = 1'b1;
    for (int round = 0; round < commits; round++) begin
      longint reach;
      next = random_list(8, 200, 1500);
      reach = (current.len == 0) ? 4000 : reach_cycles * (current.cycle + current.ext) + 12_000;
      at = longint'(now) + reach + urand(0, 3000);
      // the first rounds can cancel a list that replaces no running list
      if (urand(0, 3) == 0 || (round >= 2 && current.len == 0)) begin
        skip = 40;
        rebuild(at);
        start_list(next, at);
        commit(next, at, 1'b1, 1'b0, at);
      end else begin
        seg_t saved_prefix[$];
        list_t saved_list;
        longint saved_base;
        longint saved_start;
        longint saved_clip;
        longint own_end;
        longint target;
        longint cancel_time;
        logic [NUM_TC-1:0] held_gates;
        bit held_hold;
        bit stretch;
        saved_prefix = prefix;
        saved_list = current;
        saved_base = base;
        saved_start = build_start;
        saved_clip = clip_before;
        stretch = stretched_at(current, build_start, at, own_end);
        if (stretch && urand(0, 1)) begin
          target = own_end - 300 + urand(0, int'(at - own_end) + 300);
        end else if (urand(0, 2) == 0) begin
          target = at - urand(12, 40);
        end else begin
          target = at - urand(12, 3000);
        end
        if (target > at - 12) begin
          target = at - 12;
        end
        skip = 40;
        rebuild(at);
        start_list(next, at);
        commit_cancel_at(next, at, target, cancel_time, held_gates, held_hold);
        skip = 1;
        if ($test$plusargs("trace")) begin
          $display(
              "cycle %0d: cancel at %0d of a commit at %0d, own end %0d, stretched %0b, list base %0d start %0d cycle %0d ext %0d",
              cycle, cancel_time, at, own_end, stretch, saved_base, saved_start, saved_list.cycle,
              saved_list.ext);
        end
        if (stretch && cancel_time >= own_end) begin
          resume_model(cancel_time, cancel_time + CANCEL_LEAD_NS, held_gates, held_hold, saved_list,
                       saved_base);
        end else begin
          prefix = saved_prefix;
          current = saved_list;
          base = saved_base;
          build_start = saved_start;
          clip_before = saved_clip;
          rebuild(0);
          late_gates  = held_gates;
          late_hold   = held_hold;
          late_until  = cycle + CANCEL_LATE_CYCLES;
          early_until = cycle + CANCEL_EARLY_CYCLES;
          restores++;
        end
      end
      wait_cycles(urand(100, 3000));
    end
    wait_cycles(2000);
    checking = 1'b0;
  endtask

  // A commit pending across a step: its effective time after the resume time, inside the
  // hold, or passed by the step, which then flips the commit in the step cycle. With
  // cancel_in_hold every commit falls inside the hold and is cancelled before its effective
  // time, so the old list resumes at the step's own resume time.
  task automatic run_step_commits(int rounds, bit cancel_in_hold);
    list_t  list;
    longint at;
    current.len = 0;
    current.cycle = 0;
    base = 0;
    prefix.delete();
    list = random_list(6, 200, 1500);
    hold_adv = urand(0, 150);
    rel_adv = urand(0, 150);
    for (int bank = 0; bank < 2; bank++) begin
      sched_cfg[bank].hold_adv = HOLD_ADV_W'(hold_adv);
      sched_cfg[bank].rel_adv  = HOLD_ADV_W'(rel_adv);
    end
    if (run_lists) begin
      pick_advances(1'b0);
    end
    at   = longint'(now) + 6000;
    skip = 40;
    rebuild(at);
    start_list(list, at);
    checking = 1'b1;
    commit(list, at, 1'b1, 1'b0, at);
    for (int round = 0; round < rounds; round++) begin
      list_t next;
      list_t old_list;
      longint old_base;
      longint now_before;
      longint target;
      int kind;
      logic [NUM_TC-1:0] held_gates;
      bit held_hold;
      bit cancelled;
      wait_cycles(urand(500, 3000));
      next = random_list(6, 200, 1500);
      kind = cancel_in_hold ? 2 : urand(0, 3);
      cancelled = 1'b0;
      now_before = longint'(now);
      if (kind == 0) begin
        // backward, effective time after the resume and far enough that the old list's cycles
        // are all decided knowing it
        target = now_before - urand(1000, 15_000);
        at = now_before + 8 * (current.cycle + current.ext) + 12_000 + urand(0, 8000);
      end else begin
        target = now_before + urand(10_000, 200_000);
        if (kind == 1) begin
          // room for a second step inside the hold whose resume time is still before it
          at = target + RESUME_LEAD_NS + 2500 + urand(300, 3 * int'(current.cycle + current.ext));
        end else if (kind == 2) begin
          // now and then a held segment shorter than the shortest segment of a list
          if (!cancel_in_hold && urand(0, 2) == 0) begin
            at = target + urand(60, 127);
          end else begin
            at = target + urand(cancel_in_hold ? 600 : 200, int'(RESUME_LEAD_NS) - 200);
          end
        end else begin
          at = now_before + urand(6000, int'(target - now_before) - 100);
        end
      end
      old_list = current;
      old_base = base;
      skip = 40;
      rebuild(at);
      start_list(next, at);
      store_list(!ver, next);
      sched_cfg[!ver] = cfg_of(next);
      written <= 1'b1;
      @(posedge clk);
      eff <= time_t'(at);
      pending <= 1'b1;
      wait_cycles(urand(50, 300));
      @(negedge clk);
      jump_to = target;
      jump = 1'b1;
      @(posedge clk);
      skip = 2;
      hold_late_until = cycle + STEP_HOLD_LATE_CYCLES;
      held_gates = gates_at(now_hist[0]);
      held_hold = hold_expect(now_hist[1]);
      if ($test$plusargs("trace")) begin
        $display("cycle %0d: step to %0d with a commit at %0d (case %0d)", cycle, target, at, kind);
      end
      if (target >= at) begin
        flip <= 1'b1;
        resume_model(target, target + RESUME_LEAD_NS, held_gates, held_hold, next, at);
        @(posedge clk);
        flip <= 1'b0;
        pending <= 1'b0;
        ver <= !ver;
      end else begin
        if (kind == 2) begin
          cut_at(target);
          trim_before(target);
          emit_hold(target, at, held_gates, held_hold);
          start_list(next, at);
          early_until = cycle + RESUME_CYCLES;
          if (cancel_in_hold) begin
            longint cancel_target;
            longint cancel_time;
            cancel_target = target + urand(60, int'(at - target) - 60);
            while (longint'(now) < cancel_target) begin
              @(posedge clk);
            end
            cancel  <= 1'b1;
            pending <= 1'b0;
            @(posedge clk);
            cancel_time = longint'(now);
            cancel <= 1'b0;
            cancelled = 1'b1;
            skip = 2;
            if (cancel_time >= at) begin
              fail($sformatf("cancel at %0d is not before the effective time %0d", cancel_time, at
                   ));
            end
            resume_model(target, target + RESUME_LEAD_NS, held_gates, held_hold, old_list,
                         old_base);
            cancels_in_hold++;
            if ($test$plusargs("trace")) begin
              $display("cycle %0d: cancel at %0d inside the hold, resume at %0d", cycle,
                       cancel_time, target + RESUME_LEAD_NS);
            end
          end
        end else begin
          resume_model(target, target + RESUME_LEAD_NS, held_gates, held_hold, old_list, old_base);
          rebuild(at);
          start_list(next, at);
          // a second step inside the hold keeps the state held at the first
          if (kind == 1 && urand(0, 1)) begin
            wait_cycles(urand(20, 300));
            @(negedge clk);
            target = longint'(now) + urand(20, 1500);
            jump_to = target;
            jump = 1'b1;
            @(posedge clk);
            skip = 2;
            resume_model(target, target + RESUME_LEAD_NS, held_gates, held_hold, old_list,
                         old_base);
            rebuild(at);
            start_list(next, at);
            if ($test$plusargs("trace")) begin
              $display("cycle %0d: second step to %0d", cycle, target);
            end
          end
        end
        if (!cancelled) begin
          while (longint'(now) < at) begin
            @(posedge clk);
          end
          flip <= 1'b1;
          @(posedge clk);
          flip <= 1'b0;
          pending <= 1'b0;
          ver <= !ver;
        end
      end
      wait_cycles(SETTLE_CYCLES);
      restore_admin();

      // a second step after the commit has ended the hold holds the new list's state
      if (kind == 2 && !cancelled && longint'(now) + 200 < target + RESUME_LEAD_NS) begin
        longint first_resume;
        first_resume = target + RESUME_LEAD_NS;
        wait_cycles(urand(1, 20));
        @(negedge clk);
        target = longint'(now) + urand(20, 1500);
        jump_to = target;
        jump = 1'b1;
        @(posedge clk);
        skip = 2;
        held_gates = gates_at(now_hist[0]);
        held_hold = hold_expect(now_hist[1]);
        resume_model(target, target + RESUME_LEAD_NS, held_gates, held_hold, next, at);
        second_steps++;
        if ($test$plusargs("trace")) begin
          $display("cycle %0d: second step to %0d after the flip, first resume at %0d", cycle,
                   target, first_resume);
        end
      end
    end
    wait_cycles(3000);
    checking = 1'b0;
  endtask

  // A step while the list check of a commit runs, with the effective time after the resume
  // time. The commit is not pending for the guard band until its check ends, so the held
  // state's close is given from the sixth cycle after the step. Some steps fall in the last
  // cycles of the check, and some checks refuse the commit, which leaves the old list running.
  task automatic run_step_checks(int rounds);
    list_t  list;
    longint at;
    current.len = 0;
    current.cycle = 0;
    base = 0;
    prefix.delete();
    list = random_list(6, 200, 1500);
    hold_adv = urand(0, 150);
    rel_adv = urand(0, 150);
    for (int bank = 0; bank < 2; bank++) begin
      sched_cfg[bank].hold_adv = HOLD_ADV_W'(hold_adv);
      sched_cfg[bank].rel_adv  = HOLD_ADV_W'(rel_adv);
    end
    at   = longint'(now) + 6000;
    skip = 40;
    rebuild(at);
    start_list(list, at);
    checking = 1'b1;
    commit(list, at, 1'b1, 1'b0, at);
    for (int round = 0; round < rounds; round++) begin
      list_t next;
      list_t old_list;
      longint old_base;
      longint now_before;
      longint target;
      int kind;
      int check_cycles;
      int before_step;
      logic [NUM_TC-1:0] held_gates;
      bit held_hold;
      wait_cycles(urand(500, 3000));
      next = random_list(6, 200, 1500);
      old_list = current;
      old_base = base;

      // forward steps early in the check, backward steps anywhere in it, steps in its last
      // cycles and steps before a refusal
      kind = round % 4;
      check_cycles = urand(300, 800);
      if (kind == 2) begin
        before_step = check_cycles - urand(0, STEP_BLIND_CYCLES);
      end else if (kind == 0) begin
        before_step = urand(20, 100);
      end else begin
        before_step = urand(20, check_cycles - int'(STEP_BLIND_CYCLES) - 1);
      end
      now_before = longint'(now);
      target = (kind == 0 || urand(0, 1)) ? now_before + urand(1000, 4000) :
          now_before - urand(1000, 15_000);
      at = ((target > now_before) ? target : now_before) + RESUME_LEAD_NS +
          8 * (current.cycle + current.ext) + 12_000 + 4 * check_cycles + urand(0, 8000);

      // arm with the run values not yet written
      store_list(!ver, next);
      sched_cfg[!ver] = cfg_of(next);
      for (int index = 0; index < GCL_DEPTH; index++) begin
        ram[!ver][index].run = {NUM_TC{gcl_run_t'($urandom)}};
      end
      written <= 1'b1;
      check_busy <= 1'b1;
      @(posedge clk);
      eff <= time_t'(at);
      pending <= 1'b1;
      wait_cycles(before_step);

      @(negedge clk);
      jump_to = target;
      jump = 1'b1;
      @(posedge clk);
      skip = 2;
      hold_late_until = cycle + STEP_HOLD_LATE_CYCLES;
      // this cycle count is still that of the cycle before the step
      exact_from = cycle + STEP_BLIND_CYCLES + 3;
      exact_until = exact_from + STEP_EXACT_CYCLES;
      exact_close = target + RESUME_LEAD_NS;
      held_gates = gates_at(now_hist[0]);
      held_hold = hold_expect(now_hist[1]);
      resume_model(target, target + RESUME_LEAD_NS, held_gates, held_hold, old_list, old_base);
      if (kind == 2) begin
        steps_at_check_end++;
      end else begin
        steps_in_check++;
      end
      if ($test$plusargs("trace")) begin
        $display("cycle %0d: step to %0d, %0d cycles into a check of %0d, commit at %0d (case %0d)",
                 cycle, target, before_step, check_cycles, at, kind);
      end

      if (before_step < check_cycles) begin
        wait_cycles(check_cycles - before_step);
      end
      if (kind == 3) begin
        // the refusal cancels in the last cycle of the check
        cancel <= 1'b1;
        @(posedge clk);
        cancel <= 1'b0;
        pending <= 1'b0;
        check_busy <= 1'b0;
        restore_admin();
        refusals++;
        if (early_until < cycle + EVENT_EARLY_CYCLES + 2) begin
          early_until = cycle + EVENT_EARLY_CYCLES + 2;
        end
        continue;
      end
      store_list(!ver, next);
      check_busy <= 1'b0;
      checks_run++;
      // The outputs of the last cycle of the check and of the one after still show the
      // timeline without the commit. Inside the exact span every close is capped at the resume
      // time, which the commit does not move.
      if (cycle > exact_until) begin
        skip = 2;
      end
      if (early_until < cycle + EVENT_EARLY_CYCLES + 2) begin
        early_until = cycle + EVENT_EARLY_CYCLES + 2;
      end
      rebuild(at);
      start_list(next, at);

      flip_at(at);
    end
    wait_cycles(3000);
    checking = 1'b0;
  endtask

  // steps while no list runs: every gate stays open throughout
  task automatic run_idle_steps(int steps);
    timeline.delete();
    runs_dirty = 1'b1;
    emit(0, 64'h7fff_ffff_ffff_ffff, '1, GCL_SET_GATES, 1'b1);
    checking = 1'b1;
    for (int round = 0; round < steps; round++) begin
      wait_cycles(urand(20, 400));
      @(negedge clk);
      jump_to = longint'(now) +
          (urand(0, 1) ? -longint'(urand(1000, 90_000)) : longint'(urand(100, 2_000_000)));
      jump = 1'b1;
      @(posedge clk);
      skip = 1;
    end
    wait_cycles(200);
    checking = 1'b0;
  endtask

  // hold and release advances up to the bound, or only at 600 and 640 ns
  task automatic pick_advances(bit far);
    int choices[5] = '{0, 128, 600, 640, -1};
    hold_adv = far ? (urand(0, 1) ? 600 : 640) : choices[urand(0, 4)];
    rel_adv  = far ? (urand(0, 1) ? 600 : 640) : choices[urand(0, 4)];
    if (hold_adv < 0) hold_adv = urand(0, 640);
    if (rel_adv < 0) rel_adv = urand(0, 640);
    for (int bank = 0; bank < 2; bank++) begin
      sched_cfg[bank].hold_adv = HOLD_ADV_W'(hold_adv);
      sched_cfg[bank].rel_adv  = HOLD_ADV_W'(rel_adv);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "commit";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    tc_preempt = NUM_TC'($urandom);
    now = time_t'(64'd1_000_000_000) + time_t'($urandom % 100000);
    reset_dut();
    wait_cycles(10);
    case (test_name)
      "commit": run_commits(12, 1'b0, 1'b0, 1'b0);
      "late": run_commits(12, 1'b1, 1'b0, 1'b0);
      "unwritten": run_commits(12, 1'b0, 1'b1, 1'b0);
      "cancel": run_commits(12, 1'b0, 1'b0, 1'b1);
      "cancel_join": run_cancels(40);
      "hold": begin
        hold_adv = urand(0, 150);
        rel_adv  = urand(0, 150);
        for (int bank = 0; bank < 2; bank++) begin
          sched_cfg[bank].hold_adv = HOLD_ADV_W'(hold_adv);
          sched_cfg[bank].rel_adv  = HOLD_ADV_W'(rel_adv);
        end
        run_commits(8, 1'b0, 1'b0, 1'b0);
      end
      "step": run_steps(8);
      "step_commit": run_step_commits(16, 1'b0);
      "step_cancel": run_step_commits(12, 1'b1);
      "step_check": run_step_checks(16);
      "idle_step": run_idle_steps(40);
      "runs": begin
        run_lists = 1'b1;
        reach_cycles = 2;
        pick_advances(1'b0);
        run_commits(10, 1'b0, 1'b0, 1'b0);
      end
      "runs_cancel": begin
        run_lists = 1'b1;
        reach_cycles = 2;
        run_cancels(16);
      end
      "runs_step": begin
        run_lists = 1'b1;
        run_steps(8);
      end
      "hold_far": begin
        run_lists = 1'b1;
        reach_cycles = 2;
        pick_advances(1'b1);
        run_commits(8, 1'b0, 1'b0, 1'b0);
      end
      default: fail({"unknown test ", test_name});
    endcase
    if (checks < 1000) begin
      fail($sformatf("only %0d checks", checks));
    end
    if (ahead_checks < 1000 || (test_name != "idle_step" && openings_seen == 0)) begin
      fail(
          $sformatf(
          "only %0d look-ahead checks and %0d openings inside the lead", ahead_checks, openings_seen
          ));
    end
    if (test_name == "commit" && (cuts + stretches) == 0) begin
      fail("no cycle ended at an effective time");
    end
    if (test_name == "cancel_join" && (restores == 0 || resumes == 0 || cancels_joined == 0)) begin
      fail($sformatf(
           "%0d cancels went back to the old list (%0d after the join) and %0d resumed it",
           restores,
           cancels_joined,
           resumes
           ));
    end
    if ((test_name == "step" || test_name == "step_commit") && resumes == 0) begin
      fail("no list resumed after a step");
    end
    if (test_name == "step_commit" && second_steps == 0) begin
      fail("no second step after a commit ended the hold");
    end
    if (test_name == "step_check" &&
        (exact_checks == 0 || steps_in_check == 0 || steps_at_check_end == 0 || refusals == 0)) begin
      fail($sformatf(
           "%0d exact closes after %0d steps in a check and %0d at its end, %0d refusals",
           exact_checks,
           steps_in_check,
           steps_at_check_end,
           refusals
           ));
    end
    if (test_name == "step_cancel" && cancels_in_hold == 0) begin
      fail("no commit was cancelled inside the hold of a step");
    end
    if (test_name == "runs" && (cuts == 0 || stretches == 0 || continued == 0)) begin
      fail($sformatf("%0d cut and %0d stretched cycles, %0d runs through an effective time", cuts,
                     stretches, continued));
    end
    if (errors == 0) begin
      $display(
          "PASS gcl %s seed %0d: %0d checks (%0d look-ahead, %0d at openings), %0d cut and %0d stretched cycles, %0d hold cycles, %0d restores (%0d of a changed list, %0d after the join), %0d resumes, %0d late or early cycles, %0d runs through an effective time, far close withheld up to %0d cycles",
          test_name, seed, checks, ahead_checks, openings_seen, cuts, stretches, holds_seen,
          restores, cancels_saved, cancels_joined, resumes, tolerated, continued, far_gap_max);
    end else begin
      $display("FAIL gcl %s seed %0d: %0d errors", test_name, seed, errors);
    end
    $finish;
  end

  initial begin
    #(CLK_HALF_NS * 2 * 64'd3_000_000);
    $display("ERROR %s: watchdog", test_name);
    $display("FAIL gcl %s seed %0d: watchdog", test_name, seed);
    $finish;
  end

endmodule
