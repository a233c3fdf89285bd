// sequence recovery of one stream, after the vector and match recovery algorithms of IEEE
// 802.1CB, Frame Replication and Elimination for Reliability, 7.4.3.4 and 7.4.3.5, with the
// latent error detection of 7.4.4 and the timer sweep of the specification

localparam int unsigned RCVY_MAX_HISTORY = 32;
localparam longint RCVY_TICK_NS = 65_536;
localparam longint RCVY_ROUND_NS = 16_000;

typedef enum int {
  ALARM_NO    = 0,
  ALARM_YES   = 1,
  ALARM_MAYBE = 2
} alarm_e;

// TBL_RCVY entry, 77 bits
typedef struct packed {
  logic [3:0]  latent_paths;
  logic        latent_en;
  logic        take_no_seq;
  logic [5:0]  hist_len;
  logic        match_alg;
  logic [15:0] latent_reset_period;
  logic [15:0] latent_period;
  logic [15:0] latent_diff;
  logic [15:0] reset_ticks;
} rcvy_entry_t;

// TBL_RCVY_CNT words 0 to 7; resets and latent resets can be a range
class ct_rcvy_counts;
  longint passed;
  longint discarded;
  longint out_of_order;
  longint rogue;
  longint lost;
  longint tagless;
  longint resets_lo;
  longint resets_hi;
  longint latent_resets_lo;
  longint latent_resets_hi;
endclass

class ct_rcvy_state;
  static int created = 0;
  int id;
  ct_rcvy_counts counts;
  bit take_any;
  seq_t recov_seq;
  logic [RCVY_MAX_HISTORY-1:0] history;

  // reset timer as a range, and whether the timeout may already have reset the state
  int reset_lo;
  int reset_hi;
  bit reset_doubt;
  int test_left;
  int latent_reset_left;
  int diff_lo;
  int diff_hi;

  // frames decided while the visit of tick pending_tick may not yet have happened
  longint pending_tick;
  int pending_up;
  int pending_down;
  bit pending_pass;

  function new(ct_rcvy_counts shared_counts);
    id = created++;
    counts = shared_counts;
    take_any = 1;
    recov_seq = '0;
    history = '0;
    reset_lo = 0;
    reset_hi = 0;
    reset_doubt = 0;
    test_left = 0;
    latent_reset_left = 0;
    diff_lo = 0;
    diff_hi = 0;
    pending_tick = -1;
    pending_up = 0;
    pending_down = 0;
    pending_pass = 0;
  endfunction

  static function int history_length(rcvy_entry_t params);
    if (params.hist_len == 0) return 1;
    if (int'(params.hist_len) > RCVY_MAX_HISTORY) return RCVY_MAX_HISTORY;
    return int'(params.hist_len);
  endfunction

  static function int paths(rcvy_entry_t params);
    return (params.latent_paths == 0) ? 1 : int'(params.latent_paths);
  endfunction

  static function int delta(seq_t seq, seq_t base);
    return int'($signed(16'(seq - base)));
  endfunction

  static function int saturate(int value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  function void timeout_reset();
    take_any = 1;
    recov_seq = '0;
    history = '0;
    reset_lo = 0;
    reset_hi = 0;
    reset_doubt = 0;
  endfunction

  // the contribution of one frame to the latent error difference
  function void add_difference(int amount, longint tick);
    diff_lo = saturate(diff_lo + amount);
    diff_hi = saturate(diff_hi + amount);
    if (tick >= 0) begin
      if (pending_tick != tick) begin
        pending_tick = tick;
        pending_up = 0;
        pending_down = 0;
        pending_pass = 0;
      end
      if (amount > 0) pending_up += amount;
      else pending_down += amount;
    end
  endfunction

  function bit pass(rcvy_entry_t params, longint tick);
    counts.passed++;
    reset_lo = int'(params.reset_ticks);
    reset_hi = int'(params.reset_ticks);
    reset_doubt = 0;
    add_difference(paths(params) - 1, tick);
    if (tick >= 0) pending_pass = 1;
    return 1;
  endfunction

  function bit discard(longint tick);
    counts.discarded++;
    add_difference(-1, tick);
    return 0;
  endfunction

  // one frame decided while tick's visit may still be ahead of it (-1 when none); returns 1 to
  // pass and sets doubt when the timeout may have reset the state first
  function bit frame(rcvy_entry_t params, bit has_seq, seq_t seq, longint tick, output bit doubt);
    int h;
    int d;
    doubt = reset_doubt ||
        (tick >= 0 && !take_any && params.reset_ticks != 0 && reset_lo <= 1);
    if (!has_seq) begin
      counts.tagless++;
      if (params.take_no_seq) begin
        counts.passed++;
        return 1;
      end
      counts.discarded++;
      return 0;
    end
    h = history_length(params);
    d = delta(seq, recov_seq);

    if (take_any) begin
      take_any  = 0;
      recov_seq = seq;
      history   = 1;
      return pass(params, tick);
    end

    if (params.match_alg) begin
      if (d == 0) return discard(tick);
      if (d != 1) counts.out_of_order++;
      recov_seq = seq;
      return pass(params, tick);
    end

    if (d >= h || d <= -h) begin
      counts.rogue++;
      return discard(tick);
    end
    if (d <= 0) begin
      if (history[-d]) return discard(tick);
      history[-d] = 1'b1;
      counts.out_of_order++;
      return pass(params, tick);
    end
    if (d != 1) counts.out_of_order++;
    for (int i = h - d; i < h; i++) if (!history[i]) counts.lost++;
    history = (history << d) | 1;
    if (h < RCVY_MAX_HISTORY) history &= (RCVY_MAX_HISTORY'(1) << h) - 1;
    recov_seq = seq;
    return pass(params, tick);
  endfunction

  // one visit of the timer sweep for tick, with the latent error test outcome
  function alarm_e visit(rcvy_entry_t params, longint tick);
    bit ambiguous;
    int seen_lo;
    int seen_hi;
    int limit;
    alarm_e result;
    ambiguous = pending_tick == tick;
    result = ALARM_NO;

    // reset timeout, where a pass that may follow the visit keeps the timer loaded
    if (params.reset_ticks != 0 && !take_any) begin
      if (reset_hi <= 1) begin
        counts.resets_lo++;
        if (!reset_doubt) counts.resets_hi++;
        timeout_reset();
      end else begin
        if (reset_lo <= 1 && !reset_doubt) begin
          counts.resets_hi++;
          reset_doubt = 1;
        end
        if (reset_lo > 1) reset_lo--;
        if (!(ambiguous && pending_pass)) reset_hi--;
      end
    end

    if (params.latent_en) begin
      // test
      if (test_left <= 1) begin
        seen_lo = ambiguous ? diff_lo - pending_up : diff_lo;
        seen_hi = ambiguous ? diff_hi - pending_down : diff_hi;
        limit = int'(params.latent_diff);
        if (seen_lo > limit || seen_hi < -limit) result = ALARM_YES;
        else if (seen_hi > limit || seen_lo < -limit) result = ALARM_MAYBE;
        test_left = (params.latent_period == 0) ? 1 : int'(params.latent_period);
      end else test_left--;

      // reset of the difference
      if (latent_reset_left <= 1) begin
        diff_lo = ambiguous ? pending_down : 0;
        diff_hi = ambiguous ? pending_up : 0;
        counts.latent_resets_lo++;
        counts.latent_resets_hi++;
        latent_reset_left = (params.latent_reset_period == 0) ? 1 :
            int'(params.latent_reset_period);
      end else latent_reset_left--;
    end
    if (ambiguous) pending_tick = -1;
    return result;
  endfunction

endclass
