import "DPI-C" function longint ct_tb_wall_us();

int unsigned next_id = 1;
longint unsigned sent_last_cycle[int unsigned];
int unsigned rx_frames_seen[NUM_PORTS];
longint unsigned rx_bytes_seen[NUM_PORTS];
int unsigned rx_aborted_seen[NUM_PORTS];
bit check_trailer = 1'b1;
longint unsigned worst_latency;
int latency_port = -1;
logic [CNT_W-1:0] counters[NUM_PORTS][NUM_PORT_CNT];
// every front end holds the first cell of its next frame
localparam int unsigned IDLE_FREE_CELLS = NUM_CELLS - NUM_PORTS;

// ingress records go to the model in the order their last beat arrived
always @(posedge clk) begin
  for (int port = 0; port < NUM_PORTS; port++) begin
    while (rx_done[port].size() != 0) begin
      ct_tb_frame frame;
      frame = rx_done[port].pop_front();
      if (frame.accepted_bytes != 0 && (frame.aborted || !frame.lost)) begin
        rx_frames_seen[port]++;
        rx_bytes_seen[port] += longint'(frame.accepted_bytes);
        if (frame.aborted) rx_aborted_seen[port]++;
      end
      if (frame.id != 0 && frame.id != '1) sent_last_cycle[frame.id] = frame.last_cycle;
      model_rx(frame);
    end
  end
end

// egress records: trailer check, latency, then the model
always @(posedge clk) begin
  for (int port = 0; port < NUM_PORTS; port++) begin
    while (tx_seen[port].size() != 0) begin
      ct_tb_frame frame;
      frame = tx_seen[port].pop_front();
      if (check_trailer) begin
        if (!sent_last_cycle.exists(frame.id)) begin
          tb_error($sformatf(
                   "tx port %0d: frame without a known trailer (%0d bytes) %s",
                   port,
                   frame.data.size(),
                   bytes_to_string(
                       frame.data
                   )
                   ));
        end else if ((latency_port < 0 || latency_port == port) &&
                     sent_last_cycle[frame.id] < frame.first_cycle &&
                     frame.first_cycle - sent_last_cycle[frame.id] > worst_latency) begin
          worst_latency = frame.first_cycle - sent_last_cycle[frame.id];
        end
      end
      model_tx(frame);
    end
  end
end

task automatic finish_test();
  if (error_count == 0) begin
    $display("PASS %s", test_name);
    $finish;
  end else begin
    $display("FAIL %s: %s", test_name, first_error);
    $fatal(1, "%0d errors", error_count);
  end
endtask

class ct_tb_env;

  // reset and start

  task automatic clear_records(input bit keep_traffic = 1'b0);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!keep_traffic) rx_queue[port].delete();
      rx_done[port].delete();
      tx_seen[port].delete();
      tx_count[port][0] = 0;
      tx_count[port][1] = 0;
      tx_byte_count[port] = 0;
      rx_frames_seen[port] = 0;
      rx_bytes_seen[port] = 0;
      rx_aborted_seen[port] = 0;
    end
    model_reset();
  endtask

  // asserted between edges, released on an edge
  task automatic reset_dut(input int unsigned cycles = RESET_CYCLES, input bit keep_traffic = 1'b0);
    @(posedge clk);
    #(CLOCK_HIGH / 2) rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    clear_records(keep_traffic);
    rst_n <= 1'b1;
  endtask

  task automatic wait_ready();
    longint unsigned start;
    start = cycle;
    while (!ready) begin
      @(posedge clk);
      if (cycle - start > longint'(READY_TIMEOUT)) begin
        tb_error("ready_o never rose after reset");
        finish_test();
      end
    end
  endtask

  // The switch throws away everything up to the first tlast after ready rises, so every port
  // sends one short frame that is expected to be counted as aborted.
  task automatic flush_ports();
    for (int port = 0; port < NUM_PORTS; port++) begin
      void'(send(port,
                 l2_frame('1, unicast_mac(32'hff00 + port), 1'b0, '0, '0, FLUSH_FRAME_BYTES, 0)));
    end
    wait_sent();
  endtask

  task automatic start_dut();
    reset_dut();
    wait_ready();
    flush_ports();
  endtask

  // traffic

  function automatic ct_tb_frame send(int unsigned port, bytes_t data, bit error = 1'b0);
    ct_tb_frame frame;
    frame = new(port);
    frame.data = data;
    frame.error = error;
    frame.id = int'(frame_id(data));
    rx_queue[port].push_back(frame);
    return frame;
  endfunction

  function automatic int unsigned new_id();
    return next_id++;
  endfunction

  function automatic bit traffic_pending();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (rx_queue[port].size() != 0 || rx_busy[port] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic wait_sent();
    while (traffic_pending()) @(posedge clk);
    @(posedge clk);
  endtask

  // waits until every frame was sent and the outputs have been quiet for a while
  task automatic wait_drain(input int unsigned quiet = QUIET_CYCLES);
    wait_sent();
    // the scoreboard is asked only once the outputs have gone quiet, because it counts every
    // outstanding copy
    while (cycle - last_activity < longint'(quiet) &&
           !(cycle - last_activity > 64 && model_outstanding() == 0)) begin
      @(posedge clk);
    end
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // counters

  task automatic read_counters();
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int i = 0; i < NUM_PORT_CNT; i++) begin
        u_apb.read_counter(port, port_cnt_e'(i), counters[port][i]);
      end
    end
  endtask

  function automatic longint unsigned frame_drops(int unsigned port);
    longint unsigned sum;
    sum = 0;
    for (int i = int'(CNT_DROP_ABORTED); i <= int'(CNT_DROP_SEQ_DISCARD); i++) begin
      sum += longint'(counters[port][i]);
    end
    return sum;
  endfunction

  // invariants that hold once traffic has drained, plus what the bench saw at the ports
  task automatic check_counters();
    read_counters();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (longint'(counters[port][CNT_RX_FRAMES]) !=
          longint'(counters[port][CNT_RX_PASSED]) + frame_drops(
              port
          )) begin
        tb_error($sformatf(
                 "port %0d: RX_FRAMES %0d != RX_PASSED %0d + drops %0d",
                 port,
                 counters[port][CNT_RX_FRAMES],
                 counters[port][CNT_RX_PASSED],
                 frame_drops(
                     port
                 )
                 ));
      end
      // copies discarded after their admission stay in TX_ENQUEUED
      if (longint'(counters[port][CNT_TX_ENQUEUED]) - longint'(counters[port][CNT_TX_EXPRESS]) -
          longint'(counters[port][CNT_TX_PREEMPT]) < scoreboard.discard_lo[port] ||
          longint'(counters[port][CNT_TX_ENQUEUED]) - longint'(counters[port][CNT_TX_EXPRESS]) -
          longint'(counters[port][CNT_TX_PREEMPT]) > scoreboard.discard_hi[port]) begin
        tb_error($sformatf(
                 "port %0d: TX_ENQUEUED %0d != TX_EXPRESS %0d + TX_PREEMPT %0d + %0d..%0d dropped",
                 port,
                 counters[port][CNT_TX_ENQUEUED],
                 counters[port][CNT_TX_EXPRESS],
                 counters[port][CNT_TX_PREEMPT],
                 scoreboard.discard_lo[port],
                 scoreboard.discard_hi[port]
                 ));
      end
      check_equal($sformatf("port %0d RX_FRAMES", port), counters[port][CNT_RX_FRAMES],
                  CNT_W'(rx_frames_seen[port]));
      check_equal($sformatf("port %0d DROP_ABORTED", port), counters[port][CNT_DROP_ABORTED],
                  CNT_W'(rx_aborted_seen[port]));
      check_equal($sformatf("port %0d TX_EXPRESS", port), counters[port][CNT_TX_EXPRESS],
                  CNT_W'(tx_count[port][0]));
      check_equal($sformatf("port %0d TX_PREEMPT", port), counters[port][CNT_TX_PREEMPT],
                  CNT_W'(tx_count[port][1]));
      check_equal($sformatf("port %0d TX_BYTES", port), counters[port][CNT_TX_BYTES],
                  CNT_W'(tx_byte_count[port]));
    end
    model_check_counters();
  endtask

  function automatic void check_equal(string what, logic [CNT_W-1:0] seen,
                                      logic [CNT_W-1:0] expected);
    if (seen !== expected) begin
      tb_error($sformatf("%s: read %0d, expected %0d", what, seen, expected));
    end
  endfunction

  task automatic check_cells();
    logic [APB_DW-1:0] value;
    u_apb.read_ok(REG_FREE_CELLS, value);
    if (value != IDLE_FREE_CELLS) begin
      tb_error($sformatf("FREE_CELLS reads %0d at idle, expected %0d", value, IDLE_FREE_CELLS));
    end
    if (u_cells.live_cells() != 0) begin
      tb_error($sformatf("%0d cells written and never freed", u_cells.live_cells()));
    end
  endtask

  // the usual end of a traffic test
  task automatic drain_and_check();
    wait_drain();
    model_check_outputs();
    check_counters();
    check_cells();
  endtask

  // simulation speed, printed early so long runs can be budgeted
  task automatic report_speed(input int unsigned cycles = 20_000);
    longint start_us;
    longint unsigned start_cycle;
    start_us = ct_tb_wall_us();
    start_cycle = cycle;
    repeat (cycles) @(posedge clk);
    $display("speed: %0d cycles per second",
             (cycle - start_cycle) * 1_000_000 / longint'(ct_tb_wall_us() - start_us + 1));
  endtask

  // configuration helpers

  task automatic table_expect(input tbl_id_e tbl, input tbl_op_e op, input bit view,
                              input int unsigned index, input tbl_data_t data,
                              input tbl_status_e expected, output logic [TBL_INDEX_W-1:0] slot,
                              output tbl_data_t response);
    tbl_status_e status;
    u_apb.table_op(tbl, op, view, TBL_INDEX_W'(index), data, status, slot, response);
    if (status != expected) begin
      tb_error($sformatf(
               "table %s op %s index %0d: status %s, expected %s",
               tbl.name(),
               op.name(),
               index,
               status.name(),
               expected.name()
               ));
    end
  endtask

  task automatic fdb_lookup(input mac_t mac, input vid_t vid, input bit view,
                            output tbl_status_e status, output int unsigned slot,
                            output fdb_entry_t entry);
    logic [TBL_INDEX_W-1:0] index;
    tbl_data_t response;
    entry = '0;
    entry.mac = mac;
    entry.vid = vid;
    u_apb.table_op(TBL_FDB, TOP_LOOKUP, view, '0, tbl_data_t'(entry), status, index, response);
    entry = fdb_entry_t'(response[$bits(fdb_entry_t)-1:0]);
    slot  = int'(index);
  endtask

  task automatic vlan_write(input vid_t vid, input port_mask_t member, input port_mask_t untagged);
    vlan_entry_t entry;
    logic [TBL_INDEX_W-1:0] slot;
    tbl_data_t response;
    entry.member   = member;
    entry.untagged = untagged;
    table_expect(TBL_VLAN, TOP_WRITE, 1'b0, 32'(vid), tbl_data_t'(entry), TST_OK, slot, response);
  endtask

  task automatic stream_write(input stream_t handle, input stream_cfg_t config_entry);
    logic [TBL_INDEX_W-1:0] slot;
    tbl_data_t response;
    table_expect(TBL_STREAM, TOP_WRITE, 1'b0, 32'(handle), tbl_data_t'(config_entry), TST_OK, slot,
                 response);
  endtask

  function automatic sid_key_t dest_key(mac_t da, vid_t vid);
    sid_key_t key;
    key = '0;
    key.method = SID_METHOD_DEST;
    key.mac = da;
    key.vid = vid;
    return key;
  endfunction

  function automatic sid_key_t source_key(mac_t sa, vid_t vid);
    sid_key_t key;
    key = '0;
    key.method = SID_METHOD_SOURCE;
    key.mac = sa;
    key.vid = vid;
    return key;
  endfunction

  task automatic sid_insert(input sid_key_t key, input stream_t handle, output tbl_status_e status,
                            output logic [TBL_INDEX_W-1:0] slot);
    sid_entry_t entry;
    tbl_data_t  response;
    entry.key = key;
    entry.stream = handle;
    u_apb.table_op(TBL_SID, TOP_INSERT, 1'b0, '0, tbl_data_t'(entry), status, slot, response);
  endtask

  task automatic fdb_static(input mac_t mac, input vid_t vid, input port_mask_t ports);
    fdb_entry_t entry;
    logic [TBL_INDEX_W-1:0] slot;
    tbl_data_t response;
    entry.is_static = 1'b1;
    entry.ports = ports;
    entry.vid = vid;
    entry.mac = mac;
    table_expect(TBL_FDB, TOP_INSERT, 1'b0, 0, tbl_data_t'(entry), TST_OK, slot, response);
  endtask

  function automatic logic [APB_DW-1:0] port_vlan_value(vid_t pvid, pcp_t default_pcp, bit filter,
                                                        bit learn);
    logic [APB_DW-1:0] value;
    value = '0;
    value[VID_W-1:0] = pvid;
    value[14:12] = default_pcp;
    value[16] = filter;
    value[17] = learn;
    return value;
  endfunction

  // arms a commit a little past the lead and waits until it has flipped and synced
  task automatic commit(input int unsigned margin_ns = 2_000);
    localparam int unsigned ARM_SETTLE_CYCLES = 128;
    localparam int unsigned COMMIT_TIMEOUT = 100_000;
    logic [TIME_W-1:0] when;
    logic [APB_DW-1:0] status;
    logic [APB_DW-1:0] count_before;
    logic [APB_DW-1:0] count;
    longint unsigned start;
    u_apb.read_ok(REG_COMMIT_COUNT, count_before);
    when = ptp_now + TIME_W'(COMMIT_LEAD_NS) + TIME_W'(margin_ns);
    u_apb.write_ok(REG_COMMIT_TIME_LO, when[31:0]);
    u_apb.write_ok(REG_COMMIT_TIME_HI, when[63:32]);
    u_apb.write_ok(REG_COMMIT_CYCLE, '0);
    u_apb.write_ok(REG_COMMIT_CTRL, 32'h1);
    wait_cycles(ARM_SETTLE_CYCLES);
    start = cycle;
    forever begin
      u_apb.read_ok(REG_COMMIT_STATUS, status);
      u_apb.read_ok(REG_COMMIT_COUNT, count);
      if (status[1:0] == 2'b00 && count == count_before + 1) break;
      if (cycle - start > longint'(COMMIT_TIMEOUT)) begin
        tb_error($sformatf("commit never completed, COMMIT_STATUS %08x", status));
        break;
      end
      wait_cycles(64);
    end
  endtask

endclass
