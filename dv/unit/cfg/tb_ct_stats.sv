module tb_ct_stats;
  import ct_pkg::*;

  localparam int unsigned CNT_IDX_W = $clog2(NUM_PORT_CNT);
  localparam int unsigned BURSTS = 40;

  // counter word offsets as specified
  localparam int unsigned RX_FRAMES = 0;
  localparam int unsigned RX_BYTES = 1;
  localparam int unsigned RX_PASSED = 2;
  localparam int unsigned TX_ENQUEUED = 13;
  localparam int unsigned TX_EXPRESS = 16;
  localparam int unsigned TX_PREEMPT = 17;
  localparam int unsigned TX_BYTES = 18;
  localparam int unsigned LEARN_FAIL = 19;
  localparam int unsigned RX_BYTES_HI = 20;
  localparam int unsigned TX_BYTES_HI = 21;
  localparam int unsigned EVENT_STREAMS = 6;

  function automatic int unsigned reason_counter(input drop_reason_e reason);
    case (reason)
      DROP_ABORTED: return 3;
      DROP_MAC_ERROR: return 4;
      DROP_LENGTH: return 5;
      DROP_NO_BUFFER: return 6;
      DROP_VLAN_FILTER: return 7;
      DROP_NO_DEST: return 8;
      DROP_SDU: return 9;
      DROP_GATE_CLOSED: return 10;
      DROP_METER_RED: return 11;
      DROP_SEQ_DISCARD: return 12;
      DROP_QUEUE_FULL: return 14;
      DROP_OVERRUN: return 15;
      default: return 0;
    endcase
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  logic [NUM_PORTS-1:0] rx_frame = '0;
  len_t [NUM_PORTS-1:0] rx_bytes = '0;
  logic [NUM_PORTS-1:0] rx_drop_valid = '0;
  drop_reason_e [NUM_PORTS-1:0] rx_drop_reason = '{default: DROP_ABORTED};
  logic dec_drop_valid = 1'b0;
  drop_ev_t dec_drop = '{port: '0, reason: DROP_NO_DEST};
  logic dec_pass_valid = 1'b0;
  port_t dec_pass_port = '0;
  logic [NUM_PORTS-1:0] enq_ev = '0;
  logic [NUM_PORTS-1:0] qdrop_valid = '0;
  drop_reason_e [NUM_PORTS-1:0] qdrop_reason = '{default: DROP_QUEUE_FULL};
  logic [NUM_PORTS-1:0] tx_express = '0;
  logic [NUM_PORTS-1:0] tx_preempt = '0;
  len_t [NUM_PORTS-1:0][1:0] tx_bytes = '0;
  tc_t [NUM_PORTS-1:0][1:0] tx_class = '0;
  tc_t [NUM_PORTS-1:0] qdrop_tc = '0;
  logic [NUM_PORTS-1:0] learn_fail = '0;
  logic rd_en = 1'b0;
  logic [PORT_W+CNT_IDX_W:0] rd_addr = '0;
  cnt_t rd_data;
  logic init_done;
  logic psfp_valid = 1'b0;
  psfp_ev_t psfp = '0;
  logic tbl_req_valid = 1'b0;
  tbl_req_t tbl_req = '0;
  logic tbl_req_ready;
  logic tbl_rsp_valid;
  tbl_rsp_t tbl_rsp;
  logic sync_req = 1'b0;
  logic sync_done;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  ct_stats dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .rx_frame_i      (rx_frame),
      .rx_bytes_i      (rx_bytes),
      .rx_drop_valid_i (rx_drop_valid),
      .rx_drop_reason_i(rx_drop_reason),
      .dec_drop_valid_i(dec_drop_valid),
      .dec_drop_i      (dec_drop),
      .dec_pass_valid_i(dec_pass_valid),
      .dec_pass_port_i (dec_pass_port),
      .enq_ev_i        (enq_ev),
      .qdrop_valid_i   (qdrop_valid),
      .qdrop_reason_i  (qdrop_reason),
      .qdrop_tc_i      (qdrop_tc),
      .tx_express_i    (tx_express),
      .tx_preempt_i    (tx_preempt),
      .tx_bytes_i      (tx_bytes),
      .tx_class_i      (tx_class),
      .learn_fail_i    (learn_fail),
      .psfp_ev_valid_i (psfp_valid),
      .psfp_ev_i       (psfp),
      .tbl_req_valid_i (tbl_req_valid),
      .tbl_req_i       (tbl_req),
      .tbl_req_ready_o (tbl_req_ready),
      .tbl_rsp_valid_o (tbl_rsp_valid),
      .tbl_rsp_o       (tbl_rsp),
      .sync_req_i      (sync_req),
      .sync_done_o     (sync_done),
      .rd_en_i         (rd_en),
      .rd_addr_i       (rd_addr),
      .rd_data_o       (rd_data),
      .init_done_o     (init_done)
  );

  task automatic check(input logic condition, input string what);
    if (condition !== 1'b1) begin
      $error("check failed: %s", what);
      errors++;
    end
  endtask

  // reference counters, updated with the events of each cycle; the byte counters are 64 bits
  cnt_t model[NUM_PORTS][NUM_PORT_CNT];
  logic [63:0] model_bytes[NUM_PORTS][2];
  cnt_t model_high[NUM_PORTS][2];
  cnt_t model_class[NUM_PORTS][NUM_CLASS_CNT];
  int unsigned collisions = 0;
  int unsigned class_reads = 0;

  // per-stream counters in the order of stream_cnt_t from its low end
  typedef cnt_t stream_model_t[6];
  stream_model_t model_stream[NUM_STREAMS];
  int unsigned stream_reads = 0;
  int unsigned stream_events = 0;

  function automatic stream_t event_stream();
    int unsigned pick;
    pick = $urandom_range(9);
    if (pick < 7) return stream_t'($urandom_range(EVENT_STREAMS - 1));
    if (pick == 7) return stream_t'(NUM_STREAMS - 1);
    return stream_t'($urandom);
  endfunction

  // one stream filter outcome, with the decision order's exclusions
  task automatic drive_stream_event(input int unsigned density);
    int unsigned outcome;
    psfp_valid = ($urandom_range(99) < density);
    outcome = $urandom_range(4);
    psfp.stream = event_stream();
    psfp.sdu_fail = (outcome == 1);
    psfp.gate_fail = (outcome == 2);
    psfp.meter_red = (outcome == 3);
    if (psfp_valid) begin
      stream_events++;
      model_stream[psfp.stream][0]++;
      if (psfp.sdu_fail) model_stream[psfp.stream][4]++;
      else model_stream[psfp.stream][3]++;
      if (!psfp.sdu_fail && !psfp.gate_fail) model_stream[psfp.stream][1]++;
      if (psfp.gate_fail) model_stream[psfp.stream][2]++;
      if (psfp.meter_red) model_stream[psfp.stream][5]++;
    end
  endtask

  task automatic drive_events(input int unsigned density, input bit collide);
    drop_reason_e ingress[] = '{DROP_ABORTED, DROP_MAC_ERROR, DROP_LENGTH, DROP_NO_BUFFER};
    drop_reason_e decision[] = '{
        DROP_VLAN_FILTER,
        DROP_NO_DEST,
        DROP_SDU,
        DROP_GATE_CLOSED,
        DROP_METER_RED,
        DROP_SEQ_DISCARD
    };
    int unsigned hits[NUM_PORTS][NUM_PORT_CNT];
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int index = 0; index < NUM_PORT_CNT; index++) begin
        hits[port][index] = 0;
      end
      rx_frame[port] = ($urandom_range(99) < density);
      rx_bytes[port] = len_t'($urandom);
      rx_drop_valid[port] = ($urandom_range(99) < density);
      rx_drop_reason[port] = ingress[$urandom_range(ingress.size()-1)];
      enq_ev[port] = ($urandom_range(99) < density);
      qdrop_valid[port] = ($urandom_range(99) < density);
      qdrop_reason[port] = $urandom_range(1) ? DROP_QUEUE_FULL : DROP_OVERRUN;
      tx_express[port] = ($urandom_range(99) < density);
      tx_preempt[port] = ($urandom_range(99) < density);
      tx_bytes[port][0] = ($urandom_range(99) < density) ? len_t'($urandom) : '0;
      tx_bytes[port][1] = ($urandom_range(99) < density) ? len_t'($urandom) : '0;
      tx_class[port][0] = tc_t'($urandom);
      tx_class[port][1] = tc_t'($urandom);
      qdrop_tc[port] = tc_t'($urandom);
      learn_fail[port] = ($urandom_range(99) < density);
    end
    dec_drop_valid  = ($urandom_range(99) < density);
    dec_drop.port   = port_t'($urandom);
    dec_drop.reason = decision[$urandom_range(decision.size()-1)];
    dec_pass_valid  = !dec_drop_valid && ($urandom_range(99) < density);
    dec_pass_port   = port_t'($urandom);

    // the same drop counter from all three sources in one cycle
    if (collide) begin
      dec_drop_valid = 1'b1;
      dec_pass_valid = 1'b0;
      dec_drop.reason = DROP_QUEUE_FULL;
      rx_drop_valid[dec_drop.port] = 1'b1;
      rx_drop_reason[dec_drop.port] = DROP_QUEUE_FULL;
      qdrop_valid[dec_drop.port] = 1'b1;
      qdrop_reason[dec_drop.port] = DROP_QUEUE_FULL;
      collisions++;
    end

    for (int port = 0; port < NUM_PORTS; port++) begin
      if (rx_frame[port]) begin
        model[port][RX_FRAMES]++;
        model_bytes[port][0] += 64'(rx_bytes[port]);
      end
      if (rx_drop_valid[port]) model[port][reason_counter(rx_drop_reason[port])]++;
      if (enq_ev[port]) model[port][TX_ENQUEUED]++;
      if (qdrop_valid[port]) model[port][reason_counter(qdrop_reason[port])]++;
      if (tx_express[port]) begin
        model[port][TX_EXPRESS]++;
        model_class[port][tx_class[port][0]]++;
      end
      if (tx_preempt[port]) begin
        model[port][TX_PREEMPT]++;
        model_class[port][tx_class[port][1]]++;
      end
      if (qdrop_valid[port]) model_class[port][NUM_TC+int'(qdrop_tc[port])]++;
      model_bytes[port][1] += 64'(tx_bytes[port][0]) + 64'(tx_bytes[port][1]);
      if (learn_fail[port]) model[port][LEARN_FAIL]++;
    end
    if (dec_drop_valid) model[dec_drop.port][reason_counter(dec_drop.reason)]++;
    if (dec_pass_valid) model[dec_pass_port][RX_PASSED]++;
    drive_stream_event(density);
  endtask

  task automatic idle_events();
    rx_frame = '0;
    rx_bytes = '0;
    rx_drop_valid = '0;
    enq_ev = '0;
    qdrop_valid = '0;
    tx_express = '0;
    tx_preempt = '0;
    tx_bytes = '0;
    learn_fail = '0;
    dec_drop_valid = 1'b0;
    dec_pass_valid = 1'b0;
    psfp_valid = 1'b0;
  endtask

  task automatic read_counter(input int unsigned port, input int unsigned index,
                              output cnt_t value);
    @(negedge clk);
    rd_en   = 1'b1;
    rd_addr = {1'b0, port_t'(port), CNT_IDX_W'(index)};
    @(negedge clk);
    rd_en   = 1'b0;
    rd_addr = $urandom;
    value   = rd_data;
  endtask

  // a low-word read latches the high word, which the high index then returns
  function automatic cnt_t expected(input int unsigned port, input int unsigned index);
    case (index)
      RX_BYTES: return model_bytes[port][0][31:0];
      TX_BYTES: return model_bytes[port][1][31:0];
      RX_BYTES_HI: return model_high[port][0];
      TX_BYTES_HI: return model_high[port][1];
      default: return model[port][index];
    endcase
  endfunction

  task automatic read_expect(input int unsigned port, input int unsigned index);
    cnt_t value;
    read_counter(port, index, value);
    if (value !== expected(port, index)) begin
      $error("counter port %0d index %0d = %0d, expected %0d", port, index, value,
             expected(port, index));
      errors++;
    end
    if (index == RX_BYTES) model_high[port][0] = model_bytes[port][0][63:32];
    if (index == TX_BYTES) model_high[port][1] = model_bytes[port][1][63:32];
  endtask

  task automatic check_all();
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int index = 0; index < NUM_PORT_CNT; index++) begin
        read_expect(port, index);
      end
      for (int word = 0; word < NUM_CLASS_CNT; word++) begin
        cnt_t value;
        @(negedge clk);
        rd_en   = 1'b1;
        rd_addr = {1'b1, port_t'(port), CNT_IDX_W'(word)};
        @(negedge clk);
        rd_en   = 1'b0;
        rd_addr = '0;
        value   = rd_data;
        if (value !== model_class[port][word]) begin
          $error("class counter port %0d word %0d = %0d, expected %0d", port, word, value,
                 model_class[port][word]);
          errors++;
        end
        class_reads++;
      end
    end
  endtask

  // TBL_STREAM_CNT: one command at a time; the response comes from one cycle between the
  // accept and the response, so each counter lies between the two model snapshots
  task automatic stream_read(input int unsigned index, input bit at_rest);
    stream_model_t low, high;
    stream_cnt_t got;
    @(negedge clk);
    while (!tbl_req_ready) @(negedge clk);
    tbl_req = '{tbl: TBL_STREAM_CNT, op: TOP_READ, view: 1'($urandom),
                index: TBL_INDEX_W'(index), data: '0};
    tbl_req_valid = 1'b1;
    low = (index < NUM_STREAMS) ? model_stream[index] : '{default: 0};
    @(negedge clk);
    tbl_req_valid = 1'b0;
    while (!tbl_rsp_valid) @(negedge clk);
    if (index >= NUM_STREAMS) begin
      check(tbl_rsp.status == TST_BAD_INDEX, "stream counter index beyond the table");
      return;
    end
    high = model_stream[index];
    got = stream_cnt_t'(tbl_rsp.data[$bits(stream_cnt_t)-1:0]);
    stream_reads++;
    check(tbl_rsp.status == TST_OK, "stream counter read status");
    check(tbl_rsp.index == TBL_INDEX_W'(index), "stream counter read index");
    check(got.matching == got.passing_sdu + got.not_passing_sdu, "matching is a sum");
    check(got.passing_sdu == got.passing + got.not_passing, "passing SDU is a sum");
    check((got.matching >= low[0]) && (got.matching <= high[0]), "matching in range");
    check((got.passing >= low[1]) && (got.passing <= high[1]), "passing in range");
    check((got.not_passing >= low[2]) && (got.not_passing <= high[2]), "not passing in range");
    check((got.passing_sdu >= low[3]) && (got.passing_sdu <= high[3]), "passing SDU in range");
    check((got.not_passing_sdu >= low[4]) && (got.not_passing_sdu <= high[4]),
          "not passing SDU in range");
    check((got.red >= low[5]) && (got.red <= high[5]), "red in range");
    if (at_rest) begin
      check({got.red, got.not_passing_sdu, got.passing_sdu, got.not_passing, got.passing,
             got.matching} == {high[5], high[4], high[3], high[2], high[1], high[0]},
            $sformatf("stream %0d counters at rest", index));
    end
  endtask

  task automatic check_streams();
    for (int stream = 0; stream < int'(EVENT_STREAMS); stream++) stream_read(stream, 1);
    stream_read(NUM_STREAMS - 1, 1);
    stream_read($urandom_range(NUM_STREAMS - 1), 1);
  endtask

  initial begin
    int unsigned seed;
    cnt_t value;
    cnt_t held;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int index = 0; index < NUM_PORT_CNT; index++) begin
        model[port][index] = '0;
      end
      model_bytes[port] = '{0, 0};
      model_high[port] = '{0, 0};
      for (int word = 0; word < NUM_CLASS_CNT; word++) model_class[port][word] = '0;
    end
    foreach (model_stream[stream]) model_stream[stream] = '{default: 0};

    #1 rst_n = 1'b0;
    #20;
    check(init_done === 1'b0, "init done low in reset");
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    check(init_done === 1'b0, "init done waits for the stream counter sweep");
    repeat (NUM_STREAMS) @(negedge clk);
    check(init_done === 1'b1, "init done after the stream counter sweep");
    check_all();
    check_streams();

    // bursts of simultaneous events, then an exact check at rest; stream counter reads run
    // beside the odd bursts and meet events every cycle at full density
    for (int burst = 0; burst < BURSTS; burst++) begin
      int unsigned density;
      int unsigned cycles;
      density = (burst % 4 == 0) ? 100 : $urandom_range(90, 5);
      cycles = $urandom_range(200, 20);
      fork
        begin
          repeat (cycles) begin
            @(negedge clk);
            drive_events(density, $urandom_range(7) == 0);
          end
          @(negedge clk);
          idle_events();
        end
        if (burst % 2 == 1) begin
          repeat ($urandom_range(3, 1)) stream_read(event_stream(), 0);
        end
      join
      @(negedge clk);
      idle_events();
      if (burst % 8 == 7) begin
        check_all();
        check_streams();
      end
    end
    check_all();
    check_streams();
    stream_read(NUM_STREAMS, 1);
    check(collisions > 0, "collisions driven");
    check(stream_events > 1000, "stream events driven");

    // carry into the high word: a byte counter preloaded near the top of its low word
    dut.bytes_q[3][0] = 64'h0000_0001_ffff_fff0;
    model_bytes[3][0] = 64'h0000_0001_ffff_fff0;
    dut.bytes_q[6][1] = 64'hffff_ffff_ffff_ff00;
    model_bytes[6][1] = 64'hffff_ffff_ffff_ff00;
    read_expect(3, RX_BYTES);
    @(negedge clk);
    rx_frame[3] = 1'b1;
    rx_bytes[3] = 12'd100;
    tx_bytes[6][1] = 12'd300;
    model[3][RX_FRAMES]++;
    model_bytes[3][0] += 64'd100;
    model_bytes[6][1] += 64'd300;
    @(negedge clk);
    idle_events();
    repeat (3) @(negedge clk);
    // the high word read still returns the value latched before the carry
    read_expect(3, RX_BYTES_HI);
    check(model_high[3][0] == 32'd1, "high word latched before the carry");
    read_expect(3, RX_BYTES);
    read_expect(3, RX_BYTES_HI);
    check(model_high[3][0] == 32'd2, "high word after the carry");
    read_expect(6, TX_BYTES);
    read_expect(6, TX_BYTES_HI);
    check(model_bytes[6][1] == 64'd44, "64-bit byte counter wraps");

    // read data holds without a read enable
    read_counter(5, TX_BYTES, held);
    repeat (3) @(negedge clk);
    check(rd_data === held, "read data holds");
    check_all();

    check(class_reads > 0, "per-class counters read");
    if (errors == 0) begin
      $display("PASS tb_ct_stats (%0d collisions, %0d stream events, %0d stream reads, %0d class reads)",
               collisions, stream_events, stream_reads, class_reads);
    end else begin
      $display("FAIL tb_ct_stats: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #20_000_000;
    $display("FAIL tb_ct_stats: timeout");
    $finish;
  end

endmodule
