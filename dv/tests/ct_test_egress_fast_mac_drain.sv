// Every MAC holds tready low while the queues fill with frames of express and preemptable
// classes, and then takes a beat in every cycle on both streams. That is faster than line rate,
// and the design may leave gaps, but its assertions must hold and every frame must leave whole
// and in flow order with the counters the model predicts.
task automatic test_egress_fast_mac_drain();
  localparam vid_t VID = 1;
  localparam logic [NUM_TC-1:0] PREEMPTABLE = 8'h0f;
  localparam int unsigned FRAMES_PER_PORT = 24;
  localparam int unsigned SHORTEST = 60;
  localparam int unsigned LONGEST = 1_459;
  localparam int unsigned SHORT_LONGEST = 400;
  localparam int unsigned SETTLE_CYCLES = 2_000;
  mac_t host[NUM_PORTS];
  int unsigned cells;
  int unsigned sent;
  longint unsigned express;
  longint unsigned preempt;

  start_dut();
  for (int port = 0; port < NUM_PORTS; port++) begin
    host[port] = unicast_mac(32'h5e00 + port);
    fdb_static(host[port], VID, port_mask_t'(1) << port);
    u_apb.port_write(port, REG_PORT_PREEMPT, 32'(PREEMPTABLE));
  end
  vlan_write(VID, '1, '0);
  commit();

  // queues fill while every MAC is stalled
  for (int port = 0; port < NUM_PORTS; port++) tx_backpressure_percent[port] = 100;
  cells = 0;
  sent = 0;
  for (int i = 0; i < FRAMES_PER_PORT; i++) begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      int unsigned target;
      int unsigned length;
      target = (source + $urandom_range(NUM_PORTS - 1, 1)) % NUM_PORTS;
      length = ($urandom_range(2) == 0) ? $urandom_range(LONGEST, SHORTEST) :
          $urandom_range(SHORT_LONGEST, SHORTEST);
      void'(send(source, l2_frame(host[target], host[source], 1'b1, VID,
                                  pcp_t'($urandom_range(NUM_TC - 1)), length, new_id())));
      cells += (length + CELL_BYTES - 1) / CELL_BYTES;
      sent++;
    end
  end
  wait_sent();
  wait_cycles(SETTLE_CYCLES);
  $display("%0d frames of %0d cells queued behind stalled MACs, %0d cells free", sent, cells,
           NUM_CELLS - u_cells.live_cells());

  // every MAC takes a beat in every cycle
  for (int port = 0; port < NUM_PORTS; port++) begin
    tx_full_rate[port] = 1'b1;
    tx_backpressure_percent[port] = 0;
  end
  drain_and_check();

  express = 0;
  preempt = 0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    express += longint'(counters[port][CNT_TX_EXPRESS]);
    preempt += longint'(counters[port][CNT_TX_PREEMPT]);
  end
  $display("%0d express and %0d preemptable frames sent, %0d preemptions", express, preempt,
           preempt_count.sum());
  if (express + preempt != longint'(sent)) begin
    tb_error($sformatf("%0d frames sent of %0d received", express + preempt, sent));
  end
  if (express == 0 || preempt == 0) tb_error("one of the two streams carried no frame");
endtask
