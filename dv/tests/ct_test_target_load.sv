// full line rate on all eight ports, port pairs exchanging unicast frames, nothing may be lost
task automatic target_load(input int unsigned frame_bytes);
  localparam mac_t BROADCAST = 48'hffff_ffff_ffff;
  localparam int unsigned REFILL = 4;
  int unsigned frames;
  int unsigned queued[NUM_PORTS];
  bit more;
  mac_t hosts[NUM_PORTS];
  longint unsigned sent_before[NUM_PORTS];

  if (!$value$plusargs("frames=%d", frames)) frames = 500;
  start_dut();
  for (int port = 0; port < NUM_PORTS; port++) begin
    hosts[port] = unicast_mac(32'hc00 + port);
    void'(send(port, l2_frame(BROADCAST, hosts[port], 1'b0, '0, '0, 64, new_id())));
  end
  wait_drain();
  for (int port = 0; port < NUM_PORTS; port++) sent_before[port] = tx_count[port][0];
  report_speed();

  // frames are made as the MAC models need them, to keep memory flat on long runs
  for (int port = 0; port < NUM_PORTS; port++) queued[port] = 0;
  do begin
    more = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      while (queued[port] < frames && rx_queue[port].size() < REFILL) begin
        void'(send(
            port, l2_frame(hosts[port^1], hosts[port], 1'b0, '0, '0, frame_bytes, new_id())
        ));
        queued[port]++;
      end
      if (queued[port] < frames) more = 1'b1;
    end
    @(posedge clk);
  end while (more);
  drain_and_check();
  for (int port = 0; port < NUM_PORTS; port++) begin
    check_equal($sformatf("port %0d frames out", port),
                CNT_W'(tx_count[port][0] - sent_before[port]), CNT_W'(frames));
    for (int i = int'(CNT_DROP_MAC_ERROR); i <= int'(CNT_DROP_SEQ_DISCARD); i++) begin
      check_equal($sformatf("port %0d %s", port, port_cnt_e'(i)), counters[port][i], 0);
    end
    check_equal($sformatf("port %0d DROP_QUEUE_FULL", port), counters[port][CNT_DROP_QUEUE_FULL],
                0);
  end
endtask

task automatic test_target_load_64();
  target_load(64 - FCS_BYTES);
endtask

task automatic test_target_load_1518();
  target_load(1518 - FCS_BYTES);
endtask
