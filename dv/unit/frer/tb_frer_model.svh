// reference of the decision order and of sequence generation and recovery, written from the
// specification; it is applied in the order that the pipeline takes frames and sweep visits

class frame_c;
  int unsigned id;
  frame_rec_t rec;
  logic stream_active;
  drop_reason_e reason;
  port_mask_t dest;
  logic dei;
  seq_t seq;
  logic op;
  logic gen;
  logic psfp;
  logic sdu_fail;
  logic gate_fail;
  logic meter_red;
  logic learn;
  int unsigned epoch;
endclass

class rstate_c;
  bit take_any = 1;
  int unsigned rseq;
  bit [31:0] hist;
  int unsigned reset_left;
  int unsigned test_left;
  int unsigned lat_reset_left;
  int lat_diff;
  int unsigned incarnation;
  bit top_valid;
  int unsigned top;
endclass

class rcnt_c;
  int unsigned passed;
  int unsigned discarded;
  int unsigned out_of_order;
  int unsigned rogue;
  int unsigned lost;
  int unsigned tagless;
  int unsigned resets;
  int unsigned latent_resets;
  int unsigned gen_seq;
endclass

class model_c;
  // configuration per version, and the admin view of TBL_RCVY
  stream_cfg_t scfg[2][NUM_STREAMS];
  rcvy_cfg_t rcfg[2][NUM_STREAMS];
  rcvy_cfg_t rcfg_admin[NUM_STREAMS];
  port_cfg_t pcfg[2][NUM_PORTS];
  int unsigned meter_color[NUM_METERS];
  bit changed[NUM_STREAMS];
  bit blocked[NUM_STREAMS];
  int ver;

  // recovery states by stream and epoch, and the epoch each version uses
  rstate_c states[NUM_STREAMS][int unsigned];
  int unsigned epoch_of[NUM_STREAMS][2];
  int unsigned next_epoch = 1;
  rcnt_c cnt[NUM_STREAMS];
  int unsigned latent_errors;
  int unsigned incarnations;

  // passes per state incarnation, for the at-most-once check
  int unsigned passed_at[string];
  int unsigned pass_count;

  function new();
    for (int s = 0; s < NUM_STREAMS; s++) begin
      cnt[s] = new();
      epoch_of[s][0] = 0;
      epoch_of[s][1] = 0;
      states[s][0] = new();
    end
    ver = 0;
  endfunction

  function automatic rstate_c state_of(int unsigned stream, int unsigned epoch);
    if (!states[stream].exists(epoch)) begin
      states[stream][epoch] = new();
      states[stream][epoch].incarnation = ++incarnations;
    end
    return states[stream][epoch];
  endfunction

  static function automatic int hist_length(rcvy_cfg_t cfg);
    if (cfg.hist_len == 0) return 1;
    if (cfg.hist_len > 32) return 32;
    return int'(cfg.hist_len);
  endfunction

  static function automatic int saturate(int value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  // stage 1 of the decision: filters, gate, meter; called in the order frames leave it
  function automatic void decide_front(frame_c f, int ver_now);
    stream_cfg_t cfg;
    logic oversize;
    port_mask_t base;
    f.stream_active = f.rec.cls.stream_valid;
    cfg = f.rec.cls.scfg;
    oversize = f.stream_active && (cfg.max_sdu != 0) && (f.rec.length > cfg.max_sdu);

    base = f.rec.cls.da_hit ? f.rec.cls.da_ports : f.rec.cls.vlan.member;
    if (f.stream_active && cfg.split_en) base |= cfg.split_ports;
    f.dest = base & f.rec.cls.vlan.member;
    f.dest[f.rec.port] = 1'b0;
    f.dei = f.rec.cls.dei;
    f.seq = f.rec.rtag_seq;

    f.reason = DROP_NONE;
    if (pcfg[f.rec.ver][f.rec.port].vlan_filter_en && !f.rec.cls.vlan.member[f.rec.port]) begin
      f.reason = DROP_VLAN_FILTER;
    end else if (f.stream_active && (oversize || blocked[f.rec.cls.stream])) begin
      f.reason = DROP_SDU;
      if (oversize && cfg.oversize_block_en && (f.rec.ver == ver_now)) begin
        blocked[f.rec.cls.stream] = 1'b1;
      end
    end else if (f.stream_active && cfg.gate_en && !f.rec.cls.gate_open) begin
      f.reason = DROP_GATE_CLOSED;
    end else if (f.stream_active && cfg.meter_en && (meter_color[cfg.meter] == 2)) begin
      f.reason = DROP_METER_RED;
    end else if (f.stream_active && cfg.meter_en && (meter_color[cfg.meter] == 1)) begin
      f.dei = 1'b1;
    end

    f.psfp = f.stream_active && (f.reason != DROP_VLAN_FILTER);
    f.sdu_fail = (f.reason == DROP_SDU);
    f.gate_fail = (f.reason == DROP_GATE_CLOSED);
    f.meter_red = (f.reason == DROP_METER_RED);
    f.gen = f.stream_active && cfg.seq_gen_en;
    f.op = (f.reason == DROP_NONE) && f.stream_active && (cfg.seq_gen_en || cfg.seq_rcvy_en);
    f.learn = pcfg[f.rec.ver][f.rec.port].learn_en && !f.rec.sa[40];
  endfunction

  // the pass decision of one frame against its state
  function automatic bit recover(int unsigned stream, rstate_c st, rcvy_cfg_t cfg, bit has_rtag,
                                 int unsigned n);
    rcnt_c c = cnt[stream];
    int h = hist_length(cfg);
    int paths = (cfg.latent_paths == 0) ? 1 : int'(cfg.latent_paths);
    int d;
    bit pass = 0;
    if (!has_rtag) begin
      c.tagless++;
      if (cfg.take_no_seq) c.passed++;
      else c.discarded++;
      return cfg.take_no_seq;
    end
    d = int'((n - st.rseq) & 32'hffff);
    if (d >= 32768) d -= 65536;
    if (st.take_any) begin
      pass = 1;
      st.take_any = 0;
      st.rseq = n;
      st.hist = 1;
    end else if (cfg.match_alg) begin
      if (d != 0) begin
        pass = 1;
        st.rseq = n;
        if (d != 1) c.out_of_order++;
      end
    end else if ((d >= h) || (d <= -h)) begin
      c.rogue++;
    end else if (d <= 0) begin
      if (!st.hist[-d]) begin
        pass = 1;
        st.hist[-d] = 1'b1;
        if (d < 0) c.out_of_order++;
      end
    end else begin
      if (d != 1) c.out_of_order++;
      for (int i = h - d; i < h; i++) begin
        if (!st.hist[i]) c.lost++;
      end
      st.hist = st.hist << d;
      st.hist[0] = 1'b1;
      for (int i = h; i < 32; i++) st.hist[i] = 1'b0;
      st.rseq = n;
      pass = 1;
    end
    if (pass) begin
      c.passed++;
      st.reset_left = cfg.reset_ticks;
      st.lat_diff = saturate(st.lat_diff + paths - 1);
    end else begin
      c.discarded++;
      st.lat_diff = saturate(st.lat_diff - 1);
    end
    return pass;
  endfunction

  // a frame taking its recovery or generation step
  function automatic void frame_op(frame_c f, output string error);
    int unsigned s = f.rec.cls.stream;
    int unsigned e = epoch_of[s][f.rec.ver];
    rstate_c st;
    string key;
    error = "";
    f.epoch = e;
    if (f.gen) begin
      f.seq = seq_t'(cnt[s].gen_seq);
      cnt[s].gen_seq = (cnt[s].gen_seq + 1) & 32'hffff;
      return;
    end
    st = state_of(s, e);
    if (!recover(s, st, rcfg[f.rec.ver][s], f.rec.rtag_in, f.rec.rtag_seq)) begin
      f.reason = DROP_SEQ_DISCARD;
    end else if (f.rec.rtag_in) begin
      // a number passes at most once while it is within the history behind the newest one;
      // the match algorithm only remembers the last number, so that is its history
      int h = rcfg[f.rec.ver][s].match_alg ? 1 : hist_length(rcfg[f.rec.ver][s]);
      int unsigned n = f.rec.rtag_seq;
      int behind = st.top_valid ? int'((st.top - n) & 32'hffff) : 65536;
      key = $sformatf("%0d.%0d", st.incarnation, n);
      if (passed_at.exists(key) && (behind < h) && (pass_count - passed_at[key] < 65536 - h)) begin
        error = $sformatf("stream %0d passed sequence number %0d twice", s, n);
      end
      if (!st.top_valid || rcfg[f.rec.ver][s].match_alg
          || (((n - st.top) & 32'hffff) != 0 && ((n - st.top) & 32'hffff) < 32768)) begin
        st.top = n;
        st.top_valid = 1'b1;
      end
      passed_at[key] = pass_count;
      pass_count++;
    end
  endfunction

  // a visit of the timer sweep
  function automatic void visit(int unsigned s);
    rstate_c st = state_of(s, epoch_of[s][ver]);
    rcvy_cfg_t cfg = rcfg[ver][s];
    if ((cfg.reset_ticks != 0) && !st.take_any) begin
      if (st.reset_left <= 1) begin
        st.take_any = 1;
        st.top_valid = 1'b0;
        st.incarnation = ++incarnations;
        cnt[s].resets++;
      end else begin
        st.reset_left--;
      end
    end
    if (cfg.latent_en) begin
      if (st.test_left <= 1) begin
        if (((st.lat_diff < 0) ? -st.lat_diff : st.lat_diff) > int'(cfg.latent_diff)) begin
          latent_errors++;
        end
        st.test_left = cfg.latent_period;
      end else begin
        st.test_left--;
      end
      if (st.lat_reset_left <= 1) begin
        st.lat_diff = 0;
        cnt[s].latent_resets++;
        st.lat_reset_left = cfg.latent_reset_period;
      end else begin
        st.lat_reset_left--;
      end
    end
  endfunction

  // a flip after this cycle's frames: changed streams get a fresh state for the new version
  function automatic void flip(stream_cfg_t scfg_admin[NUM_STREAMS]);
    int nv = 1 - ver;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      scfg[nv][s] = scfg_admin[s];
      rcfg[nv][s] = rcfg_admin[s];
      if (changed[s]) begin
        epoch_of[s][nv] = next_epoch++;
        blocked[s] = 1'b0;
      end else begin
        epoch_of[s][nv] = epoch_of[s][ver];
      end
      changed[s] = 1'b0;
    end
    pcfg[nv] = pcfg[ver];
    ver = nv;
  endfunction

endclass
