// long frames on a 1G port against 12 us gate intervals: the state at the first byte decides,
// whatever the gate does while the rest of the frame arrives
task automatic test_stream_gate_short_intervals();
  localparam stream_t STREAM = 92;
  localparam mac_t DA = 48'h02_00_00_00_0c_d2;
  localparam int unsigned IN_PORT = 4;
  localparam int unsigned OUT_PORT = 5;
  localparam int unsigned FRAMES = 20;
  localparam int unsigned FRAME_BYTES = 1514;
  localparam longint INTERVAL_NS = 12_000;
  stream_cfg_t config_entry;
  logic [31:0] words[6];

  start_dut();
  gate_list(2, 200, '{1, 0}, '{INTERVAL_NS, INTERVAL_NS}, 2 * INTERVAL_NS);
  config_entry = '0;
  config_entry.gate_en = 1'b1;
  config_entry.gate = 2;
  tsn_stream(STREAM, DA, 1, port_mask_t'(1 << OUT_PORT), config_entry);
  commit();

  // back to back at 1G every 12,272 ns, so the first bytes walk across the 24 us cycle
  for (int i = 0; i < FRAMES; i++) begin
    void'(send(IN_PORT, l2_frame(DA, TSN_TALKER, 1'b0, '0, '0, FRAME_BYTES, new_id())));
  end
  drain_and_check();
  stream_counts(STREAM, words);
  if (words[1] == 0 || words[2] == 0) tb_error("long frames never met both gate states");
  $display("gate: %0d frames passed, %0d refused", words[1], words[2]);
endtask
