// A commit time in the past rolls to a later boundary of COMMIT_CYCLE. The old lists reach it
// 4,321 ns into a cycle: an extension of 6,000 ns (even ports) stretches the previous cycle and
// one of 2,000 ns (odd ports) cuts the cycle in progress. A second commit known too late for the
// stretch decision cuts on every port. Port 6 has one more entry, a set-and-hold that closes
// class 7 and starts at the cycle time. It never forms a segment, so the stretched cycle keeps
// classes 4 to 7 open until the effective time and hold_o stays low.
task automatic test_gcl_past_commit_extension();
  localparam longint CYCLE_NS = 10_000;
  localparam longint SEGMENT_NS = 2_000;
  localparam longint INTO_CYCLE_NS = 4_321;
  localparam logic [NUM_TC-1:0] GATES[5] = '{8'h01, 8'h02, 8'h04, 8'h08, 8'hf0};
  localparam int unsigned FRAMES = 8;
  localparam int unsigned PAST_END_PORT = 6;
  ct_gcl list;
  longint grid;
  longint target;
  longint cycle_ns;
  longint back;
  longint last_start;
  longint unsigned opened;
  longint unsigned first_cycle;

  sched_start();
  grid = block_now + 20_000;
  for (int round = 0; round < 3; round++) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      list = new(CYCLE_NS, (port % 2 == 0) ? 6_000 : 2_000);
      for (int i = 0; i < 5; i++) list.add(GCL_SET_GATES, GATES[(i+3*round)%5], SEGMENT_NS);
      if (port == PAST_END_PORT) list.add(GCL_SET_AND_HOLD, 8'h01, SEGMENT_NS);
      gcl_write(port, list);
    end
    if (round == 0) begin
      sched_commit_at(grid);
      first_cycle = cycle_at(grid);
      continue;
    end

    // the classes checked below stay backlogged over the change
    for (int port = 0; port < NUM_PORTS; port++) begin
      int unsigned source;
      source = (port < 2) ? port ^ 1 : port % 2;
      for (int j = 0; j < FRAMES; j++) begin
        if (round == 1) begin
          void'(sched_send(source, port, 0, (port < 2) ? 1504 : 154));
          void'(sched_send(source, port, 7, (port < 2) ? 1504 : 154));
        end else begin
          void'(sched_send(source, port, 3, (port < 2) ? 1504 : 154));
        end
      end
    end
    if (round == 2) wait_until_ns(block_now + 15_000);

    // the same offset into an old cycle, far ahead (round 1) or too near (round 2)
    target = grid + ((block_now + ((round == 1) ? 40_000 : 12_000) - grid) / CYCLE_NS) * CYCLE_NS
        + INTO_CYCLE_NS;
    // COMMIT_TIME is unsigned, so the past time goes at most back to zero
    cycle_ns = (round == 1) ? 50_000 : 20_000;
    back = target / cycle_ns;
    if (back > 5) back = 5;
    if (back == 0) begin
      tb_error($sformatf("round %0d: no commit time in the past before %0d", round, target));
      break;
    end
    sched_arm(target - back * cycle_ns, cycle_ns);
    if (sched_effective_ns != target) begin
      tb_error($sformatf("round %0d: effective time %0d, intended %0d", round, sched_effective_ns,
                         target));
    end
    wait_until_ns(target + 3 * CYCLE_NS);
    sched_check_all_starts();

    // a cut cycle opens class 0 again at its start, a stretched one keeps classes 4 to 7 open
    last_start = target - INTO_CYCLE_NS;
    opened = cycle_at(last_start);
    for (int port = 0; port < NUM_PORTS; port++) begin
      bit expect_stretch;
      int unsigned tc;
      expect_stretch = (round == 1) && (port % 2 == 0);
      if (sched_stretched[port] != expect_stretch) begin
        tb_error($sformatf("round %0d port %0d: the model predicts %s", round, port,
                           sched_stretched[port] ? "a stretch" : "a cut"));
      end
      tc = expect_stretch ? 7 : GATES[(3*(round-1))%5] == 8'h01 ? 0 : 3;
      foreach (sched_by_class[port][tc][i]) begin
        ct_tb_tx_event e;
        e = sched_by_class[port][tc][i];
        if (e.valid_cycle < opened) continue;
        if (expect_stretch) begin
          if (e.valid_cycle >= cycle_at(target)) begin
            tb_error($sformatf("port %0d: class 7 idle through the stretched cycle", port));
          end
        end else begin
          sched_expect_first(e.id, last_start, $sformatf("round %0d port %0d cut", round, port));
        end
        break;
      end
    end
    if (round == 1 && sched_check_hold(PAST_END_PORT, first_cycle, block_cycle - 4) == 0) begin
      tb_error($sformatf("port %0d: no cycle of hold_o compared", PAST_END_PORT));
    end
    grid = target;
    sched_commit_done();
  end
  sched_drain(400_000);
  sched_report();
endtask
