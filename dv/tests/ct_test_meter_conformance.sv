// meters against the model at the green, yellow and red boundaries, blind and color aware,
// with coupling, drop on yellow, mark all red and the reset of a written meter at a commit
task automatic test_meter_conformance();
  localparam vid_t VID = 30;
  localparam int unsigned IN_PORT = 0;
  localparam int unsigned OUT_PORT = 2;
  localparam int unsigned METERS = 6;
  localparam longint GAP_NS = 1_500;
  meter_param_t params[METERS];
  stream_cfg_t config_entry;
  logic [31:0] words[6];

  start_dut();
  vlan_write(VID, 8'b0000_0101, 8'b0000_0000);

  // without refill every boundary is exact: blind, color aware, drop on yellow, mark all red
  params[0] = meter_params(0, 1000, 0, 600);
  params[1] = meter_params(0, 1000, 0, 600);
  params[1].color_aware = 1'b1;
  params[2] = meter_params(0, 200, 0, 200);
  params[2].drop_yellow = 1'b1;
  params[3] = meter_params(0, 300, 0, 0);
  params[3].mark_red_en = 1'b1;
  // a sixty-fourth of a byte a nanosecond refills both ends of a 100 us wait alike
  params[4] = meter_params(16_384, 1000, 0, 1000);
  params[4].coupling = 1'b1;
  params[5] = meter_params(16_384, 1000, 0, 1000);
  for (int m = 0; m < METERS; m++) begin
    meter_write(m, params[m]);
    config_entry = '0;
    config_entry.meter_en = 1'b1;
    config_entry.meter = meter_t'(m);
    tsn_stream(stream_t'(60 + m), unicast_mac(32'hd00 + m), VID, port_mask_t'(1 << OUT_PORT),
               config_entry);
  end
  commit();

  // blind: 600 G, 400 G (committed empty), 401 Y, 200 R, 199 Y (excess empty), 60 R
  meter_frames(0, '{600, 400, 401, 200, 199, 60}, '{0, 0, 0, 0, 0, 0}, GAP_NS);
  // aware: a DEI frame is yellow with committed tokens left
  meter_frames(1, '{100, 1000, 500, 60, 60}, '{1, 0, 1, 0, 1}, GAP_NS);
  // drop on yellow
  meter_frames(2, '{200, 150, 50, 60}, '{0, 0, 0, 0}, GAP_NS);
  // mark all red: the first red frame turns every later one red
  meter_frames(3, '{200, 200, 60, 60}, '{0, 0, 0, 0}, GAP_NS);
  // coupled and uncoupled refill after 100 us
  meter_frames(4, '{1000, 1000}, '{0, 0}, GAP_NS);
  meter_frames(5, '{1000, 1000}, '{0, 0}, GAP_NS);
  wait_cycles(32_000);
  meter_frames(4, '{1000, 500, 200}, '{0, 0, 0}, GAP_NS);
  meter_frames(5, '{1000, 500}, '{0, 0}, GAP_NS);
  wait_drain();

  // a commit that writes meter 3 clears its flag and fills its buckets, meter 0 keeps its own
  meter_write(3, params[3]);
  commit();
  meter_frames(3, '{300, 60}, '{0, 0}, GAP_NS);
  meter_frames(0, '{60}, '{0}, GAP_NS);
  drain_and_check();

  for (int m = 0; m < METERS; m++) stream_counts(stream_t'(60 + m), words);
  check_equal("port 0 DROP_METER_RED", counters[IN_PORT][CNT_DROP_METER_RED], 14);
endtask

// tagged frames of one meter's stream, one at a time
task automatic meter_frames(input int unsigned meter, input int unsigned lengths[$],
                            input bit dei[$], input longint gap_ns);
  foreach (lengths[i]) begin
    bytes_t data;
    data = l2_frame(unicast_mac(32'hd00 + meter), TSN_TALKER, 1'b1, 30, 3, lengths[i], new_id());
    data[14][4] = dei[i];
    void'(send(0, data));
    wait_cycles(int'(gap_ns * 8 / 25));
  end
endtask
