// table access, traffic and checks for stream filtering, policing, replication and elimination

localparam mac_t TSN_LISTENER = 48'h02_00_00_00_0c_b0;
localparam mac_t TSN_TALKER = 48'h02_00_00_00_0c_a0;
localparam mac_t TSN_FILLER = 48'h02_00_00_00_0c_f0;

// table writes and reads

task automatic tsn_write(input tbl_id_e tbl, input int unsigned index, input tbl_data_t data);
  logic [TBL_INDEX_W-1:0] slot;
  tbl_data_t response;
  table_expect(tbl, TOP_WRITE, 1'b0, index, data, TST_OK, slot, response);
endtask

task automatic tsn_read(input tbl_id_e tbl, input int unsigned index, output tbl_data_t data);
  logic [TBL_INDEX_W-1:0] slot;
  table_expect(tbl, TOP_READ, 1'b0, index, '0, TST_OK, slot, data);
endtask

task automatic gate_write(input int unsigned gate, input gate_row_t row);
  tsn_write(TBL_GATE, gate, tbl_data_t'(row));
endtask

task automatic gate_pool_write(input int unsigned index, input gate_pool_t entry);
  tsn_write(TBL_GATE_LIST, index, tbl_data_t'(entry));
endtask

task automatic meter_write(input int unsigned meter, input meter_param_t params);
  tsn_write(TBL_METER, meter, tbl_data_t'(params));
endtask

task automatic rcvy_write(input stream_t stream, input rcvy_entry_t params);
  tsn_write(TBL_RCVY, 32'(stream), tbl_data_t'(params));
endtask

// a list of (open, interval) steps from pool index start, and the gate that runs it
task automatic gate_list(input int unsigned gate, input int unsigned start, input bit open[$],
                         input longint interval_ns[$], input longint cycle_ns,
                         input longint extension_ns = 0, input pcp_t ipv[$] = {},
                         input bit ipv_valid[$] = {});
  gate_row_t row;
  for (int i = 0; i < open.size(); i++) begin
    gate_pool_t entry;
    entry = '0;
    entry.open = open[i];
    entry.interval = 32'(interval_ns[i]);
    if (i < ipv.size()) entry.ipv = ipv[i];
    if (i < ipv_valid.size()) entry.ipv_valid = ipv_valid[i];
    gate_pool_write((start + i) % GATE_POOL, entry);
  end
  row = '0;
  row.start = 10'(start);
  row.count = 10'(open.size());
  row.cycle_time = 32'(cycle_ns);
  row.cycle_ext = 32'(extension_ns);
  gate_write(gate, row);
endtask

// a gate without a running list, fixed open or closed
task automatic gate_fixed(input int unsigned gate, input bit open);
  gate_row_t row;
  row = '0;
  row.open = open;
  gate_write(gate, row);
endtask

// reads of the per-stream counters; the model checks every word it can predict
task automatic stream_counts(input stream_t stream, output logic [31:0] words[6]);
  tbl_data_t data;
  tsn_read(TBL_STREAM_CNT, 32'(stream), data);
  for (int i = 0; i < 6; i++) words[i] = data[32*i+:32];
  if (words[0] != words[3] + words[4] || words[3] != words[1] + words[2]) begin
    tb_error($sformatf("stream %0d counters break matching = passing SDU + not passing SDU = %0d",
                       stream, words[0]));
  end
endtask

task automatic rcvy_counts(input stream_t stream, output logic [31:0] words[9]);
  tbl_data_t data;
  tsn_read(TBL_RCVY_CNT, 32'(stream), data);
  for (int i = 0; i < 9; i++) words[i] = data[32*i+:32];
endtask

function automatic rcvy_entry_t rcvy_params(input int unsigned history, input int unsigned reset_ticks,
                                            input bit match = 1'b0);
  rcvy_entry_t params;
  params = '0;
  params.hist_len = 6'(history);
  params.reset_ticks = 16'(reset_ticks);
  params.match_alg = match;
  params.latent_paths = 4'd2;
  return params;
endfunction

function automatic meter_param_t meter_params(input int unsigned cir, input int unsigned cbs,
                                              input int unsigned eir, input int unsigned ebs);
  meter_param_t params;
  params = '0;
  params.cir = 24'(cir);
  params.cbs = 20'(cbs);
  params.eir = 24'(eir);
  params.ebs = 20'(ebs);
  return params;
endfunction

// a stream on (destination, VID) with its frames forwarded to ports
task automatic tsn_stream(input stream_t stream, input mac_t da, input vid_t vid,
                          input port_mask_t ports, input stream_cfg_t config_entry);
  tbl_status_e status;
  logic [TBL_INDEX_W-1:0] slot;
  stream_write(stream, config_entry);
  sid_insert(dest_key(da, vid), stream, status, slot);
  if (status != TST_OK) tb_error($sformatf("stream %0d key insert: %s", stream, status.name()));
  if (ports != '0) fdb_static(da, vid, ports);
endtask

// frames

// a talker frame with an R-TAG; the id names the talker frame, so both copies share it
function automatic bytes_t rtag_frame(input mac_t da, input bit vlan_tagged, input vid_t vid,
                                      input pcp_t pcp, input seq_t seq, input int unsigned length,
                                      input int unsigned id, input bit dei = 1'b0,
                                      input mac_t sa = TSN_TALKER);
  bytes_t data;
  data = eth_header(da, sa, vlan_tagged, vid, pcp, ETH_TYPE_RTAG);
  if (vlan_tagged) data[14][4] = dei;
  put16(data, 16'h0000);
  put16(data, seq);
  put16(data, 16'h88b5);
  finish_frame(data, length, id);
  return data;
endfunction

// one copy of a talker frame on a member stream port, remembered for the recovery check
function automatic ct_tb_frame send_member(input int unsigned port, input stream_t stream,
                                           input seq_t seq, input bytes_t data);
  ct_tb_frame frame;
  int unsigned id;
  frame = send(port, data);
  id = frame.id;
  tsn_sent[id] = '{stream: int'(stream), seq: seq};
  return frame;
endfunction

// the recovery invariant

task automatic rcvy_watch(input stream_t stream, input rcvy_entry_t params);
  rcvy_watch_history[int'(stream)] = ct_rcvy_state::history_length(params);
  rcvy_watch_match[int'(stream)] = params.match_alg;
  rcvy_watch_timeout_ns[int'(stream)] = (params.reset_ticks == 0) ? -1 :
      (longint'(params.reset_ticks) - 1) * RCVY_TICK_NS - RCVY_ROUND_NS;
endtask

// A number may pass again on one port only after a reset: a new recovery state from a commit
// (selected by the version of the copy that passed), or a reset timeout, which needs the stream
// to have passed nothing for at least the shortest timeout. The match algorithm keeps only the
// last number, so there a number may pass again once another has passed after it. Frames the
// scoreboard rejects are checked too.

// the R-TAG and header decode by tshark over the output pcaps
task automatic tshark_open(output string dir);
  if (!$value$plusargs("pcap_dir=%s", dir)) dir = $sformatf("build/pcap/%s_%0d", test_name, seed);
  void'($system({"mkdir -p ", dir}));
  if (!scoreboard.open_output(dir)) tb_error({"cannot write pcaps to ", dir});
endtask

task automatic tshark_verify(input string dir);
  int status;
  scoreboard.close_output();
  status = $system({"python3 dv/tools/tshark_check.py ", dir});
  if (status != 0) tb_error($sformatf("tshark check of %s failed with status %0d", dir, status));
endtask

// waits until the block time passes a value
task automatic wait_until_ptp_ns(input longint time_ns);
  while (longint'(ptp_now) < time_ns) @(posedge clk);
endtask

// arms a commit at an absolute time and returns at once
task automatic commit_arm(input longint time_ns, input longint cycle_ns = 0);
  u_apb.write_ok(REG_COMMIT_TIME_LO, 32'(time_ns));
  u_apb.write_ok(REG_COMMIT_TIME_HI, 32'(time_ns >> 32));
  u_apb.write_ok(REG_COMMIT_CYCLE, 32'(cycle_ns));
  u_apb.write_ok(REG_COMMIT_CTRL, 32'h1);
endtask

// waits for the flip and the sync of an armed commit
task automatic commit_wait(input int unsigned count_before);
  localparam int unsigned COMMIT_TIMEOUT = 200_000;
  logic [APB_DW-1:0] status;
  logic [APB_DW-1:0] count;
  longint unsigned start;
  start = cycle;
  forever begin
    u_apb.read_ok(REG_COMMIT_STATUS, status);
    u_apb.read_ok(REG_COMMIT_COUNT, count);
    if (status[1:0] == 2'b00 && count == count_before + 1) break;
    if (cycle - start > longint'(COMMIT_TIMEOUT)) begin
      tb_error($sformatf("commit never completed, COMMIT_STATUS %08x", status));
      break;
    end
    wait_cycles(64);
  end
endtask

// a table that answers TST_BAD_OP belongs to a feature that is not built
task automatic feature_probe(input tbl_id_e tbl, output bit built);
  tbl_status_e status;
  logic [TBL_INDEX_W-1:0] slot;
  tbl_data_t response;
  model.tsn.probing = 1'b1;
  u_apb.table_op(tbl, TOP_READ, 1'b0, '0, '0, status, slot, response);
  model.tsn.probing = 1'b0;
  built = status != TST_BAD_OP;
endtask

// recovery streams

int unsigned talker_id[string];

// one id per talker frame of a stream, shared by its copies
function automatic int unsigned talker_frame_id(input stream_t stream, input seq_t seq,
                                                input int unsigned round = 0);
  string key;
  key = $sformatf("%0d/%0d/%0d", stream, seq, round);
  if (!talker_id.exists(key)) talker_id[key] = new_id();
  return talker_id[key];
endfunction

// a recovering stream on the listener address, forwarded to ports
task automatic rcvy_stream(input stream_t stream, input mac_t da, input port_mask_t ports,
                           input rcvy_entry_t params, input port_mask_t rtag_ports = '0);
  stream_cfg_t config_entry;
  config_entry = '0;
  config_entry.seq_rcvy_en = 1'b1;
  config_entry.rtag_ports = rtag_ports;
  tsn_stream(stream, da, 1, ports, config_entry);
  rcvy_write(stream, params);
  rcvy_watch(stream, params);
endtask

// Two member streams at line rate, the second port started offset cycles later, so every pair
// of copies reaches recovery in a known order.
task automatic rcvy_paths(input stream_t stream, input mac_t da, input int unsigned port_a,
                          input seq_t path_a[$], input int unsigned port_b, input seq_t path_b[$],
                          input int unsigned length, input int unsigned offset_cycles,
                          input int unsigned round = 0);
  foreach (path_a[i]) begin
    void'(send_member(port_a, stream, path_a[i], rtag_frame(
                      da, 1'b0, '0, '0, path_a[i], length, talker_frame_id(stream, path_a[i], round))));
  end
  wait_cycles(offset_cycles);
  foreach (path_b[i]) begin
    void'(send_member(port_b, stream, path_b[i], rtag_frame(
                      da, 1'b0, '0, '0, path_b[i], length, talker_frame_id(stream, path_b[i], round))));
  end
endtask

// Two member streams at line rate, where a negative number is a filler frame that holds the
// slot of a lost copy. Both paths have as many slots, so the copies of one number stay within
// a slot of each other however much either path loses.
task automatic rcvy_paths_filled(input stream_t stream, input mac_t da, input int unsigned port_a,
                                 input int path_a[$], input int unsigned port_b, input int path_b[$],
                                 input int unsigned length, input int unsigned offset_cycles);
  if (path_a.size() != path_b.size()) tb_error("member paths of unequal length");
  foreach (path_a[i]) rcvy_slot_frame(stream, da, port_a, path_a[i], length);
  wait_cycles(offset_cycles);
  foreach (path_b[i]) rcvy_slot_frame(stream, da, port_b, path_b[i], length);
endtask

// a filler goes to an address whose static entry has no port, so it is dropped as DROP_NO_DEST
task automatic rcvy_filler_entry();
  fdb_static(TSN_FILLER, 1, '0);
endtask

function automatic void rcvy_slot_frame(input stream_t stream, input mac_t da,
                                        input int unsigned port, input int number,
                                        input int unsigned length);
  if (number < 0) begin
    void'(send(port, l2_frame(TSN_FILLER, TSN_TALKER, 1'b0, '0, '0, length, new_id())));
    return;
  end
  void'(send_member(port, stream, seq_t'(number), rtag_frame(
                    da, 1'b0, '0, '0, seq_t'(number), length,
                    talker_frame_id(stream, seq_t'(number)))));
endfunction

// a copy placed in a time slot, keeping the slots in order
function automatic void rcvy_place(ref seq_t numbers[$], ref int slots[$], input seq_t number,
                                   input int slot);
  int at;
  at = slots.size();
  while (at > 0 && slots[at-1] > slot) at--;
  numbers.insert(at, number);
  slots.insert(at, slot);
endfunction

// Copies sent in time slots, path b offset_cycles behind path a, so a lost copy leaves a gap
// and the two paths never drift apart by more than the copies queued in a slot.
task automatic rcvy_paths_slotted(input stream_t stream, input mac_t da, input int unsigned port_a,
                                  input seq_t numbers_a[$], input int slots_a[$],
                                  input int unsigned port_b, input seq_t numbers_b[$],
                                  input int slots_b[$], input int unsigned length,
                                  input int unsigned slot_cycles, input int unsigned offset_cycles);
  int last;
  int next_a;
  int next_b;
  last = 0;
  if (slots_a.size() != 0) last = slots_a[slots_a.size()-1];
  if (slots_b.size() != 0 && slots_b[slots_b.size()-1] > last) last = slots_b[slots_b.size()-1];
  next_a = 0;
  next_b = 0;
  for (int slot = 0; slot <= last; slot++) begin
    while (next_a < numbers_a.size() && slots_a[next_a] == slot) begin
      rcvy_slot_frame(stream, da, port_a, int'(numbers_a[next_a]), length);
      next_a++;
    end
    wait_cycles(offset_cycles);
    while (next_b < numbers_b.size() && slots_b[next_b] == slot) begin
      rcvy_slot_frame(stream, da, port_b, int'(numbers_b[next_b]), length);
      next_b++;
    end
    wait_cycles(slot_cycles - offset_cycles);
  end
endtask

// numbers sent on either path
function automatic int unsigned distinct(input seq_t path_a[$], input seq_t path_b[$]);
  bit seen[int];
  foreach (path_a[i]) seen[int'(path_a[i])] = 1'b1;
  foreach (path_b[i]) seen[int'(path_b[i])] = 1'b1;
  return seen.size();
endfunction

// copies one at a time, in a fixed order, gap_ns apart
task automatic rcvy_in_order(input stream_t stream, input mac_t da, input int unsigned ports[$],
                             input seq_t numbers[$], input int unsigned length,
                             input int unsigned round = 0, input longint gap_ns = 2_000);
  foreach (numbers[i]) begin
    void'(send_member(ports[i], stream, numbers[i], rtag_frame(
                      da, 1'b0, '0, '0, numbers[i], length, talker_frame_id(stream, numbers[i], round))));
    wait_cycles(int'(gap_ns * 8 / 25));
  end
endtask

