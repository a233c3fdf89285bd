// last byte in to first byte out on an idle 10G express path while the other ports finish
// frames in the same cycles
task automatic test_dr6_latency_aligned();
  localparam int unsigned SOURCE = 0;
  localparam int unsigned TARGET = 1;
  localparam int unsigned ROUNDS = 60;
  localparam int unsigned ROUND_CYCLES = 400;
  localparam int unsigned LIMIT = 40;
  localparam int unsigned FRAME_BYTES = 64;
  localparam mac_t BROADCAST = 48'hffff_ffff_ffff;
  mac_t hosts[NUM_PORTS];

  start_dut();
  for (int port = 0; port < NUM_PORTS; port++) begin
    hosts[port] = unicast_mac(32'ha00 + port);
    void'(send(port, l2_frame(BROADCAST, hosts[port], 1'b0, '0, '0, 64, new_id())));
    wait_drain();
  end

  // every port starts a frame of one length in the same cycle, so every tlast lines up
  for (int port = 0; port < NUM_PORTS; port++) rx_full_rate[port] = 1'b1;
  latency_port  = TARGET;
  worst_latency = 0;
  for (int round = 0; round < ROUNDS; round++) begin
    while (cycle % 64'(ROUND_CYCLES) != 0) @(posedge clk);
    // IPv4 and UDP fill the frame, so the IP key is complete only in the last beat
    void'(send(
        SOURCE,
        udp4_frame(
            hosts[TARGET],
            hosts[SOURCE],
            1'b0,
            '0,
            '0,
            32'h0a00_0001,
            32'h0a00_0002,
            6'd0,
            16'(round),
            16'd319,
            FRAME_BYTES,
            new_id())
    ));
    for (int port = 1; port < NUM_PORTS; port++) begin
      int unsigned target;
      target = 2 + (port + round) % (NUM_PORTS - 2);
      if (target == port) target = 2 + (target - 1) % (NUM_PORTS - 2);
      void'(send(
          port,
          udp4_frame(
              hosts[target],
              hosts[port],
              1'b0,
              '0,
              '0,
              32'h0a00_0003,
              32'h0a00_0004,
              6'd0,
              16'(round),
              16'd320,
              FRAME_BYTES,
              new_id())
      ));
    end
    @(posedge clk);
  end
  drain_and_check();
  $display("worst latency on port %0d: %0d cycles (limit %0d)", TARGET, worst_latency, LIMIT);
  if (worst_latency > 64'(LIMIT)) begin
    tb_error($sformatf("latency %0d cycles exceeds %0d", worst_latency, LIMIT));
  end
  if (worst_latency == 0) tb_error("no latency was measured");
endtask
