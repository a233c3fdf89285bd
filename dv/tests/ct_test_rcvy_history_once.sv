// random loss, duplication and reordering on two member streams, against the at-most-once rule
task automatic test_rcvy_history_once();
  localparam stream_t VECTOR_STREAM = 41;
  localparam stream_t MATCH_STREAM = 42;
  localparam mac_t MATCH_LISTENER = 48'h02_00_00_00_0c_b1;
  localparam int unsigned FRAMES = 600;
  localparam int unsigned HISTORY = 8;
  localparam int unsigned OUT_PORT = 3;
  // a slot holds about half a frame time of idle at 10G and at 1G, so queued copies catch up
  localparam int unsigned VECTOR_SLOT_CYCLES = 80;
  localparam int unsigned MATCH_SLOT_CYCLES = 450;
  rcvy_entry_t params;
  seq_t path_a[$];
  seq_t path_b[$];
  int slots_a[$];
  int slots_b[$];
  seq_t match_a[$];
  seq_t match_b[$];
  int match_slots_a[$];
  int match_slots_b[$];
  logic [31:0] words[9];

  start_dut();
  port_speed[OUT_PORT] = SPEED_10G;
  params = rcvy_params(HISTORY, 1000);
  rcvy_stream(VECTOR_STREAM, TSN_LISTENER, port_mask_t'(1 << OUT_PORT), params);
  params = rcvy_params(1, 1000, 1'b1);
  rcvy_stream(MATCH_STREAM, MATCH_LISTENER, port_mask_t'(1 << OUT_PORT), params);
  commit();

  // Vector: each path loses 10% and repeats 10% of the numbers, and sends 10% of its copies
  // up to three slots late. A number's copies are sent in its own slot, so the paths stay
  // within the history of each other and every number that arrives passes once.
  for (int path = 0; path < 2; path++) begin
    seq_t numbers[$];
    int slots[$];
    for (int n = 0; n < FRAMES; n++) begin
      int unsigned roll;
      int copies;
      roll = $urandom_range(99);
      if (roll < 10) continue;
      copies = (roll >= 90) ? 2 : 1;
      for (int c = 0; c < copies; c++) begin
        int slot;
        slot = n;
        if ($urandom_range(99) < 10) slot += int'($urandom_range(3, 1));
        rcvy_place(numbers, slots, seq_t'(n), slot);
      end
    end
    if (path == 0) begin
      path_a  = numbers;
      slots_a = slots;
    end else begin
      path_b  = numbers;
      slots_b = slots;
    end
  end

  // Match: loss only, and path b's copy of a number always lands before path a's copy of the
  // next, so no copy arrives after a newer number and every number that arrives passes once.
  for (int n = 0; n < FRAMES / 6; n++) begin
    if ($urandom_range(99) >= 15) rcvy_place(match_a, match_slots_a, seq_t'(n), n);
    if ($urandom_range(99) >= 15) rcvy_place(match_b, match_slots_b, seq_t'(n), n);
  end

  rcvy_paths_slotted(VECTOR_STREAM, TSN_LISTENER, 0, path_a, slots_a, 1, path_b, slots_b, 128,
                     VECTOR_SLOT_CYCLES, 20);
  wait_sent();
  rcvy_paths_slotted(MATCH_STREAM, MATCH_LISTENER, 4, match_a, match_slots_a, 5, match_b,
                     match_slots_b, 128, MATCH_SLOT_CYCLES, 300);
  drain_and_check();
  rcvy_counts(VECTOR_STREAM, words);
  check_equal("vector passed", words[0], CNT_W'(distinct(path_a, path_b)));
  rcvy_counts(MATCH_STREAM, words);
  check_equal("match passed", words[0], CNT_W'(distinct(match_a, match_b)));
  if (rcvy_once_checked == 0) tb_error("the recovery invariant saw no frame");
  $display("recovery invariant checked on %0d frames", rcvy_once_checked);
endtask
