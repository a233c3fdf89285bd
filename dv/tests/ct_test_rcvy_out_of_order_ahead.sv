// Vector recovery counts out_of_order for a number more than one ahead of RecovSeqNum within the
// history, as for one behind it. Each copy is sent after the one before it has been decided, and
// every TBL_RCVY_CNT read is compared with the model word by word.
task automatic test_rcvy_out_of_order_ahead();
  localparam stream_t SOURCE_STREAM = 51;
  localparam stream_t WIDE_STREAM = 52;
  localparam stream_t WRAP_STREAM = 53;
  localparam mac_t WIDE_DA = 48'h02_00_00_00_0c_b7;
  localparam mac_t WRAP_DA = 48'h02_00_00_00_0c_b8;
  localparam int unsigned OUT_PORT = 2;
  localparam int unsigned FRAME_BYTES = 90;
  rcvy_entry_t params;
  stream_cfg_t config_entry;
  tbl_status_e status;
  logic [TBL_INDEX_W-1:0] slot;
  logic [31:0] words[9];
  int unsigned first;
  int unsigned base;

  start_dut();
  first = $urandom_range(65_535);
  base = $urandom_range(65_535);
  $display("numbers from %0d on stream %0d and from %0d on stream %0d", first, SOURCE_STREAM,
           base, WIDE_STREAM);

  // stream h, found by the talker's source address on VID 1
  config_entry = '0;
  config_entry.seq_rcvy_en = 1'b1;
  stream_write(SOURCE_STREAM, config_entry);
  sid_insert(source_key(TSN_TALKER, 1), SOURCE_STREAM, status, slot);
  if (status != TST_OK) tb_error($sformatf("source key insert: %s", status.name()));
  fdb_static(TSN_LISTENER, 1, port_mask_t'(1 << OUT_PORT));
  params = '0;
  params.hist_len = 6'd8;
  rcvy_write(SOURCE_STREAM, params);
  rcvy_watch(SOURCE_STREAM, params);

  // destination keys take precedence over the source key of the same talker
  params.hist_len = 6'd32;
  rcvy_stream(WIDE_STREAM, WIDE_DA, port_mask_t'(1 << OUT_PORT), params);
  params.hist_len = 6'd16;
  rcvy_stream(WRAP_STREAM, WRAP_DA, port_mask_t'(1 << OUT_PORT), params);
  commit();

  // n, n + 1, n + 3 on port 0
  rcvy_in_order(SOURCE_STREAM, TSN_LISTENER, '{0, 0, 0},
                '{seq_t'(first), seq_t'(first + 1), seq_t'(first + 3)}, FRAME_BYTES);
  wait_drain();
  rcvy_expect(SOURCE_STREAM, "n, n + 1, n + 3", words);
  check_equal("n, n + 1, n + 3 passed", words[0], 3);
  check_equal("n, n + 1, n + 3 lost", words[4], 3);
  check_equal("n, n + 1, n + 3 out of order", words[2], 1);

  // H - 1 ahead, one behind, duplicates of both, two ahead, H ahead, on both ports
  rcvy_in_order(SOURCE_STREAM, TSN_LISTENER, '{1, 0, 1, 0, 1, 0, 1, 0},
                '{seq_t'(first + 10), seq_t'(first + 9), seq_t'(first + 9), seq_t'(first + 10),
                  seq_t'(first + 12), seq_t'(first + 20), seq_t'(first + 11),
                  seq_t'(first + 13)}, FRAME_BYTES);
  wait_drain();
  rcvy_expect(SOURCE_STREAM, "history of 8", words);

  // history of 32: two and 31 ahead, behind by one and by 30, a duplicate 31 behind, 32 ahead
  rcvy_in_order(WIDE_STREAM, WIDE_DA, '{0, 1, 0, 1, 0, 1, 0, 1, 0, 1},
                '{seq_t'(base), seq_t'(base + 2), seq_t'(base + 33), seq_t'(base + 32),
                  seq_t'(base + 32), seq_t'(base + 2), seq_t'(base + 3), seq_t'(base + 34),
                  seq_t'(base + 66), seq_t'(base + 36)}, FRAME_BYTES);
  wait_drain();
  rcvy_expect(WIDE_STREAM, "history of 32", words);

  // history of 16 across the wrap of the 16-bit number
  rcvy_in_order(WRAP_STREAM, WRAP_DA, '{0, 1, 0, 1, 0, 1, 0},
                '{16'hfffe, 16'h0000, 16'hffff, 16'h0000, 16'h000f, 16'h000e, 16'h0010},
                FRAME_BYTES);
  drain_and_check();
  rcvy_expect(WRAP_STREAM, "history of 16 across the wrap", words);
  rcvy_expect(SOURCE_STREAM, "history of 8 at the end", words);
  rcvy_expect(WIDE_STREAM, "history of 32 at the end", words);
  if (rcvy_once_checked == 0) tb_error("the recovery invariant saw no frame");
endtask

// TBL_RCVY_CNT of a stream against the model's counts
task automatic rcvy_expect(input stream_t stream, input string what, output logic [31:0] words[9]);
  string names[6];
  ct_rcvy_counts counts;
  longint expected[6];
  names = '{"passed", "discarded", "out_of_order", "rogue", "lost", "tagless"};
  rcvy_counts(stream, words);
  counts = model.tsn.counts_of(int'(stream));
  expected = '{counts.passed, counts.discarded, counts.out_of_order, counts.rogue, counts.lost,
               counts.tagless};
  $display("stream %0d %s: passed %0d discarded %0d out_of_order %0d rogue %0d lost %0d", stream,
           what, words[0], words[1], words[2], words[3], words[4]);
  foreach (expected[i]) begin
    check_equal($sformatf("stream %0d %s, %s", stream, what, names[i]), words[i],
                CNT_W'(expected[i]));
  end
  check_equal($sformatf("stream %0d %s, resets", stream, what), words[6], 0);
  check_equal($sformatf("stream %0d %s, latent resets", stream, what), words[7], 0);
endtask
