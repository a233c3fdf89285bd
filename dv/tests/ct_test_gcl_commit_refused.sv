// Every 1G port opens class 7 for the first 4 us of a 20 us cycle. Three commits are refused in
// turn: one for a 100 ns segment on port 3, one for 13 entries in a row without a segment on
// port 5, and one for a hold advance of 641 ns on port 6, each while port 4 stages a valid list
// that would move class 7 8 us into the cycle. After each refusal the commit never flips, and
// class 7 opens on the old boundaries of every port past the effective time it would have had.
// A valid commit then brings the staged lists of ports 3 to 5 into force.
function automatic ct_gcl refused_list(int unsigned kind);
  ct_gcl list;
  list = new(20_000, 0);
  list.add(GCL_SET_GATES, 8'h01, 8_000);
  case (kind)
    0: list.add(GCL_SET_GATES, 8'h80, 4_000);
    1: begin
      list.add(GCL_SET_GATES, 8'h81, 100);
      list.add(GCL_SET_GATES, 8'h80, 3_900);
    end
    2: begin
      list.add(GCL_SET_GATES, 8'h81, 128);
      list.add(GCL_SET_GATES, 8'h80, 3_872);
    end
    3: begin
      for (int i = 0; i < 13; i++) list.add(GCL_SET_GATES, 8'h02, 0);
      list.add(GCL_SET_GATES, 8'h80, 4_000);
    end
    default: begin
      list.add(GCL_SET_GATES, 8'h81, 128);
      for (int i = 0; i < 12; i++) list.add(GCL_SET_GATES, 8'h02, 0);
      list.add(GCL_SET_GATES, 8'h80, 3_872);
    end
  endcase
  list.add(GCL_SET_GATES, 8'h01, 8_000);
  return list;
endfunction

task automatic test_gcl_commit_refused();
  localparam longint CYCLE_NS = 20_000;
  localparam longint OPEN_NS = 4_000;
  localparam longint NEW_OPEN_AT = 8_000;
  localparam longint INTO_CYCLE_NS = 2_500;
  localparam longint AHEAD_NS = 30_000;
  localparam longint PROBE_LEAD_NS = 3_000;
  localparam int unsigned FIRST_PORT = 2;
  localparam int unsigned SHORT_PORT = 3;
  localparam int unsigned VALID_PORT = 4;
  localparam int unsigned EMPTY_PORT = 5;
  localparam int unsigned ADVANCE_PORT = 6;
  localparam int unsigned PROBE_SOURCE = 0;
  localparam int unsigned LOAD_SOURCE = 1;
  localparam int unsigned PROBES = 2;
  ct_gcl list;
  longint grid;
  longint boundary;
  longint effective;
  logic [APB_DW-1:0] count;
  logic [APB_DW-1:0] value;
  port_mask_t refused;
  string what;

  sched_start();
  list = new(CYCLE_NS, 0);
  list.add(GCL_SET_GATES, 8'h80, OPEN_NS);
  list.add(GCL_SET_GATES, 8'h01, CYCLE_NS - OPEN_NS);
  for (int port = FIRST_PORT; port < NUM_PORTS; port++) gcl_write(port, list);
  sched_commit_at(block_now + 20_000);
  grid = sched_effective_ns;
  u_apb.read_ok(REG_COMMIT_COUNT, count);

  for (int round = 0; round < 4; round++) begin
    int unsigned probe[NUM_PORTS][PROBES];
    longint opening[NUM_PORTS][PROBES];

    // stage the changes of this round
    case (round)
      0: begin
        gcl_write(SHORT_PORT, refused_list(1));
        gcl_write(VALID_PORT, refused_list(0));
        refused = port_mask_t'(1) << SHORT_PORT;
        what = "100 ns segment";
      end
      1: begin
        gcl_write(SHORT_PORT, refused_list(2));
        gcl_write(EMPTY_PORT, refused_list(3));
        refused = port_mask_t'(1) << EMPTY_PORT;
        what = "13 entries without a segment";
      end
      2: begin
        gcl_write(EMPTY_PORT, refused_list(4));
        hold_advance_write(ADVANCE_PORT, 641, 0);
        refused = port_mask_t'(1) << ADVANCE_PORT;
        what = "hold advance of 641 ns";
      end
      default: begin
        hold_advance_write(ADVANCE_PORT, 100, 0);
        refused = '0;
        what = "valid commit";
      end
    endcase
    for (int unsigned kind = 0; kind < 5; kind++) begin
      if (ct_window::refused(refused_list(kind)) != (kind == 1 || kind == 3)) begin
        tb_error($sformatf("model: list %0d %s", kind,
                           ct_window::refused(refused_list(kind)) ? "refused" : "accepted"));
      end
    end
    for (int port = FIRST_PORT; port < NUM_PORTS; port++) begin
      void'(sched_send(LOAD_SOURCE, port, 0, 300));
      void'(sched_send(LOAD_SOURCE, port, 0, 1000));
    end

    // the effective time falls 2.5 us into an old cycle, inside the class 7 window
    boundary = grid + ((block_now + AHEAD_NS - grid) / CYCLE_NS + 1) * CYCLE_NS;
    effective = boundary + INTO_CYCLE_NS;
    if (refused != 0) begin
      sched_arm_refused(effective, refused, round == 2, what);
      u_apb.read_ok(REG_STATUS, value);
      if (value[1]) tb_error($sformatf("%s: STATUS %08x still armed", what, value));
    end else begin
      sched_arm(effective, 0);
      u_apb.read_ok(REG_COMMIT_STATUS, value);
      if (value != 32'h1) tb_error($sformatf("%s: COMMIT_STATUS %08x, expected armed alone", what,
                                             value));
    end

    // class 7 probes for the first two openings after the effective time
    for (int port = FIRST_PORT; port < NUM_PORTS; port++) begin
      bit moved;
      moved = refused == 0 && port >= SHORT_PORT && port <= EMPTY_PORT;
      for (int k = 0; k < PROBES; k++) begin
        opening[port][k] = moved ? effective + NEW_OPEN_AT + longint'(k) * CYCLE_NS :
            boundary + (longint'(k) + 1) * CYCLE_NS;
      end
    end
    for (int k = 0; k < PROBES; k++) begin
      longint earliest;
      earliest = SCHED_NEVER_NS;
      for (int port = FIRST_PORT; port < NUM_PORTS; port++) begin
        if (opening[port][k] < earliest) earliest = opening[port][k];
      end
      wait_until_ns(earliest - PROBE_LEAD_NS);
      for (int port = FIRST_PORT; port < NUM_PORTS; port++) begin
        probe[port][k] = sched_send(PROBE_SOURCE, port, 7, 200);
      end
    end
    wait_until_ns(boundary + (longint'(PROBES) + 1) * CYCLE_NS);
    sched_check_all_starts();
    for (int port = FIRST_PORT; port < NUM_PORTS; port++) begin
      for (int k = 0; k < PROBES; k++) begin
        sched_expect_first(probe[port][k], opening[port][k], $sformatf("%s port %0d opening %0d",
                                                                       what, port, k));
      end
    end

    // no flip for a refusal, one for the valid commit
    u_apb.read_ok(REG_COMMIT_COUNT, value);
    if (value != count + ((refused == 0) ? 1 : 0)) begin
      tb_error($sformatf("%s: COMMIT_COUNT %0d, was %0d", what, value, count));
    end
    u_apb.read_ok(REG_PORT_BASE + 16'(VALID_PORT) * REG_PORT_STRIDE + REG_OPER_OFFSET +
                  REG_PORT_GCL_LEN, value);
    if (value != ((refused == 0) ? 3 : 2)) begin
      tb_error($sformatf("%s: operational PORT_GCL_LEN of port %0d is %0d", what, VALID_PORT,
                         value));
    end
    if (refused == 0) sched_commit_done();
  end

  sched_drain(400_000);
  sched_report();
endtask
