// stream gate state and internal priority at first-byte times a few cycles around each
// transition, a gate without a list, and the 12 us interval below which a transition can be
// reported late
task automatic test_stream_gate_first_byte();
  localparam stream_t LISTED = 90;
  localparam stream_t FIXED = 91;
  localparam mac_t LISTED_DA = 48'h02_00_00_00_0c_d0;
  localparam mac_t FIXED_DA = 48'h02_00_00_00_0c_d1;
  localparam int unsigned OUT_PORT = 2;
  localparam int unsigned CYCLES = 8;
  localparam int unsigned BURST = 8;
  localparam int unsigned FRAME_BYTES = 64;
  localparam longint INTERVAL_NS = 12_000;
  localparam longint CYCLE_NS = 3 * INTERVAL_NS;
  stream_cfg_t config_entry;
  logic [31:0] words[6];
  longint start_ns;

  start_dut();
  // class 6 is preemptable on the output port, so the IPV shows as the stream a copy leaves on
  u_apb.port_write(OUT_PORT, REG_PORT_PREEMPT, 32'h40);
  gate_list(0, 100, '{1, 0, 1}, '{INTERVAL_NS, INTERVAL_NS, INTERVAL_NS}, CYCLE_NS, 0, '{6, 0, 0},
            '{1, 0, 0});
  gate_fixed(1, 1'b0);
  config_entry = '0;
  config_entry.gate_en = 1'b1;
  config_entry.gate = 0;
  tsn_stream(LISTED, LISTED_DA, 1, port_mask_t'(1 << OUT_PORT), config_entry);
  config_entry.gate = 1;
  tsn_stream(FIXED, FIXED_DA, 1, port_mask_t'(1 << OUT_PORT), config_entry);
  commit();

  // a burst of frames eight cycles apart from 100 ns ahead of every transition, one cycle later
  // in each round, so every offset near a transition is met
  rx_full_rate[0] = 1'b1;
  start_ns = longint'(model.effective);
  while (start_ns < longint'(ptp_now) + 2 * INTERVAL_NS) start_ns += CYCLE_NS;
  for (int round = 0; round < CYCLES; round++) begin
    for (int transition = 0; transition < 3; transition++) begin
      wait_until_ptp_ns(start_ns + transition * INTERVAL_NS - 100 + round * 3);
      for (int i = 0; i < BURST; i++) begin
        void'(send(0, l2_frame(LISTED_DA, TSN_TALKER, 1'b0, '0, '0, FRAME_BYTES, new_id())));
      end
    end
    start_ns += CYCLE_NS;
  end
  for (int i = 0; i < 4; i++) begin
    void'(send(0, l2_frame(FIXED_DA, TSN_TALKER, 1'b0, '0, '0, FRAME_BYTES, new_id())));
  end
  drain_and_check();
  stream_counts(LISTED, words);
  if (words[1] == 0 || words[2] == 0) tb_error("the bursts never met both gate states");
  if (counters[OUT_PORT][CNT_TX_PREEMPT] == 0) tb_error("no frame took the IPV of class 6");
  stream_counts(FIXED, words);
  check_equal("frames through the closed fixed gate", words[1], 0);
endtask
