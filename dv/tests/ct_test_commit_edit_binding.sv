// Edits bind at the first byte in. Frames queued behind a stalled egress keep the tagging,
// R-TAG and rewrite of their version when a commit changes them, in both directions, and frames
// whose first beats straddle the flip take the version of their first beat.
task automatic test_commit_edit_binding();
  localparam int unsigned SOURCE = 2;
  localparam int unsigned TARGET = 3;
  localparam stream_t REWRITE = 1;
  localparam stream_t RTAG = 2;
  localparam int unsigned TRAIN_BYTES = 60;
  localparam int unsigned REPEATS = 4;
  localparam int unsigned SLOW_PORT = 4;
  stream_cfg_t rewrite_config;
  stream_cfg_t rtag_config;
  tbl_status_e status;
  logic [TBL_INDEX_W-1:0] slot;

  commit_setup();
  rewrite_config = '0;
  rewrite_config.rewrite_en = 1'b1;
  rewrite_config.rw_da = unicast_mac(32'h5100);
  rewrite_config.rw_vid = 12'd100;
  rewrite_config.rw_pcp = 3'd5;
  rewrite_config.rtag_ports = port_mask_t'(1 << TARGET);
  rtag_config = '0;
  rtag_config.rtag_ports = port_mask_t'(1 << TARGET);
  stream_write(REWRITE, rewrite_config);
  stream_write(RTAG, rtag_config);
  sid_insert(dest_key(commit_host[TARGET][1], COMMIT_VID), REWRITE, status, slot);
  sid_insert(source_key(commit_host[SOURCE][2], COMMIT_VID), RTAG, status, slot);
  commit();

  // queued across the commit, tagged to untagged and back
  for (int direction = 0; direction < 2; direction++) begin
    longint unsigned sent_before;
    sent_before = tx_count[TARGET][0] + tx_count[TARGET][1];
    tx_backpressure_percent[TARGET] = 100;
    binding_burst(SOURCE, 12);
    wait_sent();
    wait_cycles(200);
    vlan_write(COMMIT_VID, '1, direction != 0 ? 8'h00 : port_mask_t'(1 << TARGET));
    rewrite_config.rewrite_en = direction[0];
    rewrite_config.rtag_ports = direction != 0 ? port_mask_t'(1 << TARGET) : '0;
    rtag_config.rtag_ports = rewrite_config.rtag_ports;
    stream_write(REWRITE, rewrite_config);
    stream_write(RTAG, rtag_config);
    u_apb.port_write(TARGET, REG_PORT_PRIO_MAP, direction != 0 ? 32'h00fac688 : 32'h00000000);
    commit();
    binding_burst(SOURCE, 12);
    wait_sent();
    wait_cycles(200);
    if (tx_count[TARGET][0] + tx_count[TARGET][1] != sent_before) begin
      tb_error("the stalled egress port sent frames");
    end
    tx_backpressure_percent[TARGET] = 0;
    wait_drain();
    model_check_outputs();
  end

  // first beats on both sides of the flip
  for (int repeat_index = 0; repeat_index < REPEATS; repeat_index++) begin
    logic [TIME_W-1:0] when;
    logic [APB_DW-1:0] count_before;
    int unsigned lead_ns;
    ct_tb_frame slow;

    vlan_write(COMMIT_VID, '1, port_mask_t'($urandom()));
    rewrite_config.rw_vid = vid_t'($urandom_range(4094, 1));
    rewrite_config.rewrite_en = !rewrite_config.rewrite_en;
    stream_write(REWRITE, rewrite_config);
    u_apb.read_ok(REG_COMMIT_COUNT, count_before);
    when = ptp_now + TIME_W'(COMMIT_LEAD_NS) + TIME_W'($urandom_range(3000, 1000));
    u_apb.write_ok(REG_COMMIT_TIME_LO, when[31:0]);
    u_apb.write_ok(REG_COMMIT_TIME_HI, when[63:32]);
    u_apb.write_ok(REG_COMMIT_CYCLE, '0);
    u_apb.write_ok(REG_COMMIT_CTRL, 32'h1);

    // A frame from a 100 Mb/s MAC starts just before the flip and lasts longer than a sync, so
    // the commit must not complete before its last beat. The 1G ports start long frames a
    // random time ahead, and the 10G ports send short frames back to back at line rate across the
    // flip.
    while (ptp_now + 3_000 < when) @(posedge clk);
    port_speed[SLOW_PORT] = SPEED_100M;
    slow = send(SLOW_PORT, commit_frame(SLOW_PORT, 1400));
    lead_ns = $urandom_range(2500, 200);
    while (ptp_now + 64'(lead_ns) < when) @(posedge clk);
    for (int port = 2; port < NUM_PORTS; port += 2) begin
      if (port != SLOW_PORT) void'(send(port, commit_frame(port, 1508)));
    end
    while (ptp_now + 600 < when) @(posedge clk);
    while (ptp_now < when + 600) begin
      for (int port = 0; port < 2; port++) begin
        if (rx_queue[port].size() < 2) begin
          void'(send(port, l2_frame(commit_host[port^1][$urandom_range(1)], commit_host[port][0],
                                    1'b1, COMMIT_VID, pcp_t'($urandom_range(7)),
                                    $urandom_range(TRAIN_BYTES + 12, TRAIN_BYTES), new_id())));
        end
      end
      @(posedge clk);
    end

    commit_wait_done(slow, count_before);
    port_speed[SLOW_PORT] = SPEED_1G;
    wait_drain();
    model_check_outputs();
  end
  drain_and_check();
endtask

// frames of every kind from one port to its partner
task automatic binding_burst(input int unsigned port, input int unsigned count);
  for (int i = 0; i < int'(count); i++) void'(send(port, commit_frame(port, $urandom_range(600, 60))));
endtask
