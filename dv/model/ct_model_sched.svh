localparam logic [15:0] REG_PORT_GCL_LEN = 16'h0018;
localparam logic [15:0] REG_PORT_CYCLE_TIME = 16'h001C;
localparam logic [15:0] REG_PORT_CYCLE_EXT = 16'h0020;
localparam logic [15:0] REG_PORT_HOLD_ADV = 16'h0024;
localparam logic [15:0] REG_PORT_REL_ADV = 16'h0028;
localparam logic [15:0] REG_PORT_CBS_CTRL = 16'h002C;
localparam logic [15:0] REG_PORT_MAX_SDU = 16'h0040;
localparam logic [15:0] REG_PORT_CBS_IDLE = 16'h0060;
localparam logic [15:0] REG_PORT_CBS_SEND = 16'h0064;
localparam logic [15:0] REG_PORT_CBS_HI = 16'h0068;
localparam logic [15:0] REG_PORT_CBS_LO = 16'h006C;
localparam logic [15:0] REG_PORT_CBS_STRIDE = 16'h0010;
localparam logic [15:0] REG_CLASS_CNT_BASE = 16'h2400;
localparam logic [15:0] REG_CLASS_CNT_STRIDE = 16'h0040;

localparam longint SCHED_NEVER_NS = 64'h3fff_ffff_ffff_ffff;
// a shaper's send window saturates here
localparam longint CBS_WINDOW_MAX_NS = 524_287;
// E(c) - t and L(c) saturate here
localparam longint CLOSE_LIMIT_NS = 262_143;
// list check at ARM, and the largest hold or release advance a commit accepts
localparam longint GCL_MIN_SEGMENT_NS = 128;
localparam int unsigned GCL_ZERO_RUN_LIMIT = 12;
localparam longint HOLD_ADV_LIMIT_NS = 640;
localparam int unsigned DECISION_SEGMENTS = 7;
localparam int unsigned WIRE_EXTRA_BYTES = 24;
localparam int unsigned WIRE_PAD_BYTES = 60;
localparam longint GCL_RESUME_NS = 4096;
// block time from which the advanced hold edges are taken on the resumed list, 400 cycles after a
// step
localparam longint GCL_RESUME_READY_NS = 1250;

typedef class ct_window;

// one stretch of a port timeline over which the gates and the hold state stay the same
typedef struct {
  longint            start_ns;
  longint            end_ns;
  logic [NUM_TC-1:0] gates;
  bit                hold;
  bit                uncertain;
} gate_segment_t;

// one gate control list as committed
class ct_gcl;
  gcl_entry_t entry       [$];
  longint     cycle_ns;
  longint     extension_ns;

  function new(longint cycle = 0, longint extension = 0);
    cycle_ns     = cycle;
    extension_ns = extension;
  endfunction

  function void add(gcl_op_e op, logic [NUM_TC-1:0] gates, longint interval_ns);
    gcl_entry_t e;
    e.op       = op;
    e.gates    = gates;
    e.interval = 32'(interval_ns);
    entry.push_back(e);
  endfunction

  function bit running();
    return entry.size() != 0 && cycle_ns != 0;
  endfunction

  static function bit hold_after(gcl_op_e op, bit previous);
    if (op == GCL_SET_AND_HOLD) return 1'b1;
    if (op == GCL_SET_AND_RELEASE) return 1'b0;
    return previous;
  endfunction

  // The segment that covers offset in a cycle that lasts cycle_len, with the hold state carried
  // in from the previous cycle. The entries are laid out on the nominal cycle, each ending at
  // its interval or at the nominal end, and the last one running to the nominal end. A cut cycle
  // stops at cycle_len. In a stretched one the segment that reaches the nominal end lasts until
  // cycle_len, and no entry after it is laid out.
  function gate_segment_t segment_in_cycle(longint offset, longint cycle_len, bit hold_in);
    gate_segment_t s;
    longint from;
    longint to;
    bit hold;
    from = 0;
    hold = hold_in;
    s = '{start_ns: 0, end_ns: cycle_len, gates: '0, hold: hold_in, uncertain: 1'b0};
    for (int i = 0; i < entry.size(); i++) begin
      longint start_at;
      start_at = from;
      from += longint'(entry[i].interval);
      to = (i == entry.size() - 1 || from > cycle_ns) ? cycle_ns : from;
      if (to <= start_at) continue;
      if (to == cycle_ns || to > cycle_len) to = cycle_len;
      hold = hold_after(entry[i].op, hold);
      if (offset < to) begin
        s.start_ns = start_at;
        s.end_ns   = to;
        s.gates    = entry[i].gates;
        s.hold     = hold;
        return s;
      end
    end
    return s;
  endfunction

  // hold state at the end of a full cycle that started with hold 0
  function bit hold_at_cycle_end();
    gate_segment_t s;
    s = segment_in_cycle(cycle_ns - 1, cycle_ns, 1'b0);
    return s.hold;
  endfunction

  function string describe();
    string s;
    s = $sformatf("cycle %0d ext %0d:", cycle_ns, extension_ns);
    foreach (entry[i])
    s = {s, $sformatf(" %0d/%02x/%0d", entry[i].op, entry[i].gates, entry[i].interval)};
    return s;
  endfunction
endclass

typedef enum int {
  RUN_OPEN,
  RUN_LIST,
  RUN_HELD
} run_kind_e;

// floor of a / b for a positive b
function automatic longint floor_div(longint a, longint b);
  if (a >= 0) return a / b;
  return -((-a + b - 1) / b);
endfunction

// A list in service from start_ns until end_ns. Its cycles start at anchor_ns + n * cycle_ns,
// and the cycle at anchor_ns starts with hold state 0. A held run shows one state throughout.
class ct_gate_run;
  run_kind_e         kind;
  ct_gcl             list;
  longint            start_ns;
  longint            anchor_ns;
  longint            end_ns;
  longint            stretch_from_ns;
  logic [NUM_TC-1:0] held_gates;
  bit                held_hold;
  bit                uncertain;

  function new(ct_gcl l, longint start);
    list            = l;
    kind            = (l != null && l.running()) ? RUN_LIST : RUN_OPEN;
    start_ns        = start;
    anchor_ns       = start;
    end_ns          = SCHED_NEVER_NS;
    stretch_from_ns = SCHED_NEVER_NS;
    held_gates      = '0;
    held_hold       = 1'b0;
    uncertain       = 1'b0;
  endfunction

  function ct_gate_run copy();
    ct_gate_run r;
    r                 = new(list, start_ns);
    r.kind            = kind;
    r.anchor_ns       = anchor_ns;
    r.end_ns          = end_ns;
    r.stretch_from_ns = stretch_from_ns;
    r.held_gates      = held_gates;
    r.held_hold       = held_hold;
    r.uncertain       = uncertain;
    return r;
  endfunction

  // start of the cycle that covers t
  function longint cycle_start(longint t);
    if (t >= stretch_from_ns) return stretch_from_ns;
    if (t < anchor_ns) return anchor_ns;
    return anchor_ns + ((t - anchor_ns) / list.cycle_ns) * list.cycle_ns;
  endfunction

  function gate_segment_t segment(longint t);
    gate_segment_t s;
    longint cycle;
    longint cycle_len;
    bit hold_in;
    if (kind == RUN_HELD) begin
      s = '{start_ns: start_ns, end_ns: end_ns, gates: held_gates, hold: held_hold,
            uncertain: uncertain};
      return s;
    end
    if (kind != RUN_LIST) begin
      s = '{start_ns: start_ns, end_ns: end_ns, gates: '1, hold: 1'b0, uncertain: uncertain};
      return s;
    end
    cycle     = cycle_start(t);
    cycle_len = (cycle == stretch_from_ns) ? end_ns - cycle : list.cycle_ns;
    if (cycle + cycle_len > end_ns) cycle_len = end_ns - cycle;
    hold_in = (cycle == anchor_ns) ? 1'b0 : list.hold_at_cycle_end();
    s = list.segment_in_cycle(t - cycle, cycle_len, hold_in);
    s.start_ns += cycle;
    s.end_ns += cycle;
    if (s.start_ns < start_ns) s.start_ns = start_ns;
    s.uncertain = uncertain;
    return s;
  endfunction

  // Start of the segment that lies DECISION_SEGMENTS places before the first segment of the
  // cycle at cycle; this is when the engine decides how that cycle ends.
  function longint decision_ns(longint cycle);
    longint at;
    gate_segment_t s;
    at = cycle;
    for (int i = 0; i < DECISION_SEGMENTS; i++) begin
      if (at <= start_ns) return start_ns;
      s  = segment(at - 1);
      at = s.start_ns;
    end
    return at;
  endfunction
endclass

// every run of one port
class ct_gate_timeline;
  ct_gate_run run[$];

  function new();
    ct_gate_run first;
    first = new(null, 0);
    run.push_back(first);
  endfunction

  function ct_gate_timeline copy();
    ct_gate_timeline c;
    c = new();
    c.run.delete();
    foreach (run[i]) c.run.push_back(run[i].copy());
    return c;
  endfunction

  function int run_at(longint t);
    for (int i = run.size() - 1; i > 0; i--) if (t >= run[i].start_ns) return i;
    return 0;
  endfunction

  function gate_segment_t segment(longint t);
    return run[run_at(t)].segment(t);
  endfunction

  // the running list with nothing pending after it, or null
  function ct_gate_run settled_list();
    ct_gate_run last;
    last = run[run.size()-1];
    if (last.kind != RUN_LIST || last.end_ns != SCHED_NEVER_NS) return null;
    return last;
  endfunction

  // The old list reaches the effective time by stretching the cycle before it or by cutting the
  // cycle that covers it. A cycle decided before the effective time was known is never
  // stretched. The design may know the effective time up to early_ns before known_ns, and
  // doubt is set when that span falls too near a decision to tell.
  function void commit(ct_gcl list, longint effective_ns, longint known_ns, longint margin_ns,
                       longint early_ns, output bit stretched, output bit doubt);
    ct_gate_run old;
    ct_gate_run fresh;
    longint last_start;
    longint previous_start;
    longint decision;
    stretched = 0;
    doubt = 0;
    while (run.size() > 1 && run[run.size()-1].start_ns >= effective_ns) void'(run.pop_back());
    old = run[run.size()-1];
    if (old.kind == RUN_LIST) begin
      last_start     = old.cycle_start(effective_ns);
      previous_start = last_start - old.list.cycle_ns;
      if (last_start != effective_ns && previous_start >= old.start_ns &&
          effective_ns - last_start <= old.list.extension_ns) begin
        decision = old.decision_ns(previous_start);
        if (known_ns + margin_ns <= decision) begin
          old.stretch_from_ns = previous_start;
          stretched = 1;
        end else if (known_ns - early_ns <= decision + margin_ns) begin
          doubt = 1;
        end
      end
    end
    old.end_ns = effective_ns;
    fresh = new(list, effective_ns);
    run.push_back(fresh);
  endfunction

  // The list shows one state from step_ns and takes up its own phase at step_ns +
  // GCL_RESUME_NS, in the cycle P + n * C that covers that time, entered with hold state 0.
  function void hold_and_resume(ct_gate_run list_run, longint step_ns, logic [NUM_TC-1:0] gates,
                                bit hold, bit uncertain);
    ct_gate_run held;
    ct_gate_run resumed;
    longint resume_ns;
    longint cycle;
    resume_ns = step_ns + GCL_RESUME_NS;
    cycle = list_run.list.cycle_ns;
    held = new(null, step_ns);
    held.kind = RUN_HELD;
    held.end_ns = resume_ns;
    held.held_gates = gates;
    held.held_hold = hold;
    held.uncertain = uncertain;
    resumed = new(list_run.list, resume_ns);
    resumed.anchor_ns = list_run.anchor_ns +
        floor_div(resume_ns - list_run.anchor_ns, cycle) * cycle;
    resumed.uncertain = uncertain;
    while (run.size() > 1 && run[run.size()-1].start_ns >= step_ns) void'(run.pop_back());
    run[run.size()-1].end_ns = step_ns;
    run.push_back(held);
    run.push_back(resumed);
  endfunction
endclass

// wire time of a frame as the guard band counts it
class ct_wire;
  static function longint rate_mbps(speed_e speed);
    case (speed)
      SPEED_10G: return 10_000;
      SPEED_1G: return 1_000;
      SPEED_100M: return 100;
      default: return 2_500;
    endcase
  endfunction

  static function longint frame_ns(int length, speed_e speed);
    longint bytes;
    bytes = longint'(length);
    if (bytes < longint'(WIRE_PAD_BYTES)) bytes = longint'(WIRE_PAD_BYTES);
    bytes += longint'(WIRE_EXTRA_BYTES);
    return (bytes * 8 * 1000 + rate_mbps(speed) - 1) / rate_mbps(speed);
  endfunction
endclass

// scheduled traffic of every port: the timelines as known over time, the guard band and hold
class ct_sched_model;
  ct_gate_timeline line       [NUM_PORTS];
  ct_gate_timeline view       [NUM_PORTS][$];
  longint          known_ns   [NUM_PORTS][$];
  longint          early_ns   [NUM_PORTS][$];
  int              view_epoch [NUM_PORTS][$];
  speed_e          speed      [NUM_PORTS];
  longint          hold_adv_ns[NUM_PORTS];
  longint          rel_adv_ns [NUM_PORTS];
  longint          decision_margin_ns;
  // the timeline of each port before a pending commit, and the timelines of earlier epochs
  ct_gate_timeline before_commit[NUM_PORTS];
  ct_gate_timeline past_line  [int];
  longint unsigned step_cycle [$];

  function new();
    decision_margin_ns = 200;
    reset();
  endfunction

  function void reset();
    past_line.delete();
    step_cycle.delete();
    foreach (line[p]) begin
      line[p] = new();
      view[p].delete();
      known_ns[p].delete();
      early_ns[p].delete();
      view_epoch[p].delete();
      view[p].push_back(line[p].copy());
      known_ns[p].push_back(0);
      early_ns[p].push_back(0);
      view_epoch[p].push_back(0);
      before_commit[p] = null;
      speed[p] = (p < 2) ? SPEED_10G : SPEED_1G;
      hold_adv_ns[p] = 0;
      rel_adv_ns[p] = 0;
    end
  endfunction

  // a view the design holds from known_at at the latest and from known_at - early at the earliest
  function void note_view(int port, longint known_at, longint early = 0);
    view[port].push_back(line[port].copy());
    known_ns[port].push_back(known_at);
    early_ns[port].push_back(early);
    view_epoch[port].push_back(step_cycle.size());
  endfunction

  // A time step can take the block time back, so each step opens an epoch of its own. A block
  // time belongs to the epoch of the cycle that has it.
  function int epoch_at(longint unsigned at);
    int epoch;
    epoch = 0;
    foreach (step_cycle[i]) if (step_cycle[i] <= at) epoch = i + 1;
    return epoch;
  endfunction

  function ct_gate_timeline line_of(int port, int epoch = -1);
    if (epoch < 0 || epoch >= step_cycle.size()) return line[port];
    return past_line[epoch * NUM_PORTS + port];
  endfunction

  // a commit that wrote this port's list; returns 0 when its outcome is in doubt
  function bit commit(int port, ct_gcl list, longint effective_ns, longint known_at,
                      output bit stretched, input longint early = 0);
    bit doubt;
    before_commit[port] = line[port].copy();
    line[port].commit(list, effective_ns, known_at, decision_margin_ns, early, stretched, doubt);
    note_view(port, known_at, early);
    return !doubt;
  endfunction

  // the pending commit flipped
  function void flipped();
    foreach (before_commit[p]) before_commit[p] = null;
  endfunction

  // A CANCEL in the cycle at cancel_ns puts every written list back on its old timeline. A
  // stretched cycle already past its normal end is held and resumed as after a time step.
  // before_ns and hold_check_ns are the block times of the two cycles before the CANCEL.
  function void cancel(longint cancel_ns, longint before_ns, longint hold_check_ns);
    foreach (line[p]) begin
      ct_gate_timeline committed;
      ct_gate_run old;
      int level;
      if (before_commit[p] == null) continue;
      committed = line[p];
      line[p] = before_commit[p];
      before_commit[p] = null;
      old = committed.run[committed.run_at(before_ns)];
      if (old.kind == RUN_LIST && old.stretch_from_ns != SCHED_NEVER_NS &&
          cancel_ns >= old.stretch_from_ns + old.list.cycle_ns) begin
        level = hold_on(committed, p, hold_check_ns);
        line[p].hold_and_resume(line[p].run[line[p].run_at(before_ns)], cancel_ns,
                                committed.segment(before_ns).gates, level == 1, level < 0);
      end
      note_view(p, cancel_ns);
    end
  endfunction

  // A time step whose new block time step_ns is first seen in cycle at. Every running list
  // holds the gates it had in the cycle before and the hold_o of this cycle, then resumes in
  // phase. A step with a commit pending is not predicted.
  function void time_step(longint unsigned at, longint step_ns, longint before_ns,
                          longint hold_check_ns);
    ct_gate_timeline next;
    ct_gate_timeline stepped;
    ct_gate_run running;
    int level;
    foreach (line[p]) begin
      past_line[step_cycle.size() * NUM_PORTS + p] = line[p];
      stepped = line[p].copy();
      running = (before_commit[p] == null) ? stepped.settled_list() : null;
      if (running != null) begin
        level = hold_on(line[p], p, hold_check_ns);
        stepped.hold_and_resume(running, step_ns, line[p].segment(before_ns).gates, level == 1,
                                level < 0);
        next = new();
        next.run.delete();
        next.run.push_back(stepped.run[stepped.run.size()-2]);
        next.run.push_back(stepped.run[stepped.run.size()-1]);
      end else begin
        next = stepped;
        if (before_commit[p] != null || next.run[next.run.size()-1].kind != RUN_OPEN) begin
          foreach (next.run[i]) next.run[i].uncertain = 1'b1;
        end
      end
      line[p] = next;
    end
    step_cycle.push_back(at);
    foreach (line[p]) note_view(p, step_ns);
  endfunction

  // the timeline the design knew at a time, or could already know with earliest set
  function ct_gate_timeline known_view(int port, longint as_of, int epoch = -1,
                                       bit earliest = 0);
    if (epoch < 0) epoch = step_cycle.size();
    for (int i = view[port].size() - 1; i > 0; i--) begin
      longint from;
      if (view_epoch[port][i] > epoch) continue;
      from = known_ns[port][i] - (earliest ? early_ns[port][i] : 0);
      if (view_epoch[port][i] < epoch || as_of >= from) return view[port][i];
    end
    return view[port][0];
  endfunction

  function gate_segment_t segment(int port, longint t, int epoch = -1);
    return line_of(port, epoch).segment(t);
  endfunction

  // Close time of a class seen from t, or -1 when it is closed at t. The open run is followed
  // segment by segment in time order, through the cycle wrap and a pending commit, up to the
  // saturation of E(c) - t. A run that reaches a segment the model cannot predict is taken as
  // open to the limit.
  static function longint close_time(ct_gate_timeline timeline, int tc, longint t);
    gate_segment_t s;
    longint close;
    longint limit;
    s = timeline.segment(t);
    if (!s.gates[tc]) return -1;
    limit = t + CLOSE_LIMIT_NS;
    close = s.end_ns;
    while (close < limit) begin
      s = timeline.segment(close);
      if (s.uncertain) return limit;
      if (!s.gates[tc] || s.end_ns <= close) break;
      close = s.end_ns;
    end
    return (close < limit) ? close : limit;
  endfunction

  // The start rule for a first beat valid in cycle m, given now(m - 2) and now(m - 3). A start
  // close to a change of the known timeline passes if either view allows it.
  function bit may_start(int port, int tc, int length, longint check_ns, longint base_ns,
                         longint slack_ns, output string why, input int epoch = -1);
    bit pass_now;
    bit pass_before;
    ct_gate_timeline early;
    pass_now = start_rule(known_view(port, check_ns, epoch), port, tc, length, check_ns, base_ns,
                          why);
    if (pass_now) return 1;
    early = known_view(port, check_ns, epoch, 1);
    if (early != known_view(port, check_ns, epoch) &&
        start_rule(early, port, tc, length, check_ns, base_ns, why))
      return 1;
    pass_before = start_rule(known_view(port, check_ns - slack_ns, epoch), port, tc, length,
                             check_ns, base_ns, why);
    return pass_before;
  endfunction

  // The longest window of the list in force applies once its walk has ended, which is within
  // one cycle of the list's start.
  function bit start_rule(ct_gate_timeline timeline, int port, int tc, int length,
                          longint check_ns, longint base_ns, output string why);
    longint close;
    longint transmit_ns;
    gate_segment_t s;
    ct_gate_run in_force;
    s = timeline.segment(check_ns);
    if (s.uncertain) begin
      why = "";
      return 1;
    end
    in_force = timeline.run[timeline.run_at(check_ns)];
    if (in_force.kind == RUN_LIST && check_ns >= in_force.start_ns + in_force.list.cycle_ns &&
        ct_window::never_fits(in_force.list, tc, length, speed[port])) begin
      why = $sformatf("%0d bytes of class %0d at %0d fit no window of the list", length, tc,
                      check_ns);
      return 0;
    end
    close = close_time(timeline, tc, check_ns);
    transmit_ns = ct_wire::frame_ns(length, speed[port]);
    if (close < 0) begin
      why = $sformatf("gate %0d closed at %0d", tc, check_ns);
      return 0;
    end
    if (close != SCHED_NEVER_NS && transmit_ns + longint'(GUARD_MARGIN_NS) > close - base_ns) begin
      why = $sformatf("%0d bytes (%0d ns) at %0d run past the close of gate %0d at %0d", length,
                      transmit_ns, base_ns, tc, close);
      return 0;
    end
    why = "";
    return 1;
  endfunction

  // time the class gate opened for the window that covers t, SCHED_NEVER_NS when it is closed
  // at t, and -1 when it was open over the whole lookback or the opening is not predicted
  function longint open_since(int port, int tc, longint t, longint lookback_ns, int epoch = -1);
    gate_segment_t s;
    longint at;
    longint opened;
    opened = -1;
    at = t - lookback_ns;
    forever begin
      s = line_of(port, epoch).segment(at);
      if (s.uncertain) opened = -1;
      else if (!s.gates[tc]) opened = SCHED_NEVER_NS;
      else if (opened == SCHED_NEVER_NS) opened = at;
      if (s.end_ns > t || s.end_ns <= at) break;
      at = s.end_ns;
    end
    return opened;
  endfunction

  // hold_o in cycle m from now(m - 2), or -1 where the timeline is not predicted
  function int hold_expected(int port, longint check_ns, int epoch = -1);
    return hold_on(line_of(port, epoch), port, check_ns);
  endfunction

  // Until the engine has the resumed list in its window, hold_o keeps the held value, so an
  // advanced edge of the resumed list may come late in that time.
  function int hold_on(ct_gate_timeline schedule, int port, longint check_ns);
    gate_segment_t s;
    bit ahead_hold;
    bit ahead_release;
    bit level;
    longint reach;
    s = schedule.segment(check_ns);
    if (s.uncertain) return -1;
    s = schedule.segment(check_ns + hold_adv_ns[port]);
    if (s.uncertain) return -1;
    ahead_hold = s.hold;
    s = schedule.segment(check_ns + rel_adv_ns[port]);
    if (s.uncertain) return -1;
    ahead_release = s.hold;
    if (hold_adv_ns[port] >= rel_adv_ns[port]) level = ahead_hold || ahead_release;
    else level = ahead_hold && ahead_release;
    s = schedule.segment(check_ns);
    reach = check_ns + ((hold_adv_ns[port] > rel_adv_ns[port]) ? hold_adv_ns[port] :
                        rel_adv_ns[port]);
    if (schedule.run[schedule.run_at(check_ns)].kind == RUN_HELD && reach >= s.end_ns &&
        check_ns < s.start_ns + GCL_RESUME_READY_NS && level != s.hold) begin
      return -1;
    end
    return level ? 1 : 0;
  endfunction
endclass

// credit of one credit-based shaper, stepped cycle by cycle by the rules of the specification
class ct_cbs_shaper;
  longint idle;
  longint send;
  longint high;
  longint low;
  longint credit;
  longint window_ns;

  function new(cbs_cfg_t c);
    idle      = longint'(c.idle_slope);
    send      = longint'(c.send_slope);
    high      = longint'(c.hi_credit) <<< CBS_FRAC_W;
    low       = -(longint'(c.lo_credit) <<< CBS_FRAC_W);
    credit    = 0;
    window_ns = 0;
  endfunction

  function ct_cbs_shaper copy();
    ct_cbs_shaper c;
    c           = new('0);
    c.idle      = idle;
    c.send      = send;
    c.high      = high;
    c.low       = low;
    c.credit    = credit;
    c.window_ns = window_ns;
    return c;
  endfunction

  // a frame of the class chosen in this cycle, charged for its whole wire time; its window
  // follows the one still running, and with the gate open the advance of this cycle is
  // already part of them
  function void select(longint charge_ns, longint delta, bit open);
    if (delta < 0 || delta > 31 || !open) delta = 0;
    credit -= send * charge_ns;
    if (credit < low) credit = low;
    window_ns += charge_ns - delta;
    if (window_ns > CBS_WINDOW_MAX_NS) window_ns = CBS_WINDOW_MAX_NS;
  endfunction

  // a cycle without a selection, in which the block time advanced by delta; a closed gate
  // stops the send window as well as the idle time
  function void advance(longint delta, bit queued, bit open);
    longint used;
    longint idle_ns;
    if (delta < 0 || delta > 31 || !open) delta = 0;
    used = (window_ns < delta) ? window_ns : delta;
    window_ns -= used;
    idle_ns = delta - used;
    if (queued) begin
      credit += idle * idle_ns;
      if (credit > high) credit = high;
    end else if (credit < 0) begin
      credit += idle * idle_ns;
      if (credit > 0) credit = 0;
    end else if (credit > 0 && window_ns == 0) begin
      credit = 0;
    end
  endfunction

  // new parameters from the cycle after a flip, with the credit and window kept
  function void retune(cbs_cfg_t c);
    idle = longint'(c.idle_slope);
    send = longint'(c.send_slope);
    high = longint'(c.hi_credit) <<< CBS_FRAC_W;
    low  = -(longint'(c.lo_credit) <<< CBS_FRAC_W);
  endfunction

  // a shaper whose enable bit or class changed at a flip
  function void restart(cbs_cfg_t c);
    retune(c);
    credit    = 0;
    window_ns = 0;
  endfunction

  // register values for an idle slope in bit/s on a port of a rate in bit/s
  static function cbs_cfg_t settings(tc_t tc, longint idle_bps, longint port_bps,
                                     longint interference_bits, longint frame_bits);
    cbs_cfg_t c;
    longint port_slope;
    c.enable     = 1'b1;
    c.tc         = tc;
    c.idle_slope = CBS_SLOPE_W'((idle_bps * (longint'(1) <<< CBS_FRAC_W) + 500_000_000) /
                                1_000_000_000);
    port_slope   = (port_bps * (longint'(1) <<< CBS_FRAC_W) + 500_000_000) / 1_000_000_000;
    c.send_slope = CBS_SLOPE_W'(port_slope - longint'(c.idle_slope));
    c.hi_credit  = CBS_LIMIT_W'((interference_bits * idle_bps + port_bps - 1) / port_bps);
    c.lo_credit  = CBS_LIMIT_W'((frame_bits * (port_bps - idle_bps) + port_bps - 1) / port_bps);
    return c;
  endfunction
endclass

// why a copy is discarded after its admission
typedef enum int {
  DISCARD_NONE,
  DISCARD_MAX_SDU,
  DISCARD_NO_WINDOW
} discard_e;

// longest window of a class, the discard of frames that fit none, and the list check at ARM
class ct_window;
  // durations of the segments of one cycle of a list, in order
  static function void segments(ct_gcl list, ref longint length[$],
                                ref logic [NUM_TC-1:0] gates[$]);
    longint from;
    longint to;
    length.delete();
    gates.delete();
    from = 0;
    foreach (list.entry[i]) begin
      longint start_at;
      start_at = from;
      from += longint'(list.entry[i].interval);
      to = (i == list.entry.size() - 1 || from > list.cycle_ns) ? list.cycle_ns : from;
      if (to <= start_at) continue;
      length.push_back(to - start_at);
      gates.push_back(list.entry[i].gates);
    end
  endfunction

  // L(c): the longest unbroken open run of the class over two cycles laid end to end, so that a
  // run across the wrap is seen whole. SCHED_NEVER_NS when every segment opens the class, 0 when
  // none does.
  static function longint longest_ns(ct_gcl list, int tc);
    longint length[$];
    logic [NUM_TC-1:0] gates[$];
    longint best;
    longint run;
    int open;
    if (list == null || !list.running()) return 0;
    segments(list, length, gates);
    open = 0;
    foreach (gates[i]) if (gates[i][tc]) open++;
    if (open == 0) return 0;
    if (open == gates.size()) return SCHED_NEVER_NS;
    best = 0;
    run = 0;
    for (int i = 0; i < 2 * gates.size(); i++) begin
      int at;
      at = i % gates.size();
      run = gates[at][tc] ? run + length[at] : 0;
      if (run > best) best = run;
    end
    return (best < CLOSE_LIMIT_NS) ? best : CLOSE_LIMIT_NS;
  endfunction

  // a class that no segment opens keeps its frames, and so does one that every segment opens
  static function bit never_fits(ct_gcl list, int tc, int length, speed_e speed);
    longint longest;
    longest = longest_ns(list, tc);
    if (longest == 0 || longest == SCHED_NEVER_NS) return 0;
    return ct_wire::frame_ns(length, speed) + longint'(GUARD_MARGIN_NS) > longest;
  endfunction

  // The check of a written list at ARM. Every segment of a nominal cycle lasts at least
  // GCL_MIN_SEGMENT_NS, and of the entries up to the one whose segment reaches the cycle end, no
  // more than GCL_ZERO_RUN_LIMIT in a row form no segment. The entry that reaches the end forms
  // a segment, so a row never continues across the wrap.
  static function bit refused(ct_gcl list);
    longint from;
    int empty;
    if (list == null || !list.running()) return 0;
    from = 0;
    empty = 0;
    foreach (list.entry[i]) begin
      longint start_at;
      longint to;
      start_at = from;
      from += longint'(list.entry[i].interval);
      to = (i == list.entry.size() - 1 || from > list.cycle_ns) ? list.cycle_ns : from;
      if (to <= start_at) begin
        empty++;
        if (empty > GCL_ZERO_RUN_LIMIT) return 1;
        continue;
      end
      empty = 0;
      if (to - start_at < GCL_MIN_SEGMENT_NS) return 1;
      if (to == list.cycle_ns) break;
    end
    return 0;
  endfunction
endclass
