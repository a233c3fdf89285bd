// stream gates, meters, sequence generation and recovery, and splitting in the decision pipeline

typedef struct {
  drop_reason_e reason;
  bit           ipv_valid;
  pcp_t         ipv;
  bit           yellow;
  bit           seq_valid;
  seq_t         seq;
  port_mask_t   split;
  bit           uncertain;
} tsn_result_t;

// IEEE 802.1Q stream filter counters of one stream
typedef struct {
  longint matching;
  longint passing;
  longint not_passing;
  longint passing_sdu;
  longint not_passing_sdu;
  longint red;
} filter_counts_t;

// one view of the banked gate, meter and recovery parameters
class ct_tsn_cfg;
  ct_gate_list   gate         [NUM_GATES];
  meter_params_t meter        [NUM_METERS];
  rcvy_params_t  rcvy         [NUM_STREAMS];
  // recovery state of each stream in frames bound to this view
  ct_rcvy_state  rcvy_state   [int];

  function new();
    foreach (gate[g]) gate[g] = null;
    foreach (meter[m]) meter[m] = '{default: 0};
    foreach (rcvy[s]) rcvy[s] = '{default: 0, vector: 1, history_length: 1, paths: 2};
  endfunction

  function ct_tsn_cfg copy();
    ct_tsn_cfg c;
    c = new();
    foreach (gate[g]) c.gate[g] = (gate[g] == null) ? null : gate[g].copy();
    c.meter = meter;
    c.rcvy  = rcvy;
    return c;
  endfunction
endclass

class ct_model_tsn;
  ct_tsn_cfg       admin;
  ct_tsn_cfg       versions     [$];
  longint          from_ns      [$];
  ct_gate_timeline gates        [NUM_GATES];
  ct_meter_state   meters       [int];
  bit              meter_reset  [int];
  seq_t            generated    [int];
  filter_counts_t  filter       [int];

  // staged changes since the last flip
  bit              stream_changed[int];
  bit              gate_changed  [int];
  bit              meter_changed [int];

  // times of the decision, relative to the last beat, that bound a frame's meter and recovery
  longint          decide_min_ns;
  longint          decide_max_ns;
  // a recovery visit of the timer sweep comes at most this late after the timeout
  longint          sweep_ns;
  string           warnings     [$];

  function new();
    decide_min_ns = 0;
    decide_max_ns = 200;
    sweep_ns      = 10_000;
    admin         = new();
    reset();
  endfunction

  function void reset();
    admin = new();
    versions.delete();
    from_ns.delete();
    versions.push_back(admin.copy());
    from_ns.push_back(0);
    foreach (gates[g]) gates[g] = new();
    meters.delete();
    meter_reset.delete();
    generated.delete();
    filter.delete();
    stream_changed.delete();
    gate_changed.delete();
    meter_changed.delete();
    warnings.delete();
  endfunction

  function int version_at(longint first_ns);
    for (int i = versions.size() - 1; i >= 0; i--) if (first_ns >= from_ns[i]) return i;
    return 0;
  endfunction

  function void warn(string message);
    warnings.push_back(message);
    $display("[model] placement: %s", message);
  endfunction

  // staging, called by the table mirror
  function void write_stream(int stream);
    stream_changed[stream] = 1;
  endfunction

  function void write_gate(int gate, ct_gate_list list);
    admin.gate[gate] = list.copy();
    gate_changed[gate] = 1;
  endfunction

  function void write_meter(int meter, meter_params_t params);
    admin.meter[meter] = params;
    meter_changed[meter] = 1;
  endfunction

  function void write_rcvy(int stream, rcvy_params_t params);
    admin.rcvy[stream] = params;
    stream_changed[stream] = 1;
  endfunction

  // At the flip, changed streams get a fresh recovery state for frames of the new version and
  // keep the old one for frames already bound to the old version.
  function void flip(longint at_ns, longint effective_ns, longint armed_ns,
                     const ref stream_cfg_t streams[NUM_STREAMS]);
    ct_tsn_cfg next;
    ct_tsn_cfg last;
    last = versions[versions.size()-1];
    next = admin.copy();
    foreach (last.rcvy_state[s]) begin
      if (!stream_changed.exists(s)) next.rcvy_state[s] = last.rcvy_state[s];
    end
    foreach (stream_changed[s]) begin
      if (streams[s].meter_en) meter_reset[int'(streams[s].meter)] = 1;
    end
    foreach (meter_changed[m]) meter_reset[m] = 1;
    foreach (gate_changed[g]) gates[g].commit(next.gate[g], effective_ns, armed_ns);
    versions.push_back(next);
    from_ns.push_back(at_ns);
    stream_changed.delete();
    gate_changed.delete();
    meter_changed.delete();
  endfunction

  function ct_rcvy_state rcvy_state(int version, int stream);
    ct_tsn_cfg view;
    view = versions[version];
    if (!view.rcvy_state.exists(stream)) view.rcvy_state[stream] = new(view.rcvy[stream]);
    return view.rcvy_state[stream];
  endfunction

  function ct_meter_state meter_state(int version, int meter);
    if (!meters.exists(meter) || meter_reset.exists(meter)) begin
      meters[meter] = new(versions[version].meter[meter]);
      meter_reset.delete(meter);
    end
    meters[meter].params = versions[version].meter[meter];
    return meters[meter];
  endfunction

  function void count_filter(int stream, bit passed, bit sdu_fail, bit red);
    if (!filter.exists(stream)) filter[stream] = '{default: 0};
    filter[stream].matching++;
    if (passed) filter[stream].passing++;
    else filter[stream].not_passing++;
    if (sdu_fail) filter[stream].not_passing_sdu++;
    else filter[stream].passing_sdu++;
    if (red) filter[stream].red++;
  endfunction

  // the stream filter stages after the maximum SDU check, in decision order
  function tsn_result_t decide(int stream, stream_cfg_t scfg, longint first_ns, longint last_ns,
                               int length, bit dei, bit has_rtag, seq_t rtag_seq);
    tsn_result_t r;
    gate_result_t gate;
    color_e color;
    int version;
    longint decide_ns;
    ct_rcvy_state state;
    version = version_at(first_ns);
    decide_ns = last_ns + decide_min_ns;
    r = '{reason: DROP_NONE, ipv_valid: 0, ipv: '0, yellow: 0, seq_valid: has_rtag, seq: rtag_seq,
          split: '0, uncertain: 0};

    if (scfg.gate_en) begin
      gate = gates[int'(scfg.gate)].state_at(first_ns);
      r.ipv_valid = gate.ipv_valid;
      r.ipv = gate.ipv;
      if (!gate.open) begin
        r.reason = DROP_GATE_CLOSED;
        count_filter(stream, 0, 0, 0);
        return r;
      end
    end

    if (scfg.meter_en) begin
      color = meter_state(version, int'(scfg.meter)).offer(decide_ns, length, dei);
      if (meters[int'(scfg.meter)].drops(color)) begin
        r.reason = DROP_METER_RED;
        count_filter(stream, 0, 0, color == COLOR_RED);
        return r;
      end
      r.yellow = color == COLOR_YELLOW;
    end
    count_filter(stream, 1, 0, 0);

    if (scfg.seq_gen_en) begin
      if (!generated.exists(stream)) generated[stream] = '0;
      r.seq_valid = 1;
      r.seq = generated[stream];
      generated[stream]++;
    end else if (scfg.seq_rcvy_en) begin
      state = rcvy_state(version, stream);
      apply_timeout(state, decide_ns, stream);
      if (!state.frame(has_rtag, rtag_seq, decide_ns)) r.reason = DROP_SEQ_DISCARD;
    end

    if (scfg.split_en) r.split = scfg.split_ports;
    return r;
  endfunction

  // the sweep resets a state no earlier than the timeout and at most one sweep later
  function void apply_timeout(ct_rcvy_state state, longint now_ns, int stream);
    longint idle;
    if (state.take_any || state.params.reset_timeout_ns == 0) return;
    idle = now_ns - state.last_accept_ns;
    if (idle >= state.params.reset_timeout_ns + sweep_ns + decide_max_ns) state.timeout();
    else if (idle >= state.params.reset_timeout_ns - decide_max_ns)
      warn($sformatf("stream %0d: frame %0d ns after the last accepted one, inside the timeout window",
                     stream, idle));
  endfunction

  // timeouts that have surely happened by now, for counter reads
  function void settle(longint now_ns);
    foreach (versions[v]) begin
      foreach (versions[v].rcvy_state[s]) begin
        ct_rcvy_state state;
        state = versions[v].rcvy_state[s];
        if (!state.take_any && state.params.reset_timeout_ns != 0 &&
            now_ns - state.last_accept_ns >= state.params.reset_timeout_ns + sweep_ns)
          state.timeout();
      end
    end
  endfunction

endclass
