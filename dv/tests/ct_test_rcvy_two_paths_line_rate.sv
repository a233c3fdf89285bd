// two member streams at 10G line rate with loss, duplication, reordering and rogue copies
task automatic test_rcvy_two_paths_line_rate();
  localparam stream_t STREAM = 40;
  localparam int unsigned FRAMES = 400;
  localparam int unsigned FRAME_BYTES = 256;
  localparam int unsigned OUT_PORT = 2;
  localparam int unsigned HISTORY = 16;
  // half a frame time at 10G, so the copies of one number never meet in the decision pipeline
  localparam int unsigned OFFSET_CYCLES = 35;
  rcvy_entry_t params;
  seq_t path_a[$];
  seq_t path_b[$];
  logic [31:0] words[9];
  longint unsigned sent_before;
  int unsigned expected;

  start_dut();
  port_speed[OUT_PORT] = SPEED_10G;
  params = rcvy_params(HISTORY, 1000);
  rcvy_stream(STREAM, TSN_LISTENER, port_mask_t'(1 << OUT_PORT), params);
  commit();
  sent_before = tx_count[OUT_PORT][0];

  // path A loses, duplicates and swaps neighbours; path B loses others and sends rogue copies
  for (int n = 0; n < FRAMES; n++) begin
    if (n % 13 == 5) continue;
    if (n % 11 == 3 && n + 1 < FRAMES) begin
      path_a.push_back(seq_t'(n + 1));
      path_a.push_back(seq_t'(n));
      n++;
      continue;
    end
    path_a.push_back(seq_t'(n));
    if (n % 17 == 9) path_a.push_back(seq_t'(n));
  end
  for (int n = 0; n < FRAMES; n++) begin
    if (n % 7 == 2 || n % 13 == 5) begin
      if (n > 2 * HISTORY && n % 14 == 2) path_b.push_back(seq_t'(n - 2 * HISTORY));
      continue;
    end
    path_b.push_back(seq_t'(n));
  end
  expected = distinct(path_a, path_b);
  rcvy_paths(STREAM, TSN_LISTENER, 0, path_a, 1, path_b, FRAME_BYTES, OFFSET_CYCLES);
  drain_and_check();

  // every number that came on either path leaves once, nothing else leaves
  check_equal("distinct numbers out", CNT_W'(tx_count[OUT_PORT][0] - sent_before),
              CNT_W'(expected));
  rcvy_counts(STREAM, words);
  $display("recovery: passed %0d discarded %0d out of order %0d rogue %0d lost %0d", words[0],
           words[1], words[2], words[3], words[4]);
  check_equal("passed", words[0], CNT_W'(expected));
  check_equal("discarded + passed", words[0] + words[1], CNT_W'(path_a.size() + path_b.size()));
  check_equal("port 0 + 1 DROP_SEQ_DISCARD", counters[0][CNT_DROP_SEQ_DISCARD] +
              counters[1][CNT_DROP_SEQ_DISCARD], words[1]);
  if (rcvy_once_checked == 0) tb_error("the recovery invariant saw no frame");
endtask
