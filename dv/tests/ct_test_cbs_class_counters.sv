// Random frames of every class to every port, with a random maximum SDU on some classes, so
// that each port counts copies sent and discarded in several classes. The per-class counters
// must match the model and add up to the port counters.
task automatic test_cbs_class_counters();
  localparam int unsigned FRAMES = 16;
  int unsigned limit[NUM_PORTS][NUM_TC];
  int unsigned sent[NUM_PORTS][NUM_TC];
  int unsigned expected_drops[NUM_PORTS][NUM_TC];
  logic [APB_DW-1:0] value;

  sched_start();
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int tc = 0; tc < NUM_TC; tc++) begin
      limit[port][tc] = ($urandom_range(2) == 0) ? $urandom_range(1400, 64) : 0;
      sent[port][tc] = 0;
      expected_drops[port][tc] = 0;
      if (limit[port][tc] != 0) begin
        u_apb.port_write(port, REG_PORT_MAX_SDU + 16'(4 * tc), 32'(limit[port][tc]));
      end
    end
  end
  sched_commit_at(block_now + 20_000);
  wait_until_ns(sched_effective_ns + 1_000);

  for (int i = 0; i < FRAMES; i++) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      int unsigned target;
      int unsigned tc;
      int unsigned bytes;
      target = (port + 1 + $urandom_range(NUM_PORTS - 2)) % NUM_PORTS;
      tc = $urandom_range(NUM_TC - 1);
      bytes = $urandom_range(1500, 60);
      if (limit[target][tc] != 0 && bytes > limit[target][tc]) expected_drops[target][tc]++;
      else sent[target][tc]++;
      void'(sched_send(port, target, tc, bytes + VLAN_TAG_BYTES));
    end
  end
  sched_drain(1_000_000);
  sched_check_class_counters();

  // the same counts from the test's own reckoning
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int tc = 0; tc < NUM_TC; tc++) begin
      u_apb.read_ok(REG_CLASS_CNT_BASE + 16'(port) * REG_CLASS_CNT_STRIDE + 16'(4 * tc), value);
      if (value != sent[port][tc] || sched_by_class[port][tc].size() != sent[port][tc]) begin
        tb_error($sformatf("port %0d class %0d: TX_CLASS %0d, %0d seen, %0d expected", port, tc,
                           value, sched_by_class[port][tc].size(), sent[port][tc]));
      end
      u_apb.read_ok(REG_CLASS_CNT_BASE + 16'(port) * REG_CLASS_CNT_STRIDE + 16'(4 * (NUM_TC + tc)),
                    value);
      if (value != expected_drops[port][tc]) begin
        tb_error($sformatf("port %0d class %0d: DROP_CLASS %0d, expected %0d", port, tc, value,
                           expected_drops[port][tc]));
      end
    end
  end
  sched_report();
endtask
