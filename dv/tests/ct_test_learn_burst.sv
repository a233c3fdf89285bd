// every port teaches four addresses back to back, all ports at once, then each is reached alone
task automatic test_learn_burst();
  localparam int unsigned HOSTS_PER_PORT = 4;
  localparam int unsigned SOURCE = 0;
  localparam mac_t BROADCAST = 48'hffff_ffff_ffff;
  mac_t hosts[NUM_PORTS][HOSTS_PER_PORT];
  longint unsigned sent_before[NUM_PORTS];

  start_dut();
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int h = 0; h < HOSTS_PER_PORT; h++) begin
      hosts[port][h] = unicast_mac(32'h1000 + 16 * port + h);
      void'(send(port, l2_frame(BROADCAST, hosts[port][h], 1'b0, '0, '0, 64, new_id())));
    end
  end
  wait_drain();
  for (int port = 0; port < NUM_PORTS; port++) begin
    sent_before[port] = tx_count[port][0];
    for (int h = 0; h < HOSTS_PER_PORT; h++) fdb_expect(hosts[port][h], 1, port);
  end

  for (int port = 1; port < NUM_PORTS; port++) begin
    for (int h = 0; h < HOSTS_PER_PORT; h++) begin
      void'(send(SOURCE, l2_frame(hosts[port][h], hosts[SOURCE][0], 1'b0, '0, '0, 80, new_id())));
      wait_drain();
      for (int other = 1; other < NUM_PORTS; other++) begin
        if (tx_count[other][0] - sent_before[other] != ((other == port) ? 1 : 0)) begin
          tb_error($sformatf("frame to host %0d of port %0d left on port %0d", h, port, other));
        end
        sent_before[other] = tx_count[other][0];
      end
    end
  end
  drain_and_check();
endtask

// the learned entry of an address, read back through the table engine
task automatic fdb_expect(input mac_t mac, input vid_t vid, input int unsigned port);
  fdb_entry_t  entry;
  tbl_status_e status;
  int unsigned slot;
  fdb_lookup(mac, vid, 1'b1, status, slot, entry);
  if (status != TST_OK || entry.ports != port_mask_t'(1 << port) || entry.is_static) begin
    tb_error($sformatf(
             "fdb %012x: status %s, ports %02x, expected learned on port %0d",
             mac,
             status.name(),
             entry.ports,
             port
             ));
  end
endtask
