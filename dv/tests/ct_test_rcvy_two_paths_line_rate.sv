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
  int slots_a[$];
  int slots_b[$];
  seq_t path_a[$];
  seq_t path_b[$];
  seq_t rogue[$];
  seq_t group_a[$];
  logic [31:0] words[9];
  longint unsigned sent_before;
  int unsigned expected;

  start_dut();
  port_speed[OUT_PORT] = SPEED_10G;
  params = rcvy_params(HISTORY, 1000);
  rcvy_stream(STREAM, TSN_LISTENER, port_mask_t'(1 << OUT_PORT), params);
  rcvy_filler_entry();
  commit();
  sent_before = tx_count[OUT_PORT][0];

  // Path A loses, duplicates and swaps neighbours, path B loses others and sends rogue copies
  // in some of its lost slots. Each group of numbers takes as many slots on both paths, with
  // fillers in the gaps, so both stay at line rate and the copies of a number meet within
  // the history.
  for (int n = 0; n < FRAMES; n++) begin
    int first;
    int count;
    first = n;
    count = 1;
    group_a.delete();
    if (n % 11 == 3 && n % 13 != 5 && n + 1 < FRAMES) begin
      group_a.push_back(seq_t'(n + 1));
      group_a.push_back(seq_t'(n));
      count = 2;
      n++;
    end else if (n % 13 != 5) begin
      group_a.push_back(seq_t'(n));
      if (n % 17 == 9) group_a.push_back(seq_t'(n));
    end
    for (int m = first; m < first + count; m++) begin
      if (m % 7 == 2 || m % 13 == 5) begin
        if (m > 2 * HISTORY && m % 14 == 2) begin
          slots_b.push_back(m - 2 * HISTORY);
          rogue.push_back(seq_t'(m - 2 * HISTORY));
        end
        continue;
      end
      slots_b.push_back(m);
      path_b.push_back(seq_t'(m));
    end
    foreach (group_a[i]) begin
      slots_a.push_back(int'(group_a[i]));
      path_a.push_back(group_a[i]);
    end
    while (slots_a.size() < slots_b.size()) slots_a.push_back(-1);
    while (slots_b.size() < slots_a.size()) slots_b.push_back(-1);
  end
  expected = distinct(path_a, path_b);
  rcvy_paths_filled(STREAM, TSN_LISTENER, 0, slots_a, 1, slots_b, FRAME_BYTES, OFFSET_CYCLES);
  drain_and_check();

  // every number that came on either path leaves once, nothing else leaves
  check_equal("distinct numbers out", CNT_W'(tx_count[OUT_PORT][0] - sent_before),
              CNT_W'(expected));
  rcvy_counts(STREAM, words);
  $display("recovery: passed %0d discarded %0d out of order %0d rogue %0d lost %0d", words[0],
           words[1], words[2], words[3], words[4]);
  check_equal("passed", words[0], CNT_W'(expected));
  check_equal("rogue", words[3], CNT_W'(rogue.size()));
  check_equal("discarded + passed", words[0] + words[1],
              CNT_W'(path_a.size() + path_b.size() + rogue.size()));
  check_equal("port 0 + 1 DROP_SEQ_DISCARD", counters[0][CNT_DROP_SEQ_DISCARD] +
              counters[1][CNT_DROP_SEQ_DISCARD], words[1]);
  if (rcvy_once_checked == 0) tb_error("the recovery invariant saw no frame");
endtask
