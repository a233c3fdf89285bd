// Classes 0 to 3 are preemptable. Their window is sized for one long frame, which is still on
// tx_p when hold_o rises 640 ns ahead of the set-and-hold entry that opens express class 7. The
// merge sublayer holds that frame and the express frames start at the opening.
task automatic test_gcl_hold_express_open();
  localparam int unsigned TARGET = 2;
  localparam int unsigned SOURCE = 0;
  localparam longint CYCLE_NS = 100_000;
  localparam longint PREEMPT_AT = 47_600;
  localparam longint PREEMPT_NS = 60_000;
  localparam int unsigned PREEMPT_BYTES = 1500;
  localparam int unsigned HOLD_ADV_NS = 640;
  localparam int unsigned REL_ADV_NS = 500;
  localparam int unsigned CYCLES = 6;
  ct_gcl list;
  int unsigned express[CYCLES];
  int unsigned preempt[CYCLES];
  int unsigned held;
  longint unsigned first_cycle;
  longint unsigned hold_rise;

  sched_start();
  u_apb.port_write(TARGET, REG_PORT_PREEMPT, 32'h0f);
  hold_advance_write(TARGET, HOLD_ADV_NS, REL_ADV_NS);
  list = new(CYCLE_NS, 0);
  list.add(GCL_SET_AND_RELEASE, 8'h00, PREEMPT_AT);
  list.add(GCL_SET_GATES, 8'h0f, PREEMPT_NS - PREEMPT_AT);
  list.add(GCL_SET_AND_HOLD, 8'h80, CYCLE_NS - PREEMPT_NS);
  gcl_write(TARGET, list);
  sched_commit_at(block_now + 20_000);
  first_cycle = cycle_at(sched_effective_ns);

  // one preemptable frame a cycle ends after hold rises, express frames wait for their entry
  for (int c = 0; c < CYCLES; c++) begin
    wait_until_ns(sched_effective_ns + c * CYCLE_NS + 5_000);
    preempt[c] = sched_send(SOURCE, TARGET, c % 4, PREEMPT_BYTES);
    express[c] = sched_send(SOURCE, TARGET, 7, 300);
    void'(sched_send(SOURCE, TARGET, 7, 800));
    wait_until_ns(sched_effective_ns + (64'(c) + 1) * CYCLE_NS + 2_000);
    sched_check_starts(TARGET);
    sched_expect_first(preempt[c], sched_effective_ns + c * CYCLE_NS + PREEMPT_AT,
                       $sformatf("cycle %0d preemptable", c));
    sched_expect_first(express[c], sched_effective_ns + c * CYCLE_NS + PREEMPT_NS,
                       $sformatf("cycle %0d express", c));
  end
  void'(sched_check_hold(TARGET, first_cycle, block_cycle - 4));

  // a preemptable frame on the wire when hold rose was held mid-frame
  held = 0;
  foreach (hold_edges[TARGET][i]) begin
    if (!hold_edges[TARGET][i].value) continue;
    hold_rise = hold_edges[TARGET][i].cycle;
    foreach (tx_events[TARGET][j]) begin
      if (tx_events[TARGET][j].stream && tx_events[TARGET][j].first_cycle < hold_rise &&
          tx_events[TARGET][j].last_cycle > hold_rise)
        held++;
    end
  end
  $display("preemptable frames held mid-frame: %0d, express frames inside them: %0d", held,
           preempt_count[TARGET]);
  if (held < CYCLES || preempt_count[TARGET] < CYCLES) begin
    tb_error($sformatf("%0d preemptable frames held, %0d express frames inside them, %0d expected",
                       held, preempt_count[TARGET], CYCLES));
  end
  sched_drain(400_000);
  sched_report();
endtask
