// one commit moves a stream to another gate and gives that gate a new schedule; frames on
// either side of the flip follow the gate and schedule of their own version
task automatic test_stream_gate_move_commit();
  localparam stream_t MOVED = 95;
  localparam stream_t STAYING = 96;
  localparam mac_t MOVED_DA = 48'h02_00_00_00_0c_d5;
  localparam mac_t STAYING_DA = 48'h02_00_00_00_0c_d6;
  localparam int unsigned OUT_PORT = 2;
  localparam longint STEP_NS = 1_000;
  localparam int unsigned STEPS = 120;
  stream_cfg_t config_entry;
  logic [31:0] words[6];
  logic [APB_DW-1:0] count_before;
  longint flip_ns;

  start_dut();
  gate_list(3, 300, '{1, 0}, '{15_000, 15_000}, 30_000);
  gate_fixed(4, 1'b0);
  config_entry = '0;
  config_entry.gate_en = 1'b1;
  config_entry.gate = 3;
  tsn_stream(MOVED, MOVED_DA, 1, port_mask_t'(1 << OUT_PORT), config_entry);
  tsn_stream(STAYING, STAYING_DA, 1, port_mask_t'(1 << OUT_PORT), config_entry);
  commit();

  // the move and the new schedule of gate 4 in one staging; gate 3 is not written and runs on
  config_entry.gate = 4;
  stream_write(MOVED, config_entry);
  gate_list(4, 400, '{0, 1}, '{12_000, 18_000}, 30_000);
  u_apb.read_ok(REG_COMMIT_COUNT, count_before);
  flip_ns = longint'(ptp_now) + 64'(COMMIT_LEAD_NS) + 60 * STEP_NS + 7_777;
  commit_arm(flip_ns);

  // one frame a step on each stream, and a burst from port 3 whose first bytes span the flip
  rx_full_rate[3] = 1'b1;
  for (int i = 0; i < STEPS; i++) begin
    void'(send(0, l2_frame(MOVED_DA, TSN_TALKER, 1'b0, '0, '0, 64, new_id())));
    void'(send(1, l2_frame(STAYING_DA, TSN_TALKER, 1'b0, '0, '0, 64, new_id())));
    if (longint'(ptp_now) < flip_ns - 60 && longint'(ptp_now) + STEP_NS >= flip_ns - 60) begin
      wait_until_ptp_ns(flip_ns - 60);
      for (int j = 0; j < 6; j++) begin
        void'(send(3, l2_frame(MOVED_DA, TSN_TALKER, 1'b0, '0, '0, 64, new_id())));
      end
    end
    wait_cycles(int'(STEP_NS * 8 / 25));
  end
  commit_wait(count_before);
  drain_and_check();
  stream_counts(MOVED, words);
  stream_counts(STAYING, words);
endtask
