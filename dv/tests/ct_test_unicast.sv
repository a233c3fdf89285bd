// learn two hosts, then forward between them without flooding
task automatic test_unicast();
  mac_t host_a;
  mac_t host_b;
  localparam int unsigned PORT_A = 0;
  localparam int unsigned PORT_B = 3;
  localparam int unsigned FRAMES = 20;
  longint unsigned seen_before[NUM_PORTS];

  host_a = unicast_mac(32'h0a);
  host_b = unicast_mac(32'h0b);
  start_dut();

  // unknown destination floods, and teaches the switch where host_a is
  void'(send(PORT_A, l2_frame(host_b, host_a, 1'b0, '0, '0, 64, new_id())));
  wait_drain();
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (tx_count[port][0] != ((port == PORT_A) ? 0 : 1)) begin
      tb_error($sformatf("flood: port %0d sent %0d frames", port, tx_count[port][0]));
    end
    seen_before[port] = tx_count[port][0];
  end

  // host_b answers: unicast to host_a only
  void'(send(PORT_B, l2_frame(host_a, host_b, 1'b0, '0, '0, 100, new_id())));
  wait_drain();
  for (int i = 0; i < FRAMES; i++) begin
    void'(send(PORT_A, l2_frame(host_b, host_a, 1'b0, '0, '0, 60 + i * 37, new_id())));
    void'(send(PORT_B, l2_frame(host_a, host_b, 1'b0, '0, '0, 1514 - i * 41, new_id())));
  end
  drain_and_check();
  for (int port = 0; port < NUM_PORTS; port++) begin
    longint unsigned expected;
    expected = seen_before[port];
    if (port == PORT_A) expected += 64'(FRAMES) + 1;
    if (port == PORT_B) expected += 64'(FRAMES);
    if (tx_count[port][0] != expected) begin
      tb_error($sformatf(
               "unicast: port %0d sent %0d frames, expected %0d", port, tx_count[port][0], expected
               ));
    end
  end
endtask
