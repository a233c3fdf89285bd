// random traffic between learned hosts with random gaps and egress backpressure
task automatic test_random_backpressure();
  localparam int unsigned HOSTS_PER_PORT = 4;
  localparam mac_t BROADCAST = 48'hffff_ffff_ffff;
  int unsigned frames;
  mac_t hosts[NUM_PORTS][HOSTS_PER_PORT];

  if (!$value$plusargs("frames=%d", frames)) frames = 150;
  start_dut();
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int h = 0; h < HOSTS_PER_PORT; h++) begin
      hosts[port][h] = unicast_mac(32'h1000 + 16 * port + h);
      void'(send(port, l2_frame(BROADCAST, hosts[port][h], 1'b0, '0, '0, 64, new_id())));
    end
  end
  wait_drain();

  // congestion is allowed, so refused copies are checked through the counters
  model.may_drop_ports = '1;
  for (int port = 0; port < NUM_PORTS; port++) begin
    rx_gap_percent[port] = (port < 2) ? $urandom_range(70, 40) : $urandom_range(30);
    tx_backpressure_percent[port] = $urandom_range(60);
  end
  for (int i = 0; i < frames * NUM_PORTS; i++) begin
    int unsigned source;
    int unsigned target;
    int unsigned kind;
    int unsigned length;
    mac_t da;
    source = $urandom_range(NUM_PORTS - 1);
    target = (source + $urandom_range(NUM_PORTS - 1, 1)) % NUM_PORTS;
    kind = $urandom_range(99);
    da = (kind < 5) ? BROADCAST : (kind < 10) ? unicast_mac(32'h9000 + kind) :
        hosts[target][$urandom_range(HOSTS_PER_PORT-1)];
    length = ($urandom_range(3) == 0) ? $urandom_range(1514, 60) : $urandom_range(200, 60);
    void'(send(
        source,
        l2_frame(
            da,
            hosts[source][$urandom_range(
                HOSTS_PER_PORT-1
            )],
            1'($urandom_range(
                1
            )),
            1,
            pcp_t'($urandom_range(
                7
            )),
            length,
            new_id()
        ),
        $urandom_range(
            99) == 0
    ));
  end
  drain_and_check();
endtask
