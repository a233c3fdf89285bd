// random loss, duplication and reordering on two member streams, against the at-most-once rule
task automatic test_rcvy_history_once();
  localparam stream_t VECTOR_STREAM = 41;
  localparam stream_t MATCH_STREAM = 42;
  localparam mac_t MATCH_LISTENER = 48'h02_00_00_00_0c_b1;
  localparam int unsigned FRAMES = 600;
  localparam int unsigned HISTORY = 8;
  localparam int unsigned OUT_PORT = 3;
  rcvy_entry_t params;
  seq_t path_a[$];
  seq_t path_b[$];
  seq_t match_a[$];
  seq_t match_b[$];
  logic [31:0] words[9];

  start_dut();
  port_speed[OUT_PORT] = SPEED_10G;
  params = rcvy_params(HISTORY, 1000);
  rcvy_stream(VECTOR_STREAM, TSN_LISTENER, port_mask_t'(1 << OUT_PORT), params);
  params = rcvy_params(1, 1000, 1'b1);
  rcvy_stream(MATCH_STREAM, MATCH_LISTENER, port_mask_t'(1 << OUT_PORT), params);
  commit();

  // vector: each path loses 10%, repeats 10% and moves 10% up to three places late
  for (int path = 0; path < 2; path++) begin
    seq_t numbers[$];
    for (int n = 0; n < FRAMES; n++) begin
      int unsigned roll;
      roll = $urandom_range(99);
      if (roll < 10) continue;
      numbers.push_back(seq_t'(n));
      if (roll >= 90) numbers.push_back(seq_t'(n));
    end
    for (int i = 0; i + 3 < numbers.size(); i++) begin
      if ($urandom_range(99) < 10) begin
        seq_t moved;
        int unsigned place;
        moved = numbers[i];
        place = i + $urandom_range(3, 1);
        numbers.delete(i);
        numbers.insert(place, moved);
      end
    end
    if (path == 0) path_a = numbers;
    else path_b = numbers;
  end

  // match: loss and repeats only, since the algorithm discards nothing but a repeat
  for (int n = 0; n < FRAMES / 6; n++) begin
    if ($urandom_range(99) >= 15) match_a.push_back(seq_t'(n));
    if ($urandom_range(99) >= 15) match_b.push_back(seq_t'(n));
  end

  rcvy_paths(VECTOR_STREAM, TSN_LISTENER, 0, path_a, 1, path_b, 128, 20);
  wait_sent();
  rcvy_paths(MATCH_STREAM, MATCH_LISTENER, 4, match_a, 5, match_b, 128, 300);
  drain_and_check();
  rcvy_counts(VECTOR_STREAM, words);
  check_equal("vector passed", words[0], CNT_W'(distinct(path_a, path_b)));
  rcvy_counts(MATCH_STREAM, words);
  if (rcvy_once_checked == 0) tb_error("the recovery invariant saw no frame");
  $display("recovery invariant checked on %0d frames", rcvy_once_checked);
endtask
