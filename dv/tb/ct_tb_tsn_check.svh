// talker frame behind an output frame, for the recovery invariant
typedef struct {
  int   stream;
  seq_t seq;
} tsn_sent_t;

tsn_sent_t tsn_sent[int unsigned];
// per stream: history length and reset timeout, for streams whose output is watched
int unsigned rcvy_watch_history[int];
bit rcvy_watch_match[int];
longint rcvy_watch_timeout_ns[int];
// per (stream, egress port, recovery state): numbers passed and the time of the last pass
bit rcvy_passed[string][int];
longint rcvy_last_pass[string];
seq_t rcvy_newest[string];
int unsigned rcvy_once_checked;

function automatic void rcvy_once_check(ct_tb_frame frame);
  tsn_sent_t sent;
  string key;
  int version;
  longint gap;
  if (!tsn_sent.exists(frame.id)) return;
  sent = tsn_sent[frame.id];
  if (!rcvy_watch_history.exists(sent.stream)) return;
  // a frame the model did not predict is taken under the version in force when it left
  version = model.tsn.version_at((scoreboard.last_match != null) ?
                                 scoreboard.last_match.first_ns : longint'(frame.first_time));
  key = $sformatf("%0d/%0d/%0d", sent.stream, frame.port,
                  model.tsn.rcvy_state(version, sent.stream).id);
  rcvy_once_checked++;
  if (rcvy_last_pass.exists(key)) begin
    gap = longint'(frame.first_time) - rcvy_last_pass[key];
    if (rcvy_watch_timeout_ns[sent.stream] >= 0 && gap >= rcvy_watch_timeout_ns[sent.stream]) begin
      rcvy_passed[key].delete();
      rcvy_newest.delete(key);
    end
  end
  if (rcvy_watch_match[sent.stream]) begin
    // match algorithm: the last passed number
    if (rcvy_newest.exists(key) && rcvy_newest[key] == sent.seq) begin
      tb_error($sformatf("stream %0d: sequence %0d passed twice in a row on port %0d",
                         sent.stream, sent.seq, frame.port));
    end
    rcvy_newest[key] = sent.seq;
  end else begin
    if (rcvy_passed.exists(key) && rcvy_passed[key].exists(int'(sent.seq)) &&
        ct_rcvy_state::delta(rcvy_newest[key], sent.seq) < int'(rcvy_watch_history[sent.stream])) begin
      tb_error($sformatf("stream %0d: sequence %0d passed twice on port %0d within its history",
                         sent.stream, sent.seq, frame.port));
    end
    rcvy_passed[key][int'(sent.seq)] = 1'b1;
    if (!rcvy_newest.exists(key) || ct_rcvy_state::delta(sent.seq, rcvy_newest[key]) > 0)
      rcvy_newest[key] = sent.seq;
  end
  rcvy_last_pass[key] = longint'(frame.first_time);
endfunction

// output frames by destination address
int unsigned tx_by_da[mac_t];

// class of each egress frame as predicted, and first beats next to the latest flip per ingress
// port, for the port checks of the random commit tests
bit commit_watch;
int commit_class[int unsigned];
int unsigned near_flip_old[NUM_PORTS];
int unsigned near_flip_new[NUM_PORTS];
localparam longint NEAR_FLIP_NS = 16;

function automatic void commit_watch_frame(ct_tb_frame frame);
  ct_copy match;
  longint distance;
  match = scoreboard.last_match;
  commit_class[frame.id] = (match != null) ? int'(match.tc) : -1;
  if (match == null) return;
  distance = match.first_ns - model.flip_ns;
  if (distance > -NEAR_FLIP_NS && distance <= 0) near_flip_old[match.in_port]++;
  if (distance > 0 && distance <= NEAR_FLIP_NS) near_flip_new[match.in_port]++;
endfunction

function automatic void tsn_tx_check(ct_tb_frame frame);
  mac_t da;
  if (frame.data.size() >= 6) begin
    for (int i = 0; i < 6; i++) da = {da[39:0], frame.data[i]};
    tx_by_da[da]++;
  end
  rcvy_once_check(frame);
  if (commit_watch) commit_watch_frame(frame);
endfunction
