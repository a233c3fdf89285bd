// 16-bit sequence rollover while the reset timer runs, and across a reset timeout
task automatic test_rcvy_seq_rollover_timeout();
  localparam stream_t STREAM = 43;
  localparam int unsigned OUT_PORT = 2;
  localparam int unsigned HISTORY = 8;
  localparam int unsigned RESET_TICKS = 2;
  localparam int unsigned FRAME_BYTES = 96;
  // the timeout fires between 49,536 ns and 147,072 ns after the last pass
  localparam longint QUIET_NS = 160_000;
  localparam longint SPACING_NS = 15_000;
  rcvy_entry_t params;
  seq_t path_a[$];
  seq_t path_b[$];
  logic [31:0] words[9];

  start_dut();
  params = rcvy_params(HISTORY, RESET_TICKS);
  rcvy_stream(STREAM, TSN_LISTENER, port_mask_t'(1 << OUT_PORT), params);
  commit();

  // numbers wrap from 65,535 to 0 while the timer is reloaded by every pass
  for (int n = 65_533; n < 65_539; n++) begin
    path_a.delete();
    path_b.delete();
    path_a.push_back(seq_t'(n));
    if (n != 65_535) path_b.push_back(seq_t'(n));
    rcvy_paths(STREAM, TSN_LISTENER, 0, path_a, 1, path_b, FRAME_BYTES, 40);
    wait_cycles(int'(SPACING_NS * 8 / 25));
  end
  wait_drain();
  rcvy_counts(STREAM, words);
  check_equal("timeout resets before the quiet time", words[6], 0);

  // the talker wraps again during the quiet time; TakeAny then takes the new numbers, and a
  // late copy from before the wrap comes within the history of the new ones
  wait_cycles(int'(QUIET_NS * 8 / 25));
  rcvy_in_order(STREAM, TSN_LISTENER, '{0, 1, 0, 1, 1}, '{16'd3, 16'd3, 16'd4, 16'hffff, 16'd4},
                FRAME_BYTES, 1);
  wait_drain();
  rcvy_counts(STREAM, words);
  check_equal("timeout resets", words[6], 1);

  // a second quiet time, then the numbers cross the wrap out of order
  wait_cycles(int'(QUIET_NS * 8 / 25));
  rcvy_in_order(STREAM, TSN_LISTENER, '{0, 1, 0, 1}, '{16'hfffe, 16'h0000, 16'h0001, 16'hfffe},
                FRAME_BYTES, 2);
  drain_and_check();
  rcvy_counts(STREAM, words);
  check_equal("timeout resets after the second wrap", words[6], 2);
endtask
