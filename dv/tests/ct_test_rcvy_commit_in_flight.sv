// a copy whose first byte precedes the flip is recovered under the old state, and the first
// frame of the new version finds a state reset by the commit
task automatic test_rcvy_commit_in_flight();
  localparam stream_t STREAM = 47;
  localparam int unsigned FAST_PORT = 0;
  localparam int unsigned SLOW_PORT = 2;
  localparam int unsigned OUT_PORT = 3;
  localparam int unsigned SHORT_BYTES = 100;
  localparam int unsigned LONG_BYTES = 1500;
  localparam int unsigned IN_FLIGHT = 10;
  // far beyond the history, so only a reset state takes it
  localparam int unsigned RESTART = 1_000;
  rcvy_entry_t params;
  stream_cfg_t config_entry;
  longint flip_ns;
  logic [APB_DW-1:0] count_before;
  longint unsigned sent_before;
  ct_tb_frame slow_copy;

  start_dut();
  params = rcvy_params(8, 0);
  rcvy_stream(STREAM, TSN_LISTENER, port_mask_t'(1 << OUT_PORT), params);
  commit();
  sent_before = tx_count[OUT_PORT][0];
  for (int n = 0; n < IN_FLIGHT; n++) begin
    rcvy_in_order(STREAM, TSN_LISTENER, '{FAST_PORT, SLOW_PORT}, '{seq_t'(n), seq_t'(n)},
                  SHORT_BYTES);
  end
  wait_drain();

  config_entry = '0;
  config_entry.seq_rcvy_en = 1'b1;
  stream_write(STREAM, config_entry);
  u_apb.read_ok(REG_COMMIT_COUNT, count_before);
  flip_ns = longint'(ptp_now) + 3 * COMMIT_LEAD_NS;
  commit_arm(flip_ns);

  // copy A passes before the flip; copy B spans it and must find the old state
  wait_until_ptp_ns(flip_ns - 9_000);
  void'(send_member(FAST_PORT, STREAM, seq_t'(IN_FLIGHT), rtag_frame(
                    TSN_LISTENER, 1'b0, '0, '0, seq_t'(IN_FLIGHT), SHORT_BYTES,
                    talker_frame_id(STREAM, seq_t'(IN_FLIGHT)))));
  wait_until_ptp_ns(flip_ns - 6_000);
  slow_copy = send_member(SLOW_PORT, STREAM, seq_t'(IN_FLIGHT), rtag_frame(
                          TSN_LISTENER, 1'b0, '0, '0, seq_t'(IN_FLIGHT), LONG_BYTES,
                          talker_frame_id(STREAM, seq_t'(IN_FLIGHT))));
  wait_until_ptp_ns(flip_ns + 10_000);
  rcvy_in_order(STREAM, TSN_LISTENER, '{FAST_PORT, SLOW_PORT}, '{seq_t'(RESTART), seq_t'(RESTART)},
                SHORT_BYTES);
  commit_wait(count_before);
  drain_and_check();

  if (!(longint'(slow_copy.first_time) < flip_ns && longint'(slow_copy.last_time) > flip_ns)) begin
    tb_error($sformatf("copy B ran from %0d to %0d ns and did not span the flip at %0d ns",
                       slow_copy.first_time, slow_copy.last_time, flip_ns));
  end
  check_equal("frames out", CNT_W'(tx_count[OUT_PORT][0] - sent_before), CNT_W'(IN_FLIGHT + 2));
  check_equal("copies discarded", counters[FAST_PORT][CNT_DROP_SEQ_DISCARD] +
              counters[SLOW_PORT][CNT_DROP_SEQ_DISCARD], CNT_W'(IN_FLIGHT + 2));
endtask
