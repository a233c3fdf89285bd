// a commit resets the recovery of a changed stream and leaves an unchanged one alone
task automatic test_rcvy_commit_changed();
  localparam stream_t CHANGED = 45;
  localparam stream_t UNCHANGED = 46;
  localparam mac_t CHANGED_DA = 48'h02_00_00_00_0c_b5;
  localparam mac_t UNCHANGED_DA = 48'h02_00_00_00_0c_b6;
  localparam int unsigned CHANGED_OUT = 2;
  localparam int unsigned UNCHANGED_OUT = 3;
  localparam int unsigned FRAMES = 60;
  localparam int unsigned FRAME_BYTES = 100;
  localparam longint STEP_NS = 2_000;
  localparam longint GUARD_NS = 3_000;
  // the talker of the changed stream restarts its numbering here, which the old state would
  // take as rogue
  localparam int unsigned RESTART = 5_000;
  rcvy_entry_t params;
  stream_cfg_t config_entry;
  longint flip_ns;
  logic [APB_DW-1:0] count_before;
  logic [31:0] words[9];
  longint unsigned unchanged_before;
  int unsigned unchanged_sent;
  int unsigned changed_number;

  start_dut();
  params = rcvy_params(8, 1000);
  rcvy_stream(CHANGED, CHANGED_DA, port_mask_t'(1 << CHANGED_OUT), params);
  rcvy_stream(UNCHANGED, UNCHANGED_DA, port_mask_t'(1 << UNCHANGED_OUT), params);
  commit();
  unchanged_before = tx_count[UNCHANGED_OUT][0];

  // the same entry written again marks the stream changed
  config_entry = '0;
  config_entry.seq_rcvy_en = 1'b1;
  stream_write(CHANGED, config_entry);
  u_apb.read_ok(REG_COMMIT_COUNT, count_before);
  flip_ns = longint'(ptp_now) + 4 * COMMIT_LEAD_NS + 64'(FRAMES) / 2 * STEP_NS;
  commit_arm(flip_ns);

  // each step sends the first copies, then the second copies half a step later
  unchanged_sent = 0;
  changed_number = 0;
  for (int n = 0; n < FRAMES; n++) begin
    longint now;
    bit changed_sends;
    now = longint'(ptp_now);
    changed_sends = now < flip_ns - GUARD_NS || now > flip_ns + GUARD_NS;
    if (now > flip_ns && changed_number < RESTART) changed_number = RESTART;
    for (int copy = 0; copy < 2; copy++) begin
      if ((copy == 0 && n % 5 != 1) || (copy == 1 && (n % 7 != 3 || n % 5 == 1))) begin
        void'(send_member(6 + copy, UNCHANGED, seq_t'(n), rtag_frame(
                          UNCHANGED_DA, 1'b0, '0, '0, seq_t'(n), FRAME_BYTES,
                          talker_frame_id(UNCHANGED, seq_t'(n)))));
      end
      if (changed_sends) begin
        void'(send_member(copy, CHANGED, seq_t'(changed_number), rtag_frame(
                          CHANGED_DA, 1'b0, '0, '0, seq_t'(changed_number), FRAME_BYTES,
                          talker_frame_id(CHANGED, seq_t'(changed_number)))));
      end
      wait_cycles(int'(STEP_NS / 2 * 8 / 25));
    end
    unchanged_sent++;
    if (changed_sends) changed_number++;
  end
  commit_wait(count_before);
  drain_and_check();

  // unchanged: every number once, none lost or doubled by the commit
  check_equal("unchanged stream numbers out", CNT_W'(tx_count[UNCHANGED_OUT][0] - unchanged_before),
              CNT_W'(unchanged_sent));
  rcvy_counts(UNCHANGED, words);
  check_equal("unchanged stream rogue", words[3], 0);
  rcvy_counts(CHANGED, words);
  check_equal("changed stream rogue", words[3], 0);
  check_equal("changed stream timeout resets", words[6], 0);
endtask
