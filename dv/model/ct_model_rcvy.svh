// sequence recovery of one stream, after the vector and match recovery algorithms of IEEE
// 802.1CB, Frame Replication and Elimination for Reliability, 7.4.3.4 and 7.4.3.5, with the
// latent error detection of 7.4.4

localparam int unsigned RCVY_MAX_HISTORY = 32;

typedef struct {
  longint passed;
  longint discarded;
  longint out_of_order;
  longint rogue;
  longint lost;
  longint tagless;
  longint resets;
  longint latent_resets;
} rcvy_counts_t;

typedef struct {
  bit          vector;
  int unsigned history_length;
  bit          take_no_sequence;
  longint      reset_timeout_ns;
  int unsigned latent_difference;
  int unsigned paths;
} rcvy_params_t;

class ct_rcvy_state;
  rcvy_params_t params;
  bit take_any;
  seq_t recov_seq;
  logic [RCVY_MAX_HISTORY-1:0] history;
  longint last_accept_ns;
  rcvy_counts_t counts;
  longint base_difference;
  // sequence numbers passed since the last reset, for the at-most-once check
  int passed_since_reset[seq_t];

  function new(rcvy_params_t initial_params);
    params = initial_params;
    counts = '{default: 0};
    base_difference = 0;
    reset();
  endfunction

  // SequenceRecoveryReset: the counters stay
  function void reset();
    take_any = 1;
    recov_seq = '1;
    history = '0;
    last_accept_ns = 0;
    passed_since_reset.delete();
  endfunction

  // the 16-bit difference, read as signed in the half range
  static function int delta(seq_t seq, seq_t base);
    return int'($signed(16'(seq - base)));
  endfunction

  function bit accept(seq_t seq, longint now_ns);
    last_accept_ns = now_ns;
    counts.passed++;
    return 1;
  endfunction

  // one frame; returns 1 to pass, 0 to discard
  function bit frame(bit has_seq, seq_t seq, longint now_ns);
    int difference;
    if (!has_seq) begin
      counts.tagless++;
      if (params.take_no_sequence) return accept(seq, now_ns);
      counts.discarded++;
      return 0;
    end
    difference = delta(seq, recov_seq);

    if (take_any) begin
      take_any  = 0;
      recov_seq = seq;
      history   = 1;
      return accept(seq, now_ns);
    end

    if (!params.vector) begin
      if (difference == 0) begin
        counts.discarded++;
        return 0;
      end
      if (difference != 1) counts.out_of_order++;
      recov_seq = seq;
      return accept(seq, now_ns);
    end

    if (difference >= int'(params.history_length) || difference <= -int'(params.history_length))
    begin
      counts.rogue++;
      counts.discarded++;
      return 0;
    end
    if (difference <= 0) begin
      if (history[-difference]) begin
        counts.discarded++;
        return 0;
      end
      history[-difference] = 1'b1;
      counts.out_of_order++;
      return accept(seq, now_ns);
    end

    // newer: bits leaving the window that never arrived are lost
    if (difference != 1) counts.out_of_order++;
    for (int i = 0; i < difference; i++) begin
      if (!history[params.history_length-1]) counts.lost++;
      history = (history << 1) & window();
    end
    history[0] = 1'b1;
    recov_seq = seq;
    return accept(seq, now_ns);
  endfunction

  function logic [RCVY_MAX_HISTORY-1:0] window();
    return (params.history_length >= RCVY_MAX_HISTORY) ? '1 :
        (RCVY_MAX_HISTORY'(1) << params.history_length) - 1;
  endfunction

  // reset timeout: true once no frame was accepted for the whole timeout
  function bit timed_out(longint now_ns);
    return !take_any && params.reset_timeout_ns > 0 && now_ns - last_accept_ns >= params.reset_timeout_ns;
  endfunction

  function void timeout();
    counts.resets++;
    reset();
  endfunction

  // latent error detection
  function longint difference_now();
    return counts.passed * (longint'(params.paths) - 1) - counts.discarded;
  endfunction

  function void latent_reset();
    counts.latent_resets++;
    base_difference = difference_now();
  endfunction

  function bit latent_error();
    longint diff;
    diff = base_difference - difference_now();
    if (diff < 0) diff = -diff;
    return diff > longint'(params.latent_difference);
  endfunction

endclass
