// one destination of a broadcast stream is full: its copies are refused, the others all arrive
task automatic test_multicast_one_full();
  localparam int unsigned FULL_PORT = 5;
  localparam int unsigned SOURCE_PORT = 0;
  localparam int unsigned QUEUE_CELLS = 8;
  localparam int unsigned FRAMES = 40;
  localparam int unsigned FRAME_BYTES = 256;
  localparam mac_t BROADCAST = 48'hffff_ffff_ffff;
  longint unsigned sent_before[NUM_PORTS];

  start_dut();
  u_apb.port_write(FULL_PORT, REG_PORT_QUEUE_LIMIT, QUEUE_CELLS);
  commit();
  model.may_drop_ports = port_mask_t'(1 << FULL_PORT);
  for (int port = 0; port < NUM_PORTS; port++) sent_before[port] = tx_count[port][0];

  tx_backpressure_percent[FULL_PORT] = 100;
  for (int i = 0; i < FRAMES; i++) begin
    void'(send(SOURCE_PORT,
               l2_frame(BROADCAST, unicast_mac(32'h500), 1'b0, '0, '0, FRAME_BYTES, new_id())));
  end
  wait_sent();
  wait_others(sent_before, FRAMES, port_mask_t'((1 << SOURCE_PORT) | (1 << FULL_PORT)));

  // the stalled port must not hold back the others
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (port == SOURCE_PORT || port == FULL_PORT) continue;
    if (tx_count[port][0] - sent_before[port] != 64'(FRAMES)) begin
      tb_error($sformatf(
               "port %0d sent %0d of %0d copies while port %0d was full",
               port,
               tx_count[port][0] - sent_before[port],
               FRAMES,
               FULL_PORT
               ));
    end
  end
  tx_backpressure_percent[FULL_PORT] = 0;
  drain_and_check();
  if (counters[FULL_PORT][CNT_TX_ENQUEUED] + counters[FULL_PORT][CNT_DROP_QUEUE_FULL] != FRAMES)
  begin
    tb_error($sformatf(
             "port %0d: TX_ENQUEUED %0d + DROP_QUEUE_FULL %0d != %0d",
             FULL_PORT,
             counters[FULL_PORT][CNT_TX_ENQUEUED],
             counters[FULL_PORT][CNT_DROP_QUEUE_FULL],
             FRAMES
             ));
  end
  if (counters[FULL_PORT][CNT_DROP_QUEUE_FULL] < FRAMES - 2 * QUEUE_CELLS) begin
    tb_error($sformatf(
             "port %0d refused only %0d copies", FULL_PORT, counters[FULL_PORT][CNT_DROP_QUEUE_FULL]
             ));
  end
endtask

task automatic wait_others(input longint unsigned sent_before[NUM_PORTS], input int unsigned frames,
                           input port_mask_t skip);
  localparam int unsigned TIMEOUT = 100_000;
  longint unsigned start;
  bit done;
  start = cycle;
  do begin
    @(posedge clk);
    done = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!skip[port] && tx_count[port][0] - sent_before[port] < longint'(frames)) done = 1'b0;
    end
  end while (!done && cycle - start < 64'(TIMEOUT));
endtask
