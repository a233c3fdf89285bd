// two frames of one stream from two ports reach one meter in consecutive cycles; each round
// is built so that either order gives the same colors, and a third frame shows what the pair
// left in the buckets
task automatic test_meter_back_to_back();
  localparam int unsigned ROUNDS = 8;
  localparam int unsigned OUT_PORT = 2;
  localparam int unsigned PROBE_BYTES = 60;
  stream_cfg_t config_entry;
  meter_param_t params;
  int unsigned lengths[ROUNDS][2];
  logic [31:0] words[6];

  start_dut();
  for (int round = 0; round < ROUNDS; round++) begin
    lengths[round][0] = 64 + 40 * round;
    lengths[round][1] = lengths[round][0] + ((round % 2 == 1) ? 8 : 0);
    // even rounds: both green from the committed bucket; odd rounds: both yellow
    if (round % 2 == 0) params = meter_params(0, lengths[round][0] + lengths[round][1], 0, 0);
    else params = meter_params(0, 0, 0, lengths[round][0] + lengths[round][1]);
    params.color_aware = round % 4 == 3;
    meter_write(round, params);
    config_entry = '0;
    config_entry.meter_en = 1'b1;
    config_entry.meter = meter_t'(round);
    tsn_stream(stream_t'(80 + round), unicast_mac(32'he00 + round), 1, port_mask_t'(1 << OUT_PORT),
               config_entry);
  end
  commit();

  rx_full_rate[0] = 1'b1;
  rx_full_rate[1] = 1'b1;
  for (int round = 0; round < ROUNDS; round++) begin
    for (int port = 0; port < 2; port++) begin
      void'(send(port, l2_frame(unicast_mac(32'he00 + round), unicast_mac(32'he80 + port), 1'b0, '0,
                                '0, lengths[round][port], new_id())));
    end
    wait_sent();
    wait_cycles(600);
    void'(send(0, l2_frame(unicast_mac(32'he00 + round), unicast_mac(32'he80), 1'b0, '0, '0,
                           PROBE_BYTES, new_id())));
    wait_sent();
    wait_cycles(600);
  end
  drain_and_check();
  for (int round = 0; round < ROUNDS; round++) stream_counts(stream_t'(80 + round), words);
  check_equal("port 0 DROP_METER_RED", counters[0][CNT_DROP_METER_RED], CNT_W'(ROUNDS));
  check_equal("port 1 DROP_METER_RED", counters[1][CNT_DROP_METER_RED], 0);
endtask
