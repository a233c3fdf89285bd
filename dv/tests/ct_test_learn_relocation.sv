// Random source addresses are learned under traffic until the forwarding database holds 85% of
// its slots, while frames keep going to the addresses learned so far. Every learn below that
// fill must succeed, so the model predicts one copy for each frame to a learned address and
// a flooded frame shows up as unexpected copies.
task automatic test_learn_relocation();
  localparam int unsigned LEARN_SPACING = 32;
  localparam int unsigned USABLE_DELAY = 6000;
  localparam int unsigned REPORT_EVERY = 512;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam mac_t BROADCAST = 48'hffff_ffff_ffff;
  int unsigned target;
  int unsigned learned;
  mac_t usable[NUM_PORTS][$];
  mac_t pending[NUM_PORTS][$];
  longint unsigned pending_at[NUM_PORTS][$];
  mac_t known[mac_t];
  longint unsigned next_token;
  int unsigned token_port;
  logic [CNT_W-1:0] fails;

  if (!$value$plusargs("learns=%d", target)) target = (FDB_ENTRIES * 85 + 99) / 100;
  start_dut();
  model.learn_capacity = target;

  // one address per port to start with
  for (int port = 0; port < NUM_PORTS; port++) begin
    mac_t first;
    first = learn_random_mac(known);
    void'(send(port, l2_frame(BROADCAST, first, 1'b0, '0, '0, 64, new_id())));
    usable[port].push_back(first);
  end
  learned = NUM_PORTS;
  wait_drain();

  // The 10G ports talk to each other and the 1G ports among themselves, each slightly under line
  // rate, so no egress is overloaded. New addresses come at most one per LEARN_SPACING cycles, far
  // below what the learn queue of 8 holds. The ports take the new addresses in turn.
  for (int port = 0; port < NUM_PORTS; port++) rx_gap_percent[port] = 10;
  next_token = cycle;
  token_port = 0;
  while (learned < target && error_count < ERROR_LIMIT) begin
    @(posedge clk);
    for (int port = 0; port < NUM_PORTS; port++) begin
      while (pending[port].size() != 0 && pending_at[port][0] <= cycle) begin
        usable[port].push_back(pending[port].pop_front());
        void'(pending_at[port].pop_front());
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      int unsigned other;
      mac_t sa;
      mac_t da;
      if (rx_queue[port].size() >= 2) continue;
      if (port < 2) other = port ^ 1;
      else other = 2 + (port - 2 + $urandom_range(5, 1)) % 6;
      da = usable[other][$urandom_range(usable[other].size() - 1)];
      if (cycle >= next_token && learned < target && port == token_port) begin
        sa = learn_random_mac(known);
        pending[port].push_back(sa);
        pending_at[port].push_back(cycle + 64'(USABLE_DELAY));
        next_token = cycle + 64'(LEARN_SPACING);
        token_port = (token_port + 1) % NUM_PORTS;
        learned++;
        if (learned % REPORT_EVERY == 0) begin
          learn_fail_total(fails);
          $display("learned %0d addresses, LEARN_FAIL %0d", learned, fails);
        end
      end else begin
        sa = usable[port][$urandom_range(usable[port].size() - 1)];
      end
      void'(send(port, l2_frame(da, sa, 1'b0, '0, '0, $urandom_range(128, 60), new_id())));
    end
  end
  learn_fail_total(fails);
  $display("learned %0d of %0d addresses, LEARN_FAIL %0d", learned, target, fails);

  // a sample of every port's addresses is reached once more after the last learn
  for (int port = 0; port < NUM_PORTS; port++) begin
    while (pending[port].size() != 0) usable[port].push_back(pending[port].pop_front());
  end
  wait_cycles(USABLE_DELAY);
  if (error_count < ERROR_LIMIT) learn_reach_all(usable);
  drain_and_check();
endtask

function automatic mac_t learn_random_mac(ref mac_t known[mac_t]);
  mac_t mac;
  do begin
    mac = {$urandom(), 16'($urandom())};
    mac[40] = 1'b0;
    mac[41] = 1'b1;
  end while (known.exists(mac));
  known[mac] = mac_t'(1);
  return mac;
endfunction

task automatic learn_reach_all(input mac_t usable[NUM_PORTS][$]);
  localparam int unsigned SAMPLE = 64;
  for (int port = 0; port < NUM_PORTS; port++) begin
    int unsigned source;
    int unsigned step;
    source = (port < 2) ? port ^ 1 : 2 + (port - 1) % 6;
    step = usable[port].size() / SAMPLE + 1;
    for (int i = 0; i < usable[port].size(); i += step) begin
      while (rx_queue[source].size() >= 4) @(posedge clk);
      void'(send(source, l2_frame(usable[port][i], usable[source][0], 1'b0, '0, '0, 60, new_id())));
    end
  end
endtask

// each read is also checked against the model, which allows no failure below the target fill
task automatic learn_fail_total(output logic [CNT_W-1:0] total);
  logic [CNT_W-1:0] value;
  total = '0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    u_apb.read_counter(port, CNT_LEARN_FAIL, value);
    total += value;
  end
endtask
