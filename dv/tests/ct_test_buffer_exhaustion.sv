// fill the shared buffer with every egress stalled, then recover every cell
task automatic test_buffer_exhaustion();
  localparam int unsigned LIMIT = NUM_CELLS - 1;
  localparam int unsigned FRAME_BYTES = 1514;
  localparam int unsigned FRAMES_PER_SOURCE = 110;
  localparam mac_t BROADCAST = 48'hffff_ffff_ffff;
  mac_t hosts[NUM_PORTS];
  logic [APB_DW-1:0] value;
  longint unsigned no_buffer;

  start_dut();
  for (int port = 0; port < NUM_PORTS; port++) begin
    hosts[port] = unicast_mac(32'h600 + port);
    u_apb.port_write(port, REG_PORT_QUEUE_LIMIT, LIMIT);
    u_apb.port_write(port, REG_PORT_LIMIT, LIMIT);
  end
  commit();
  for (int port = 0; port < NUM_PORTS; port++) begin
    void'(send(port, l2_frame(BROADCAST, hosts[port], 1'b0, '0, '0, 64, new_id())));
  end
  wait_drain();

  model_allow_no_buffer();
  for (int port = 0; port < NUM_PORTS; port++) tx_backpressure_percent[port] = 100;
  for (int i = 0; i < FRAMES_PER_SOURCE; i++) begin
    for (int source = 0; source < 2; source++) begin
      int unsigned target;
      target = 2 + (i + source) % (NUM_PORTS - 2);
      void'(send(
          source, l2_frame(hosts[target], hosts[source], 1'b0, '0, '0, FRAME_BYTES, new_id())
      ));
    end
  end
  wait_sent();
  wait_cycles(200);
  u_apb.read_ok(REG_FREE_CELLS, value);
  if (value >= FRAME_BYTES / CELL_BYTES + 1) begin
    tb_error($sformatf("FREE_CELLS %0d with the buffer full", value));
  end

  for (int port = 0; port < NUM_PORTS; port++) tx_backpressure_percent[port] = 0;
  drain_and_check();
  no_buffer = 64'(counters[0][CNT_DROP_NO_BUFFER]) + 64'(counters[1][CNT_DROP_NO_BUFFER]);
  if (no_buffer == 0) tb_error("no frame was dropped for lack of buffer");
  $display("frames dropped for lack of buffer: %0d", no_buffer);
endtask
