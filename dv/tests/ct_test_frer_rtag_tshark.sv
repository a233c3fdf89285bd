// sequence generation, splitting and R-TAG insertion, kept and removed R-TAGs after recovery,
// all decoded by tshark from the output pcaps
task automatic test_frer_rtag_tshark();
  localparam stream_t GENERATED = 48;
  localparam stream_t RECOVERED = 49;
  localparam mac_t GENERATED_DA = 48'h02_00_00_00_0c_c0;
  localparam vid_t VID = 20;
  localparam int unsigned FRAMES = 20;
  localparam int unsigned TALKER_PORT = 0;
  localparam port_mask_t SPLIT = 8'b0001_1100;
  stream_cfg_t config_entry;
  rcvy_entry_t params;
  logic [31:0] words[9];
  string dir;

  start_dut();
  tshark_open(dir);

  // generated stream split to ports 2, 3 and 4, R-TAG on 2 and 3, VLAN tag kept on 3 only
  vlan_write(VID, 8'b0001_1101, 8'b0001_0101);
  config_entry = '0;
  config_entry.seq_gen_en = 1'b1;
  config_entry.split_en = 1'b1;
  config_entry.split_ports = SPLIT;
  config_entry.rtag_ports = 8'b0000_1100;
  tsn_stream(GENERATED, GENERATED_DA, VID, port_mask_t'(1 << 2), config_entry);

  // recovered stream from ports 5 and 6, R-TAG kept on port 7 and removed on port 1
  params = rcvy_params(8, 1000);
  rcvy_stream(RECOVERED, TSN_LISTENER, port_mask_t'(1 << 7), params, 8'b1000_0000);
  config_entry = '0;
  config_entry.seq_rcvy_en = 1'b1;
  config_entry.split_en = 1'b1;
  config_entry.split_ports = 8'b0000_0010;
  config_entry.rtag_ports = 8'b1000_0000;
  stream_write(RECOVERED, config_entry);
  commit();

  for (int i = 0; i < FRAMES; i++) begin
    void'(send(TALKER_PORT, l2_frame(GENERATED_DA, TSN_TALKER, 1'b1, VID, pcp_t'(i % 8),
                                     80 + 8 * i, new_id())));
  end
  for (int i = 0; i < FRAMES; i++) begin
    rcvy_in_order(RECOVERED, TSN_LISTENER, '{5, 6}, '{seq_t'(100 + i), seq_t'(100 + i)}, 120);
  end
  drain_and_check();
  tshark_verify(dir);

  rcvy_counts(GENERATED, words);
  check_equal("next generated number", words[8], CNT_W'(FRAMES));
  rcvy_counts(RECOVERED, words);
  check_equal("recovered passed", words[0], CNT_W'(FRAMES));
  check_equal("recovered discarded", words[1], CNT_W'(FRAMES));
endtask
