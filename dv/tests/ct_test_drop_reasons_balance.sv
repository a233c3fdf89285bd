// every drop reason on one run: frames in equal frames passed plus drops by reason on every
// port, copies enqueued or refused, and the per-stream filter and recovery counters balance
task automatic test_drop_reasons_balance();
  localparam vid_t VID_MEMBERS = 40;
  localparam vid_t VID_EMPTY = 41;
  localparam int unsigned FULL_PORT = 6;
  localparam int unsigned OUT_PORT = 2;
  localparam stream_t SDU_STREAM = 100;
  localparam stream_t BLOCK_STREAM = 101;
  localparam stream_t GATE_STREAM = 102;
  localparam stream_t METER_STREAM = 103;
  localparam stream_t RCVY_STREAM = 104;
  localparam int unsigned STREAMS = 5;
  stream_cfg_t config_entry;
  logic [31:0] words[6];
  logic [31:0] rcvy_words[9];
  longint unsigned total[NUM_PORT_CNT];
  mac_t das[STREAMS];
  bytes_t runt;

  start_dut();
  vlan_write(VID_MEMBERS, 8'b0100_0101, 8'b0100_0101);
  u_apb.port_write(1, REG_PORT_VLAN, port_vlan_value(1, 0, 1'b1, 1'b1));
  u_apb.port_write(FULL_PORT, REG_PORT_QUEUE_LIMIT, 0);
  for (int s = 0; s < STREAMS; s++) das[s] = unicast_mac(32'hf00 + s);
  config_entry = '0;
  config_entry.max_sdu = 100;
  tsn_stream(SDU_STREAM, das[0], 1, port_mask_t'(1 << OUT_PORT), config_entry);
  config_entry.oversize_block_en = 1'b1;
  tsn_stream(BLOCK_STREAM, das[1], 1, port_mask_t'(1 << OUT_PORT), config_entry);
  gate_fixed(7, 1'b0);
  config_entry = '0;
  config_entry.gate_en = 1'b1;
  config_entry.gate = 7;
  tsn_stream(GATE_STREAM, das[2], 1, port_mask_t'(1 << OUT_PORT), config_entry);
  meter_write(9, meter_params(0, 100, 0, 0));
  config_entry = '0;
  config_entry.meter_en = 1'b1;
  config_entry.meter = 9;
  tsn_stream(METER_STREAM, das[3], 1, port_mask_t'(1 << OUT_PORT), config_entry);
  rcvy_stream(RCVY_STREAM, das[4], port_mask_t'(1 << OUT_PORT), rcvy_params(4, 0));
  commit();
  model.may_drop_ports = port_mask_t'(1 << FULL_PORT);

  // front end: MAC error, too short, too long
  void'(send(0, l2_frame(das[0], TSN_TALKER, 1'b0, '0, '0, 80, new_id()), 1'b1));
  runt = l2_frame(das[0], TSN_TALKER, 1'b0, '0, '0, 20, new_id());
  runt = runt[0:MIN_FRAME_BYTES-2];
  void'(send(0, runt));
  void'(send(0, l2_frame(das[0], TSN_TALKER, 1'b0, '0, '0, 1600, new_id())));
  // VLAN filter on port 1, no destination in an empty VLAN, queue full on the full port
  void'(send(1, l2_frame(das[0], TSN_TALKER, 1'b1, VID_MEMBERS, 0, 80, new_id())));
  void'(send(3, l2_frame(48'hffff_ffff_ffff, TSN_TALKER, 1'b1, VID_EMPTY, 0, 80, new_id())));
  for (int i = 0; i < 4; i++) begin
    void'(send(3, l2_frame(48'hffff_ffff_ffff, TSN_TALKER, 1'b1, VID_MEMBERS, 0, 80, new_id())));
  end
  // stream filter: SDU, oversize blocking, closed gate, red meter, recovery discard
  void'(send(4, l2_frame(das[0], TSN_TALKER, 1'b0, '0, '0, 101, new_id())));
  void'(send(4, l2_frame(das[0], TSN_TALKER, 1'b0, '0, '0, 100, new_id())));
  void'(send(4, l2_frame(das[1], TSN_TALKER, 1'b0, '0, '0, 101, new_id())));
  void'(send(4, l2_frame(das[1], TSN_TALKER, 1'b0, '0, '0, 60, new_id())));
  void'(send(4, l2_frame(das[2], TSN_TALKER, 1'b0, '0, '0, 60, new_id())));
  for (int i = 0; i < 3; i++) begin
    void'(send(4, l2_frame(das[3], TSN_TALKER, 1'b0, '0, '0, 60, new_id())));
  end
  wait_drain();
  rcvy_in_order(RCVY_STREAM, das[4], '{5, 7, 5, 7}, '{16'd1, 16'd1, 16'd2, 16'd2}, 90);
  wait_drain();

  // no buffer: every egress stalled while two 10G ports flood long frames
  model_allow_no_buffer();
  for (int port = 0; port < NUM_PORTS; port++) begin
    u_apb.port_write(port, REG_PORT_QUEUE_LIMIT, NUM_CELLS - 1);
    u_apb.port_write(port, REG_PORT_LIMIT, NUM_CELLS - 1);
  end
  commit();
  for (int port = 0; port < NUM_PORTS; port++) tx_backpressure_percent[port] = 100;
  for (int i = 0; i < 110; i++) begin
    void'(send(0, l2_frame(unicast_mac(32'hf80 + i % 3), TSN_TALKER, 1'b0, '0, '0, 1514, new_id())));
    void'(send(1, l2_frame(unicast_mac(32'hf90 + i % 3), TSN_TALKER, 1'b0, '0, '0, 1514, new_id())));
  end
  wait_sent();
  wait_cycles(200);
  for (int port = 0; port < NUM_PORTS; port++) tx_backpressure_percent[port] = 0;
  drain_and_check();

  // every reason counted somewhere, except transmission overrun, which needs the gate
  // control lists
  foreach (total[i]) total[i] = 0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int i = 0; i < NUM_PORT_CNT; i++) total[i] += longint'(counters[port][i]);
  end
  for (int i = int'(CNT_DROP_ABORTED); i <= int'(CNT_DROP_QUEUE_FULL); i++) begin
    if (i == int'(CNT_TX_ENQUEUED)) continue;
    if (total[i] == 0) tb_error($sformatf("no frame was counted as %s", port_cnt_e'(i)));
  end
  check_equal("DROP_OVERRUN", CNT_W'(total[CNT_DROP_OVERRUN]), 0);
  for (int s = 0; s < STREAMS; s++) stream_counts(SDU_STREAM + stream_t'(s), words);
  rcvy_counts(RCVY_STREAM, rcvy_words);
  check_equal("recovery passed + discarded", rcvy_words[0] + rcvy_words[1], 4);
  check_equal("recovery discarded against DROP_SEQ_DISCARD", rcvy_words[1],
              CNT_W'(total[CNT_DROP_SEQ_DISCARD]));
endtask
