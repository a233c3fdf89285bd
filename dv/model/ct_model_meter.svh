// two-rate three-color meter, after the IEEE 802.1Q flow meter (8.6.5.3) and the bandwidth
// profile algorithm of MEF 10.3, 7.11.1

typedef enum int {
  COLOR_GREEN  = 0,
  COLOR_YELLOW = 1,
  COLOR_RED    = 2
} color_e;

typedef struct {
  longint cir;
  longint cbs;
  longint eir;
  longint ebs;
  bit     coupling;
  bit     color_aware;
  bit     drop_on_yellow;
  bit     mark_all_red_en;
} meter_params_t;

class ct_meter_state;
  meter_params_t params;
  // buckets in token units, see tokens_per_byte
  longint committed;
  longint excess;
  longint last_ns;
  bit     started;
  bit     mark_all_red;
  longint frames[3];

  function new(meter_params_t initial_params);
    params = initial_params;
    reset();
  endfunction

  // full buckets, as after a reset or a change of the meter
  function void reset();
    committed    = params.cbs * tokens_per_byte();
    excess       = params.ebs * tokens_per_byte();
    started      = 0;
    last_ns      = 0;
    mark_all_red = 0;
  endfunction

  // Rates are bits per second and a byte is 8e9 token units, so a refill of rate * ns is exact.
  virtual function longint tokens_per_byte();
    return 64'd8_000_000_000;
  endfunction

  virtual function longint refill(longint rate, longint elapsed_ns);
    return rate * elapsed_ns;
  endfunction

  static function longint min(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  // the color of one frame of length bytes; the buckets are debited for green and yellow
  function color_e offer(longint now_ns, int length, bit dei);
    longint elapsed;
    longint committed_size;
    longint excess_size;
    longint overflow;
    longint need;
    color_e color;
    committed_size = params.cbs * tokens_per_byte();
    excess_size    = params.ebs * tokens_per_byte();
    need           = longint'(length) * tokens_per_byte();

    // refill, with the committed overflow coupled into the excess bucket
    elapsed = started ? now_ns - last_ns : 0;
    if (elapsed < 0) elapsed = 0;
    if (elapsed > 64'd1_000_000_000) elapsed = 64'd1_000_000_000;
    committed += refill(params.cir, elapsed);
    overflow = 0;
    if (committed > committed_size) begin
      overflow  = committed - committed_size;
      committed = committed_size;
    end
    excess = min(excess_size, excess + refill(params.eir, elapsed) +
                 (params.coupling ? overflow : 0));
    last_ns = now_ns;
    started = 1;

    // marking
    if (mark_all_red) color = COLOR_RED;
    else if ((!params.color_aware || !dei) && need <= committed) begin
      color = COLOR_GREEN;
      committed -= need;
    end else if (need <= excess) begin
      color = COLOR_YELLOW;
      excess -= need;
    end else color = COLOR_RED;
    if (color == COLOR_RED && params.mark_all_red_en) mark_all_red = 1;
    frames[color]++;
    return color;
  endfunction

  // frames of this color are dropped
  function bit drops(color_e color);
    return color == COLOR_RED || (color == COLOR_YELLOW && params.drop_on_yellow);
  endfunction
endclass
