// stream filters, gates, meters, sequence generation and recovery, and splitting

typedef struct {
  drop_reason_e reason;
  bit           ipv_valid;
  pcp_t         ipv;
  bit           yellow;
  bit           seq_valid;
  seq_t         seq;
  port_mask_t   split;
} tsn_result_t;

// TBL_STREAM_CNT words 5 to 0
typedef struct {
  longint red;
  longint not_passing_sdu;
  longint passing_sdu;
  longint not_passing;
  longint passing;
  longint matching;
} filter_counts_t;

// one view of the banked gate, pool, meter and recovery tables
class ct_tsn_cfg;
  gate_row_t    gate [NUM_GATES];
  gate_pool_t   pool [GATE_POOL];
  meter_param_t meter[NUM_METERS];
  rcvy_entry_t  rcvy [NUM_STREAMS];
  // recovery state of each stream for frames bound to this view, and the streams whose
  // state the flip into this view replaced
  ct_rcvy_state rcvy_state[int];
  bit           changed[int];

  function new();
    foreach (gate[i]) gate[i] = '0;
    foreach (pool[i]) pool[i] = '0;
    foreach (meter[i]) meter[i] = '0;
    foreach (rcvy[i]) rcvy[i] = '0;
  endfunction

  function ct_tsn_cfg copy();
    ct_tsn_cfg c;
    c = new();
    c.gate  = gate;
    c.pool  = pool;
    c.meter = meter;
    c.rcvy  = rcvy;
    return c;
  endfunction
endclass

class ct_model_tsn;
  ct_tsn_cfg       admin;
  ct_tsn_cfg       versions[$];
  longint          from_ns[$];
  ct_stream_gate_timeline gates[NUM_GATES];
  ct_meter_state   meters[NUM_METERS];
  // a written meter starts from full buckets with the first frame metered after this time
  longint          meter_fresh_ns[int];
  ct_rcvy_counts   rcvy_counts[int];
  seq_t            generated[int];
  bit              blocked[int];
  filter_counts_t  filter[int];

  // staged since the last flip
  bit              stream_changed[int];
  bit              gate_written[int];
  bit              meter_written[int];

  // window of the decision time after the last beat
  longint          decide_min_ns;
  longint          decide_max_ns;
  longint          next_tick;
  longint          now_ns;
  alarm_e          latent_irq;
  // a probe of a table may find the feature not built
  bit              probing;
  string           warnings[$];

  function new();
    decide_min_ns = -20;
    decide_max_ns = 1_000;
    admin         = new();
    reset(0);
  endfunction

  function void reset(longint start_ns);
    admin = new();
    versions.delete();
    from_ns.delete();
    versions.push_back(admin.copy());
    from_ns.push_back(0);
    foreach (gates[g]) gates[g] = new();
    foreach (meters[m]) meters[m] = new();
    meter_fresh_ns.delete();
    rcvy_counts.delete();
    generated.delete();
    blocked.delete();
    filter.delete();
    stream_changed.delete();
    gate_written.delete();
    meter_written.delete();
    warnings.delete();
    latent_irq = ALARM_NO;
    probing    = 0;
    now_ns     = start_ns;
    next_tick  = start_ns / RCVY_TICK_NS + 1;
  endfunction

  function void warn(string message);
    warnings.push_back(message);
    $display("[model] cannot predict: %s", message);
  endfunction

  function int version_at(longint first_ns);
    for (int i = versions.size() - 1; i >= 0; i--) if (first_ns >= from_ns[i]) return i;
    return 0;
  endfunction

  function ct_tsn_cfg oper();
    return versions[versions.size()-1];
  endfunction

  function ct_rcvy_counts counts_of(int stream);
    if (!rcvy_counts.exists(stream)) rcvy_counts[stream] = new();
    return rcvy_counts[stream];
  endfunction

  // versions between two changes of a stream share one state, also when a frame of an older
  // version is the first to need it
  function ct_rcvy_state rcvy_state(int version, int stream);
    int first;
    int last;
    ct_rcvy_state state;
    if (versions[version].rcvy_state.exists(stream)) return versions[version].rcvy_state[stream];
    first = version;
    while (first > 0 && !versions[first].changed.exists(stream)) first--;
    last = version;
    while (last + 1 < versions.size() && !versions[last+1].changed.exists(stream)) last++;
    state = null;
    for (int v = first; v <= last; v++) begin
      if (state == null && versions[v].rcvy_state.exists(stream)) state = versions[v].rcvy_state[stream];
    end
    if (state == null) state = new(counts_of(stream));
    for (int v = first; v <= last; v++) versions[v].rcvy_state[stream] = state;
    return state;
  endfunction

  // timer sweep: a round starts at every tick and visits every stream within its round time
  function void advance(longint time_ns);
    if (time_ns > now_ns) now_ns = time_ns;
    while (next_tick * RCVY_TICK_NS + RCVY_ROUND_NS < now_ns) begin
      ct_tsn_cfg view;
      view = oper();
      foreach (view.rcvy_state[s]) begin
        alarm_e alarm;
        alarm = view.rcvy_state[s].visit(view.rcvy[s], next_tick);
        if (alarm == ALARM_YES) latent_irq = ALARM_YES;
        else if (alarm == ALARM_MAYBE && latent_irq == ALARM_NO) latent_irq = ALARM_MAYBE;
      end
      next_tick++;
    end
  endfunction

  // a round is running whose visits have not been applied yet
  function bit round_open();
    return now_ns >= next_tick * RCVY_TICK_NS;
  endfunction

  // a latent error test may run in the open round
  function bit latent_test_open();
    ct_tsn_cfg view;
    if (!round_open()) return 0;
    view = oper();
    foreach (view.rcvy_state[s]) begin
      if (view.rcvy[s].latent_en && view.rcvy_state[s].test_left <= 1) return 1;
    end
    return 0;
  endfunction

  // tick whose visits a frame decided in the window may come before, or -1
  function longint open_tick(longint late_ns);
    return (next_tick * RCVY_TICK_NS <= late_ns) ? next_tick : -1;
  endfunction

  // flip, with the time from which the effective time was known to the gate engine
  function void flip(longint at_ns, longint effective_ns, longint known_ns,
                     const ref stream_cfg_t streams[NUM_STREAMS]);
    ct_tsn_cfg next;
    ct_tsn_cfg last;
    last = oper();
    next = admin.copy();
    foreach (last.rcvy_state[s]) if (!stream_changed.exists(s)) next.rcvy_state[s] = last.rcvy_state[s];
    foreach (stream_changed[s]) begin
      next.rcvy_state[s] = new(counts_of(s));
      next.changed[s] = 1;
      if (blocked.exists(s)) blocked.delete(s);
    end
    foreach (meter_written[m]) meter_fresh_ns[m] = at_ns;
    foreach (gate_written[g]) begin
      gates[g].commit(ct_gate_list::from_table(next.gate[g], next.pool), effective_ns, known_ns);
    end
    versions.push_back(next);
    from_ns.push_back(at_ns);
    stream_changed.delete();
    gate_written.delete();
    meter_written.delete();
  endfunction

  function void count_filter(int stream, bit sdu_fail, bit gate_fail, bit red);
    if (!filter.exists(stream)) filter[stream] = '{default: 0};
    filter[stream].matching++;
    if (sdu_fail) begin
      filter[stream].not_passing_sdu++;
      return;
    end
    filter[stream].passing_sdu++;
    if (gate_fail) filter[stream].not_passing++;
    else filter[stream].passing++;
    if (red) filter[stream].red++;
  endfunction

  // maximum SDU and oversize blocking; returns 1 when the frame is dropped as DROP_SDU
  function bit sdu_drop(int stream, stream_cfg_t scfg, longint first_ns, int length);
    bit oversize;
    oversize = scfg.max_sdu != 0 && length > int'(scfg.max_sdu);
    if (oversize && scfg.oversize_block_en && version_at(first_ns) == versions.size() - 1)
      blocked[stream] = 1;
    if (oversize || blocked.exists(stream)) begin
      count_filter(stream, 1, 0, 0);
      return 1;
    end
    return 0;
  endfunction

  // gate, meter, generation, recovery and split of a frame that passed the SDU check
  function tsn_result_t decide(int stream, stream_cfg_t scfg, longint first_ns, longint last_ns,
                               int length, bit dei, bit has_rtag, seq_t rtag_seq);
    tsn_result_t r;
    gate_result_t gate;
    meter_result_t metered;
    ct_meter_state meter;
    ct_rcvy_state state;
    int version;
    int index;
    longint early;
    longint late;
    longint tick;
    bit doubt;
    version = version_at(first_ns);
    early = last_ns + decide_min_ns;
    late = last_ns + decide_max_ns;
    advance(early);
    r = '{reason: DROP_NONE, ipv_valid: 0, ipv: '0, yellow: 0, seq_valid: has_rtag,
          seq: rtag_seq, split: '0};

    // gate at the first byte
    if (scfg.gate_en) begin
      gate = gates[int'(scfg.gate)].state_at(first_ns);
      if (!gate.open) begin
        r.reason = DROP_GATE_CLOSED;
        count_filter(stream, 0, 1, 0);
        return r;
      end
      r.ipv_valid = gate.ipv_valid;
      r.ipv = gate.ipv;
    end

    // meter in decision order
    if (scfg.meter_en) begin
      index = int'(scfg.meter);
      meter = meters[index];
      if (meter_fresh_ns.exists(index)) begin
        if (early > meter_fresh_ns[index]) begin
          meter.reset();
          meter_fresh_ns.delete(index);
        end else if (late >= meter_fresh_ns[index]) begin
          warn($sformatf("meter %0d: frame metered across the flip that resets it", index));
        end
      end
      metered = meter.offer(versions[version].meter[index], early, late, length, dei);
      if (!metered.certain) begin
        warn($sformatf("meter %0d: color of a %0d-byte frame at %0d ns depends on its metering time",
                       index, length, last_ns));
      end
      if (metered.drop) begin
        r.reason = DROP_METER_RED;
        count_filter(stream, 0, 0, 1);
        return r;
      end
      r.yellow = metered.color == COLOR_YELLOW;
    end
    count_filter(stream, 0, 0, 0);

    // generation, or recovery
    if (scfg.seq_gen_en) begin
      if (!generated.exists(stream)) generated[stream] = '0;
      r.seq_valid = 1;
      r.seq = generated[stream];
      generated[stream]++;
    end else if (scfg.seq_rcvy_en) begin
      state = rcvy_state(version, stream);
      tick = open_tick(late);
      if (!state.frame(versions[version].rcvy[stream], has_rtag, rtag_seq, tick, doubt)) begin
        r.reason = DROP_SEQ_DISCARD;
      end
      if (doubt) begin
        warn($sformatf("stream %0d: sequence %0d decided when the reset timeout may have fired",
                       stream, rtag_seq));
      end
    end

    if (scfg.split_en) r.split = scfg.split_ports;
    return r;
  endfunction

  // table commands on the gate, pool, meter, recovery and counter tables
  function tbl_status_e table_command(tbl_id_e tbl, tbl_op_e op, bit view, int unsigned index,
                                      tbl_data_t data_in, output tbl_data_t data,
                                      output tbl_data_t mask);
    ct_tsn_cfg source;
    int limit;
    source = view ? oper() : admin;
    data = '0;
    mask = '0;
    case (tbl)
      TBL_GATE: limit = NUM_GATES;
      TBL_GATE_LIST: limit = GATE_POOL;
      TBL_METER: limit = NUM_METERS;
      default: limit = NUM_STREAMS;
    endcase
    if (tbl inside {TBL_STREAM_CNT, TBL_RCVY_CNT}) begin
      if (op != TOP_READ) return TST_BAD_OP;
    end else if (!(op inside {TOP_READ, TOP_WRITE})) return TST_BAD_OP;
    if (index >= limit) return TST_BAD_INDEX;

    if (op == TOP_WRITE) begin
      case (tbl)
        TBL_GATE: begin
          admin.gate[index] = data_in[$bits(gate_row_t)-1:0];
          gate_written[index] = 1;
        end
        TBL_GATE_LIST: admin.pool[index] = data_in[$bits(gate_pool_t)-1:0];
        TBL_METER: begin
          admin.meter[index] = data_in[$bits(meter_param_t)-1:0];
          meter_written[index] = 1;
        end
        default: begin
          admin.rcvy[index] = data_in[$bits(rcvy_entry_t)-1:0];
          stream_changed[index] = 1;
        end
      endcase
      return TST_OK;
    end

    case (tbl)
      TBL_GATE: begin
        data[$bits(gate_row_t)-1:0] = source.gate[index];
        mask[$bits(gate_row_t)-1:0] = '1;
      end
      TBL_GATE_LIST: begin
        data[$bits(gate_pool_t)-1:0] = source.pool[index];
        mask[$bits(gate_pool_t)-1:0] = '1;
      end
      TBL_METER: begin
        data[$bits(meter_param_t)-1:0] = source.meter[index];
        mask[$bits(meter_param_t)-1:0] = '1;
        data[$bits(meter_param_t)] = meters[index].red_hi;
        mask[$bits(meter_param_t)] = meters[index].red_lo == meters[index].red_hi;
      end
      TBL_RCVY: begin
        data[$bits(rcvy_entry_t)-1:0] = source.rcvy[index];
        mask[$bits(rcvy_entry_t)-1:0] = '1;
      end
      TBL_STREAM_CNT: begin
        filter_counts_t f;
        f = filter.exists(index) ? filter[index] : '{default: 0};
        data[0+:32]   = 32'(f.matching);
        data[32+:32]  = 32'(f.passing);
        data[64+:32]  = 32'(f.not_passing);
        data[96+:32]  = 32'(f.passing_sdu);
        data[128+:32] = 32'(f.not_passing_sdu);
        data[160+:32] = 32'(f.red);
        mask[191:0]   = '1;
      end
      default: begin
        ct_rcvy_counts c;
        c = counts_of(int'(index));
        data[0+:32]   = 32'(c.passed);
        data[32+:32]  = 32'(c.discarded);
        data[64+:32]  = 32'(c.out_of_order);
        data[96+:32]  = 32'(c.rogue);
        data[128+:32] = 32'(c.lost);
        data[160+:32] = 32'(c.tagless);
        data[192+:32] = 32'(c.resets_lo);
        data[224+:32] = 32'(c.latent_resets_lo);
        data[256+:16] = generated.exists(index) ? generated[index] : '0;
        mask[255:0]   = '1;
        mask[256+:16] = '1;
        if (c.resets_lo != c.resets_hi || round_open()) mask[192+:32] = '0;
        if (c.latent_resets_lo != c.latent_resets_hi || round_open()) mask[224+:32] = '0;
      end
    endcase
    return TST_OK;
  endfunction

endclass
