// scapy frames through the switch, egress pcaps decoded by tshark and compared with the model
task automatic test_pcap_tshark();
  localparam vid_t VID_A = 10;
  localparam vid_t VID_B = 20;
  localparam int unsigned GAP_FACTOR = 3;
  string folder;
  string script_root;
  int unsigned count;
  byte_q_t frames[NUM_PORTS][$];
  longint unsigned stamps[NUM_PORTS][$];
  int unsigned next[NUM_PORTS];
  longint unsigned next_cycle[NUM_PORTS];
  int unsigned total;
  int status;

  if (!$value$plusargs("pcap_dir=%s", folder)) folder = $sformatf("build/pcap_tshark.%0d", seed);
  if (!$value$plusargs("root=%s", script_root)) script_root = ".";
  if (!$value$plusargs("frames=%d", count)) count = 80;

  // scapy writes the input pcaps and the stream keys
  status = $system($sformatf("rm -rf %s && mkdir -p %s/in", folder, folder));
  if (status != 0) begin
    tb_error($sformatf("could not create %s/in, status %0d", folder, status));
    finish_test();
  end
  status = $system($sformatf(
      "python3 %s/dv/tests/cases/gen_frames.py %s/in --seed %0d --count %0d --streams %s/in/streams.txt > %s/gen.log 2>&1",
      script_root, folder, seed, count, folder, folder));
  if (status != 0) begin
    tb_error($sformatf("gen_frames.py failed with status %0d, see %s/gen.log", status, folder));
    finish_test();
  end
  total = 0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (ct_pcap::read($sformatf("%s/in/in_p%0d.pcap", folder, port), frames[port], stamps[port]) < 0) begin
      tb_error($sformatf("cannot read %s/in/in_p%0d.pcap", folder, port));
      finish_test();
    end
    total += frames[port].size();
    next[port] = 0;
    next_cycle[port] = 0;
  end

  start_dut();
  pcap_configure({folder, "/in/streams.txt"}, VID_A, VID_B);
  check_trailer = 1'b0;
  if (!scoreboard.open_output(folder)) begin
    tb_error($sformatf("cannot write the output pcaps in %s", folder));
    finish_test();
  end

  // Until an address is learned its frames flood, so each port waits a few 1G frame times
  // between frames and copies refused by a full queue are allowed and counted.
  model.may_drop_ports = '1;
  while (total > 0) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (next[port] < frames[port].size() && rx_queue[port].size() == 0 &&
          cycle >= next_cycle[port]) begin
        void'(send(port, frames[port][next[port]]));
        next_cycle[port] = cycle + GAP_FACTOR * (64'(frames[port][next[port]].size()) + 24) *
            CREDIT_ONE / 64'(RATE_1G);
        next[port]++;
        total--;
      end
    end
    @(posedge clk);
  end
  drain_and_check();
  scoreboard.close_output();
  $display("[scoreboard] copies refused or optional: %0d", scoreboard.dropped);

  // tshark decodes every egress frame and its header fields are compared with the model
  status = $system($sformatf("python3 %s/dv/tools/tshark_check.py %s > %s/tshark.log 2>&1",
                             script_root, folder, folder));
  void'($system($sformatf("tail -n 5 %s/tshark.log", folder)));
  if (status != 0) tb_error($sformatf("tshark_check.py failed with status %0d, see %s/tshark.log",
                                      status, folder));
endtask

// VLANs with mixed untagged sets, the five streams of the generator and their keys
task automatic pcap_configure(input string key_file, input vid_t vid_a, input vid_t vid_b);
  stream_cfg_t stream_config;
  sid_entry_t entry;
  tbl_status_e status;
  logic [TBL_INDEX_W-1:0] slot;
  int fd;
  int fields;
  int unsigned method;
  int unsigned vid;
  int unsigned ipv6;
  int unsigned dscp;
  int unsigned protocol;
  int unsigned src_port;
  int unsigned dst_port;
  int unsigned handle;
  logic [47:0] mac;
  logic [127:0] src_ip;
  logic [127:0] dst_ip;
  int unsigned keys;

  vlan_write(vid_a, 8'hff, 8'h0f);
  vlan_write(vid_b, 8'hf3, 8'hc0);
  vlan_write(1, 8'hff, 8'h55);

  // null, active destination, source, IPv4 and IPv6 streams
  stream_config = '0;
  stream_config.rtag_ports = 8'h0c;
  stream_write(1, stream_config);
  stream_config = '0;
  stream_config.rewrite_en = 1'b1;
  stream_config.rw_da = 48'h02_00_00_00_aa_01;
  stream_config.rw_vid = 12'd300;
  stream_config.rw_pcp = 3'd5;
  stream_write(2, stream_config);
  stream_config = '0;
  stream_config.rtag_ports = 8'h30;
  stream_write(3, stream_config);
  stream_config = '0;
  stream_config.rtag_ports = 8'hc3;
  stream_write(4, stream_config);
  stream_config = '0;
  stream_config.rtag_ports = 8'h05;
  stream_config.rewrite_en = 1'b1;
  stream_config.rw_da = 48'h02_00_00_00_aa_02;
  stream_config.rw_vid = 12'd20;
  stream_config.rw_pcp = 3'd1;
  stream_write(5, stream_config);

  fd = $fopen(key_file, "r");
  if (fd == 0) begin
    tb_error($sformatf("cannot read %s", key_file));
    finish_test();
  end
  keys = 0;
  forever begin
    fields = $fscanf(fd, "%d %h %d %d %h %h %d %d %d %d %d\n", method, mac, vid, ipv6, src_ip,
                     dst_ip, dscp, protocol, src_port, dst_port, handle);
    if (fields <= 0) break;
    if (fields != 11) begin
      tb_error($sformatf("%s: line %0d has %0d fields", key_file, keys + 1, fields));
      break;
    end
    entry = '0;
    entry.key.method = sid_method_e'(method);
    entry.key.mac = mac;
    entry.key.vid = vid_t'(vid);
    entry.key.ipv6 = ipv6[0];
    entry.key.src_ip = src_ip;
    entry.key.dst_ip = dst_ip;
    entry.key.dscp = 6'(dscp);
    entry.key.protocol = 8'(protocol);
    entry.key.src_port = 16'(src_port);
    entry.key.dst_port = 16'(dst_port);
    sid_insert(entry.key, stream_t'(handle), status, slot);
    if (status != TST_OK) tb_error($sformatf("sid insert of key %0d: %s", keys, status.name()));
    keys++;
  end
  $fclose(fd);
  if (keys == 0) tb_error($sformatf("%s holds no key", key_file));

  // port 4 classifies untagged frames into VID A with priority 5, port 5 sends low classes
  // on the preemptable stream
  u_apb.port_write(4, REG_PORT_VLAN, port_vlan_value(vid_a, 5, 1'b0, 1'b1));
  u_apb.port_write(5, REG_PORT_PREEMPT, 32'h0f);
  commit();
endtask
