// two-rate three-color meter, after the IEEE 802.1Q flow meter (8.6.5.3) and the bandwidth
// profile algorithm of MEF 10.3, 7.11.1, in the token arithmetic of the specification

localparam int unsigned METER_TOKEN_SHIFT = 20;
localparam longint METER_FULL_NS = 64'h1_0000_0000;

typedef enum int {
  COLOR_GREEN  = 0,
  COLOR_YELLOW = 1,
  COLOR_RED    = 2
} color_e;

// TBL_METER entry, 92 bits
typedef struct packed {
  logic        mark_red_en;
  logic        drop_yellow;
  logic        color_aware;
  logic        coupling;
  logic [19:0] ebs;
  logic [19:0] cbs;
  logic [23:0] eir;
  logic [23:0] cir;
} meter_param_t;

typedef struct {
  color_e color;
  bit     certain;
  bit     drop;
} meter_result_t;

// The metering time of a frame is only known within a window, so each bucket and the time of
// the last update are kept as ranges, and a color is certain when both ends agree.
class ct_meter_state;
  longint committed_lo;
  longint committed_hi;
  longint excess_lo;
  longint excess_hi;
  longint last_lo;
  longint last_hi;
  bit     full;
  bit     red_lo;
  bit     red_hi;
  longint frames[3];

  function new();
    reset();
  endfunction

  function void reset();
    full   = 1;
    red_lo = 0;
    red_hi = 0;
  endfunction

  static function longint min(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  static function longint max(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  static function void refill(meter_param_t p, longint dt, longint committed, longint excess,
                              output longint committed_new, output longint excess_new);
    longint size_c;
    longint size_e;
    longint sum;
    size_c = longint'(p.cbs) << METER_TOKEN_SHIFT;
    size_e = longint'(p.ebs) << METER_TOKEN_SHIFT;
    if (dt >= METER_FULL_NS) begin
      committed_new = size_c;
      excess_new    = size_e;
      return;
    end
    sum = committed + longint'(p.cir) * dt;
    committed_new = min(sum, size_c);
    excess_new = min(excess + longint'(p.eir) * dt + (p.coupling ? max(sum - size_c, 0) : 0),
                     size_e);
  endfunction

  // one frame of length bytes metered somewhere in [early_ns, late_ns]
  function meter_result_t offer(meter_param_t p, longint early_ns, longint late_ns, int length,
                                bit dei);
    meter_result_t r;
    longint need;
    longint c_lo;
    longint c_hi;
    longint e_lo;
    longint e_hi;
    bit green_in;
    bit green_may;
    bit green_must;
    bit yellow_may;
    bit yellow_must;
    bit red_may;
    need = longint'(length) << METER_TOKEN_SHIFT;

    if (full) begin
      refill(p, METER_FULL_NS, 0, 0, c_lo, e_lo);
      c_hi = c_lo;
      e_hi = e_lo;
      full = 0;
    end else begin
      refill(p, max(early_ns - last_hi, 0), committed_lo, excess_lo, c_lo, e_lo);
      refill(p, max(late_ns - last_lo, 0), committed_hi, excess_hi, c_hi, e_hi);
    end
    last_lo = early_ns;
    last_hi = late_ns;

    // color, as the set of outcomes the window allows
    green_in    = !(p.color_aware && dei);
    green_must  = green_in && need <= c_lo;
    green_may   = green_in && need <= c_hi;
    yellow_must = !green_may && need <= e_lo;
    yellow_may  = !green_must && need <= e_hi;
    red_may     = !green_must && need > e_lo;
    if (p.mark_red_en && red_hi) begin
      green_must  = 0;
      yellow_must = 0;
      red_may     = 1;
      if (red_lo) begin
        green_may  = 0;
        yellow_may = 0;
      end
    end

    // buckets after the frame
    committed_lo = green_may ? max(c_lo - need, 0) : c_lo;
    committed_hi = green_must ? c_hi - need : c_hi;
    excess_lo    = yellow_may ? max(e_lo - need, 0) : e_lo;
    excess_hi    = yellow_must ? e_hi - need : e_hi;

    r.certain = int'(green_may) + int'(yellow_may) + int'(red_may) == 1;
    r.color   = green_may ? COLOR_GREEN : yellow_may ? COLOR_YELLOW : COLOR_RED;
    if (p.mark_red_en && red_may) begin
      red_hi = 1;
      if (r.certain) red_lo = 1;
    end
    r.drop = r.color == COLOR_RED || (r.color == COLOR_YELLOW && p.drop_yellow);
    frames[r.color]++;
    return r;
  endfunction

  // bucket contents in bytes that a frame metered in the window would surely find
  function void peek(meter_param_t p, longint early_ns, longint late_ns,
                     output longint committed_bytes, output longint excess_bytes);
    longint c_lo;
    longint e_lo;
    if (full) refill(p, METER_FULL_NS, 0, 0, c_lo, e_lo);
    else refill(p, max(early_ns - last_hi, 0), committed_lo, excess_lo, c_lo, e_lo);
    committed_bytes = c_lo >> METER_TOKEN_SHIFT;
    excess_bytes = e_lo >> METER_TOKEN_SHIFT;
  endfunction
endclass
