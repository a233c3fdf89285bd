module tb_gcl_tables;
  import ct_pkg::*;

  localparam int unsigned CLK_HALF_NS = 2;
  localparam int unsigned NUM_ENTRIES = NUM_PORTS * GCL_DEPTH;
  localparam int unsigned ENTRY_W = $bits(gcl_entry_t);
  localparam int unsigned TIMEOUT = 2000;
  localparam int unsigned CHECK_LIMIT = 800;
  localparam longint MIN_SEGMENT_NS = 128;
  localparam int unsigned MAX_EMPTY_RUN = 12;
  localparam longint RUN_MAX = (longint'(1) << GCL_RUN_W) - 1;

  typedef gcl_run_t [NUM_TC-1:0] runs_t;

  typedef enum int {
    READ_OPER,
    READ_ADMIN,
    SWEEP_ADMIN
  } read_mode_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ver = 1'b0;
  logic req_valid = 1'b0;
  tbl_req_t req = '0;
  logic req_ready;
  logic rsp_valid;
  tbl_rsp_t rsp;
  logic sync_req = 1'b0;
  logic sync_done;
  logic [NUM_PORTS-1:0] rd_en = '0;
  logic [NUM_PORTS-1:0] rd_bank = '0;
  logic [NUM_PORTS-1:0][GCL_AW-1:0] rd_addr = '0;
  gcl_word_t [NUM_PORTS-1:0] rd_data;
  logic check = 1'b0;
  logic cancel = 1'b0;
  sched_cfg_t [1:0][NUM_PORTS-1:0] sched = '0;
  logic [NUM_PORTS-1:0] sched_written = '0;
  logic [NUM_PORTS-1:0] check_busy;
  logic refuse;
  port_mask_t refuse_ports;
  logic [NUM_PORTS-1:0] written;
  logic init_done;
  int unsigned cycle = 0;

  always #(CLK_HALF_NS) clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  ct_gcl_tables dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ver_i           (ver),
      .req_valid_i     (req_valid),
      .req_i           (req),
      .req_ready_o     (req_ready),
      .rsp_valid_o     (rsp_valid),
      .rsp_o           (rsp),
      .sync_req_i      (sync_req),
      .sync_done_o     (sync_done),
      .rd_en_i         (rd_en),
      .rd_bank_i       (rd_bank),
      .rd_addr_i       (rd_addr),
      .rd_data_o       (rd_data),
      .check_i         (check),
      .cancel_i        (cancel),
      .sched_cfg_bank_i(sched),
      .sched_written_i (sched_written),
      .check_busy_o    (check_busy),
      .refuse_o        (refuse),
      .refuse_ports_o  (refuse_ports),
      .written_o       (written),
      .init_done_o     (init_done)
  );

  // words of both banks, with a flag for each word whose runs are known
  gcl_word_t model[2][NUM_ENTRIES];
  bit known[2][NUM_ENTRIES];
  logic [NUM_PORTS-1:0] model_written = '0;
  int unsigned seed;
  int errors = 0;
  int reads = 0;
  int engine_reads = 0;
  int run_reads = 0;
  int syncs = 0;
  int checks = 0;
  int refusals = 0;
  int cancels = 0;
  int worst_check = 0;
  bit engines_on = 1'b0;
  bit syncing = 1'b0;
  read_mode_e read_mode[NUM_PORTS];
  int sweep_addr[NUM_PORTS];
  logic [NUM_PORTS-1:0] expect_rd = '0;
  logic [NUM_PORTS-1:0][GCL_AW-1:0] expect_addr;
  logic [NUM_PORTS-1:0] expect_bank;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR @%0t: %s", $time, what);
  endtask

  function automatic int unsigned slot(int unsigned port, int unsigned index);
    return port * GCL_DEPTH + index;
  endfunction

  // List engines read the operational bank at random and are checked a cycle later. A port
  // can also read its admin bank, at random to contend with the check or as a sweep. The
  // entry always has to match, the runs when they are known.
  always @(negedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (expect_rd[port]) begin
        gcl_word_t want;
        int unsigned index;
        index = slot(port, int'(expect_addr[port]));
        want = model[expect_bank[port]][index];
        engine_reads++;
        if (rd_data[port].entry !== want.entry
            || (known[expect_bank[port]][index] && rd_data[port].run !== want.run)) begin
          fail($sformatf("port %0d engine read %h, expected %h (bank %0d entry %0d, sync %0d)",
                         port, rd_data[port], want, expect_bank[port], expect_addr[port],
                         syncing));
        end else if (known[expect_bank[port]][index] && want.run != '0) begin
          run_reads++;
        end
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic enable;
      logic bank;
      logic [GCL_AW-1:0] addr;
      enable = engines_on && ($urandom % 3 == 0);
      bank = ver;
      addr = GCL_AW'($urandom);
      if (read_mode[port] == READ_ADMIN) begin
        bank = !ver;
      end else if (read_mode[port] == SWEEP_ADMIN) begin
        enable = (sweep_addr[port] < GCL_DEPTH);
        bank = !ver;
        addr = GCL_AW'(sweep_addr[port]);
        sweep_addr[port]++;
      end
      rd_en[port] = enable;
      rd_bank[port] = bank;
      rd_addr[port] = addr;
      expect_rd[port] = enable;
      expect_addr[port] = addr;
      expect_bank[port] = bank;
    end
  end

  task automatic command(tbl_op_e op, logic view, int index, gcl_entry_t entry,
                         output tbl_rsp_t result);
    int waited;
    @(negedge clk);
    req = '0;
    req.tbl = TBL_GCL;
    req.op = op;
    req.view = view;
    req.index = TBL_INDEX_W'(index);
    req.data = tbl_data_t'(entry);
    req_valid = 1'b1;
    waited = 0;
    while (!req_ready && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    @(negedge clk);
    req_valid = 1'b0;
    waited = 0;
    while (!rsp_valid && waited < TIMEOUT) begin
      @(posedge clk);
      #1;
      waited++;
    end
    if (waited >= TIMEOUT) fail("command timed out");
    result = rsp;
  endtask

  task automatic write_entry(int unsigned port, int unsigned index, gcl_entry_t entry);
    tbl_rsp_t result;
    command(TOP_WRITE, 1'b0, int'(slot(port, index)), entry, result);
    if (result.status != TST_OK) fail($sformatf("write status %0d", result.status));
    model[!ver][slot(port, index)] = '{run: '0, entry: entry};
    known[!ver][slot(port, index)] = 1'b1;
    model_written[port] = 1'b1;
  endtask

  task automatic check_command();
    tbl_rsp_t result;
    tbl_op_e op;
    logic view;
    int index;
    gcl_entry_t entry;
    op = ($urandom % 10 == 0) ? tbl_op_e'($urandom % 6) : (($urandom % 2) ? TOP_WRITE : TOP_READ);
    view = 1'($urandom);
    index = ($urandom % 20 == 0) ? NUM_ENTRIES + int'($urandom % 100) : int'($urandom % NUM_ENTRIES);
    entry = gcl_entry_t'({$urandom, $urandom});
    command(op, view, index, entry, result);
    if (!(op inside {TOP_READ, TOP_WRITE})) begin
      if (result.status != TST_BAD_OP) fail($sformatf("op %0d status %0d", op, result.status));
    end else if (index >= NUM_ENTRIES) begin
      if (result.status != TST_BAD_INDEX) fail($sformatf("index %0d status %0d", index, result.status));
    end else if (result.status != TST_OK) begin
      fail($sformatf("status %0d", result.status));
    end else if (op == TOP_WRITE) begin
      model[!ver][index] = '{run: '0, entry: entry};
      known[!ver][index] = 1'b1;
      model_written[index/GCL_DEPTH] = 1'b1;
    end else begin
      reads++;
      if (result.data[ENTRY_W-1:0] !== model[view ? ver : !ver][index].entry
          || result.data[TBL_DATA_W-1] !== 1'b1
          || result.data[TBL_DATA_W-2:ENTRY_W] !== '0) begin
        fail($sformatf("read %0d view %0d: %h, expected %h", index, view,
                       result.data[ENTRY_W-1:0], model[view ? ver : !ver][index].entry));
      end
    end
    if (result.index != TBL_INDEX_W'(index)) fail("result index");
    if (written !== model_written) fail($sformatf("written %b, expected %b", written, model_written));
  endtask

  // a flip, then the sync that makes the admin bank equal to the operational one
  task automatic commit();
    int waited;
    @(negedge clk);
    ver = !ver;
    repeat (3) @(negedge clk);
    sync_req = 1'b1;
    syncing = 1'b1;
    @(negedge clk);
    sync_req = 1'b0;
    waited = 0;
    while (!sync_done && waited < 4 * GCL_DEPTH) begin
      @(negedge clk);
      if (req_ready && !sync_done) fail("command accepted during the sync");
      waited++;
    end
    if (!sync_done) fail("sync did not end");
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      model[!ver][index] = model[ver][index];
      known[!ver][index] = known[ver][index];
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      sched[!ver][port] = sched[ver][port];
    end
    model_written = '0;
    sched_written = '0;
    syncing = 1'b0;
    syncs++;
    @(negedge clk);
    if (written !== '0) fail("written flags kept after the sync");
  endtask

  // Expected result of the check of a port's admin list, computed segment by segment as the
  // timeline defines them. Returns 1 when the list is refused.
  function automatic bit expect_check(int unsigned port, output runs_t runs[GCL_DEPTH]);
    longint cycle_ns;
    longint offset;
    longint dur[GCL_DEPTH];
    int unsigned count;
    int unsigned reads_to_end;
    int unsigned empty;
    int unsigned longest_empty;
    bit refused;
    count = (int'(sched[!ver][port].gcl_len) > GCL_DEPTH) ? GCL_DEPTH : sched[!ver][port].gcl_len;
    cycle_ns = longint'(sched[!ver][port].cycle_time);
    offset = 0;
    reads_to_end = 0;
    for (int i = 0; i < count; i++) begin
      longint interval;
      longint stop;
      interval = longint'(model[!ver][slot(port, i)].entry.interval);
      stop = (i == count - 1) ? cycle_ns : ((offset + interval < cycle_ns) ? offset + interval
                                                                           : cycle_ns);
      dur[i] = (stop > offset) ? stop - offset : 0;
      if (reads_to_end == 0 && (i == count - 1 || offset + interval >= cycle_ns)) begin
        reads_to_end = i + 1;
      end
      offset += interval;
    end

    refused = 1'b0;
    for (int i = 0; i < count; i++) begin
      if (dur[i] > 0 && dur[i] < MIN_SEGMENT_NS) refused = 1'b1;
    end

    // empty entries in a row among those the engine reads, going round the cycle twice
    empty = 0;
    longest_empty = 0;
    for (int step = 0; step < 2 * reads_to_end; step++) begin
      if (dur[step%reads_to_end] == 0) begin
        empty++;
        if (empty > longest_empty) longest_empty = empty;
      end else begin
        empty = 0;
      end
    end
    if (longest_empty > MAX_EMPTY_RUN) refused = 1'b1;

    for (int i = 0; i < count; i++) begin
      for (int tc = 0; tc < NUM_TC; tc++) begin
        longint sum;
        sum = 0;
        for (int k = i + 1; k < count; k++) begin
          if (dur[k] == 0) continue;
          if (!model[!ver][slot(port, k)].entry.gates[tc]) break;
          sum += dur[k];
        end
        runs[i][tc] = gcl_run_t'((sum > RUN_MAX) ? RUN_MAX : sum);
      end
    end
    return refused;
  endfunction

  task automatic set_list_regs(int unsigned port, int unsigned len, longint unsigned cycle_ns,
                               bit mark_written);
    sched[!ver][port].gcl_len = GCL_LEN_W'(len);
    sched[!ver][port].cycle_time = 32'(cycle_ns);
    if (mark_written) sched_written[port] = 1'b1;
  endtask


  task automatic sweep_admin(port_mask_t ports);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (ports[port]) begin
        sweep_addr[port] = 0;
        read_mode[port]  = SWEEP_ADMIN;
      end
    end
    repeat (GCL_DEPTH + 4) @(negedge clk);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (ports[port]) read_mode[port] = READ_OPER;
    end
    @(negedge clk);
  endtask

  // The check as an ARM starts it, with an optional CANCEL after a number of cycles and
  // optional reads of the admin banks by the engines. Returns the ports it refused.
  task automatic run_check(int cancel_after, bit contend, output port_mask_t refused);
    port_mask_t want;
    port_mask_t expect_refused;
    runs_t runs[NUM_PORTS][GCL_DEPTH];
    int unsigned count[NUM_PORTS];
    int start;
    int busy_end;
    int refuse_seen;
    port_mask_t refuse_got;
    bit stopped;

    for (int port = 0; port < NUM_PORTS; port++) begin
      runs_t port_runs[GCL_DEPTH];
      want[port] = (model_written[port] || sched_written[port])
          && sched[!ver][port].gcl_len != '0 && sched[!ver][port].cycle_time != '0;
      count[port] = (int'(sched[!ver][port].gcl_len) > GCL_DEPTH) ? GCL_DEPTH
                                                                   : sched[!ver][port].gcl_len;
      expect_refused[port] = want[port] && expect_check(port, port_runs);
      runs[port] = port_runs;
      if (contend && want[port]) read_mode[port] = READ_ADMIN;
    end

    // runs of a list under check are in flux until it ends
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (want[port]) begin
        for (int i = 0; i < count[port]; i++) known[!ver][slot(port, i)] = 1'b0;
      end
    end

    @(negedge clk);
    check = 1'b1;
    start = cycle;
    @(negedge clk);
    check = 1'b0;
    busy_end = -1;
    refuse_seen = -1;
    refuse_got = '0;
    stopped = 1'b0;
    if (check_busy !== want) fail($sformatf("busy %b after the check started, expected %b",
                                            check_busy, want));
    while (busy_end < 0 && cycle - start < 3 * CHECK_LIMIT) begin
      if (refuse) begin
        if (refuse_seen >= 0) fail("second refusal");
        refuse_seen = cycle;
        refuse_got = refuse_ports;
        if (check_busy !== want) fail($sformatf("busy %b at the refusal, expected %b",
                                                check_busy, want));
      end
      if (check_busy == '0) begin
        busy_end = cycle;
      end else if (check_busy !== want) begin
        fail($sformatf("busy %b during the check, expected %b", check_busy, want));
      end
      if (cancel_after >= 0 && int'(cycle) - start == cancel_after && check_busy != '0
          && refuse_seen < 0) begin
        cancel = 1'b1;
        stopped = 1'b1;
        @(negedge clk);
        cancel = 1'b0;
        if (check_busy !== '0) fail("busy after a cancel");
        if (refuse) fail("refusal after a cancel");
        continue;
      end
      @(negedge clk);
    end
    // reads of the admin banks end before the model takes the new runs
    for (int port = 0; port < NUM_PORTS; port++) read_mode[port] = READ_OPER;
    repeat (2) @(negedge clk);
    if (busy_end < 0) fail("check did not end");
    checks++;

    if (stopped) begin
      cancels++;
      refused = '0;
    end else if (expect_refused != '0) begin
      refusals++;
      refused = refuse_got;
      if (refuse_seen < 0 || refuse_got !== expect_refused) begin
        fail($sformatf("refused ports %b, expected %b", refuse_got, expect_refused));
      end else if (busy_end != refuse_seen + 1) begin
        fail("busy kept after the refusal");
      end
    end else begin
      refused = '0;
      if (refuse_seen >= 0) fail($sformatf("refused ports %b, none expected", refuse_got));
      if (!contend) begin
        if (busy_end - start > CHECK_LIMIT) begin
          fail($sformatf("check took %0d cycles", busy_end - start));
        end
        if (busy_end - start > worst_check) worst_check = busy_end - start;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!want[port]) continue;
        for (int i = 0; i < count[port]; i++) begin
          model[!ver][slot(port, i)].run = runs[port][i];
          known[!ver][slot(port, i)] = 1'b1;
        end
      end
      sweep_admin(want);
    end
  endtask

  // Loading a list and running a check are served by one process, so that their code is
  // built once rather than at every call.
  typedef enum int {
    JOB_LOAD,
    JOB_CHECK
  } job_e;

  bit job_busy = 1'b0;
  job_e job_kind;
  int unsigned job_port;
  gcl_entry_t job_entries[$];
  longint unsigned job_cycle;
  int job_cancel_after;
  bit job_contend;
  port_mask_t job_refused;

  initial begin
    forever begin
      wait (job_busy);
      if (job_kind == JOB_LOAD) begin
        foreach (job_entries[i]) write_entry(job_port, i, job_entries[i]);
        set_list_regs(job_port, job_entries.size(), job_cycle, 1'b0);
      end else begin
        run_check(job_cancel_after, job_contend, job_refused);
      end
      job_busy = 1'b0;
    end
  end

  task automatic load_list(int unsigned port, gcl_entry_t entries[$], longint unsigned cycle_ns);
    job_kind = JOB_LOAD;
    job_port = port;
    job_entries = entries;
    job_cycle = cycle_ns;
    job_busy = 1'b1;
    wait (!job_busy);
  endtask

  task automatic check_lists(int cancel_after, bit contend, output port_mask_t refused);
    job_kind = JOB_CHECK;
    job_cancel_after = cancel_after;
    job_contend = contend;
    job_busy = 1'b1;
    wait (!job_busy);
    refused = job_refused;
  endtask

  // a refused list is taken out of the next checks by a length of 0
  task automatic drop_refused(port_mask_t refused);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (refused[port]) sched[!ver][port].gcl_len = '0;
    end
  endtask

  task automatic expect_check_result(int cancel_after, bit contend, port_mask_t expected,
                                     string name);
    port_mask_t refused;
    check_lists(cancel_after, contend, refused);
    if (refused !== expected) fail($sformatf("%s: refused %b, expected %b", name, refused,
                                             expected));
    drop_refused(refused);
  endtask

  function automatic gcl_entry_t make_entry(logic [31:0] interval, logic [NUM_TC-1:0] gates);
    return '{op: gcl_op_e'($urandom % 3), gates: gates, interval: interval};
  endfunction

  // directed lists, each loaded on one port, checked and committed
  task automatic test_directed();
    gcl_entry_t list[$];
    int unsigned port;
    longint unsigned sum;

    // one entry, and one entry whose cycle is below the shortest segment
    port = 2;
    list = {make_entry(32'd300, 8'h5a)};
    load_list(port, list, 1000);
    expect_check_result(-1, 0, '0, "one entry");
    list = {make_entry(32'd50, 8'hff)};
    load_list(port, list, 100);
    expect_check_result(-1, 0, 8'h04, "one short cycle");

    // 256 entries, run to the cycle end, random gates
    port = 5;
    list = {};
    sum = 0;
    for (int i = 0; i < GCL_DEPTH; i++) begin
      list.push_back(make_entry(32'(128 + $urandom % 900), 8'($urandom | $urandom)));
      sum += list[i].interval;
    end
    load_list(port, list, sum);
    expect_check_result(-1, 0, '0, "256 entries");

    // a length above 256 acts as 256, and the last entry is stretched to the cycle end
    set_list_regs(port, 300, sum + 5000, 1'b0);
    expect_check_result(-1, 0, '0, "length above 256");

    // long intervals saturate the runs, offsets pass 2^32
    list = {};
    for (int i = 0; i < 40; i++) begin
      list.push_back(make_entry((i % 7 == 3) ? 32'hffff_fff0 : 32'd150_000,
                                (i % 11 == 5) ? 8'h0f : 8'hff));
    end
    load_list(port, list, 32'hffff_ffff);
    expect_check_result(-1, 0, '0, "saturation");
    list = {make_entry(32'hffff_0000, 8'h01), make_entry(32'hffff_ffff, 8'h03),
            make_entry(32'hffff_ffff, 8'h07)};
    load_list(port, list, 32'hffff_ffff);
    expect_check_result(-1, 0, '0, "wide offsets");

    // entries past the cycle end, with a cut that leaves a long and a short last segment
    port = 0;
    list = {};
    for (int i = 0; i < 20; i++) list.push_back(make_entry(32'd1000, 8'($urandom)));
    list[7].interval = 0;
    load_list(port, list, 5500);
    expect_check_result(-1, 0, '0, "past the cycle end");
    set_list_regs(port, 20, 5050, 1'b0);
    expect_check_result(-1, 0, 8'h01, "cut segment below 128");
    set_list_regs(port, 20, 6000, 1'b0);
    expect_check_result(-1, 0, '0, "entry ending at the cycle end");

    // a short segment inside the list, and one of exactly 128 ns
    list[3].interval = 127;
    load_list(port, list, 20_000);
    expect_check_result(-1, 0, 8'h01, "segment below 128");
    list[3].interval = 128;
    load_list(port, list, 20_000);
    expect_check_result(-1, 0, '0, "segment of 128");

    // empty entries: 12 in a row pass, 13 do not, and unread empty entries after the cycle
    // end do not join the leading ones
    port = 7;
    list = {};
    for (int i = 0; i < 40; i++) list.push_back(make_entry(32'd500, 8'($urandom)));
    for (int i = 10; i < 22; i++) list[i].interval = 0;
    load_list(port, list, 40 * 500);
    expect_check_result(-1, 0, '0, "12 empty entries");
    list[22].interval = 0;
    load_list(port, list, 40 * 500);
    expect_check_result(-1, 0, 8'h80, "13 empty entries");
    list = {};
    for (int i = 0; i < 60; i++) list.push_back(make_entry(32'd0, 8'($urandom)));
    for (int i = 10; i < 30; i++) list[i].interval = 400;
    load_list(port, list, 20 * 400);
    expect_check_result(-1, 0, '0, "10 leading empty entries");
    for (int i = 9; i < 60; i++) list[i].interval = 0;
    list[13].interval = 8000;
    load_list(port, list, 8000);
    expect_check_result(-1, 0, 8'h80, "13 leading empty entries");
    list = {};
    for (int i = 0; i < 30; i++) list.push_back(make_entry(32'd0, 8'($urandom)));
    list[8].interval = 3000;
    list[29].interval = 3000;
    load_list(port, list, 10_000);
    expect_check_result(-1, 0, 8'h80, "20 empty entries before the last");
    list[20].interval = 500;
    load_list(port, list, 10_000);
    expect_check_result(-1, 0, '0, "empty entries broken up");
    commit();
  endtask

  // several ports at once: refusals name only their ports, a list written only through its
  // registers is checked, lists of length or cycle 0 are not
  task automatic test_ports();
    gcl_entry_t list[$];
    port_mask_t refused;
    list = {};
    for (int i = 0; i < 100; i++) list.push_back(make_entry(32'd700, 8'($urandom)));
    load_list(1, list, 70_000);
    load_list(3, list, 50_000);
    list[50].interval = 60;
    load_list(4, list, 70_000);
    load_list(6, list, 70_000);
    set_list_regs(6, 0, 70_000, 1'b0);
    set_list_regs(2, 1, 0, 1'b1);
    expect_check_result(-1, 0, 8'h10, "one port refused");
    list[50].interval = 700;
    write_entry(4, 50, list[50]);
    expect_check_result(-1, 0, '0, "all ports accepted");
    commit();

    // registers alone: the synced entries are checked against a new cycle time
    set_list_regs(3, 100, 30_000, 1'b1);
    expect_check_result(-1, 0, '0, "registers written");
    set_list_regs(1, 100, 69_300 + 50, 1'b1);
    expect_check_result(-1, 0, 8'h02, "registers written, short stretch");
    set_list_regs(1, 100, 70_000, 1'b1);
    expect_check_result(-1, 1, '0, "engines on the admin banks");
    commit();
  endtask

  // a CANCEL during each pass, and a READ of a bank under check
  task automatic test_cancel_and_read();
    gcl_entry_t list[$];
    port_mask_t refused;
    tbl_rsp_t result;
    int busy_end;
    int start;
    list = {};
    for (int i = 0; i < GCL_DEPTH; i++) list.push_back(make_entry(32'd1000, 8'($urandom)));
    load_list(6, list, 256_000);
    expect_check_result(1, 0, '0, "cancel in the first cycle");
    expect_check_result(100, 0, '0, "cancel in the forward pass");
    expect_check_result(259, 0, '0, "cancel between the passes");
    expect_check_result(500, 0, '0, "cancel in the backward pass");
    expect_check_result(-1, 0, '0, "check after a cancel");

    // a READ of the admin view waits for the check, one of the operational view does not
    fork
      check_lists(-1, 0, refused);
      begin
        repeat (20) @(negedge clk);
        start = cycle;
        command(TOP_READ, 1'b1, int'(slot(6, 17)), '0, result);
        if (check_busy[6] !== 1'b1) fail("operational read waited for the check");
        if (result.data[ENTRY_W-1:0] !== model[ver][slot(6, 17)].entry) fail("operational read");
        command(TOP_READ, 1'b0, int'(slot(6, 200)), '0, result);
        busy_end = cycle;
        if (busy_end - start < 600) fail("admin read did not wait for the check");
        if (result.data[ENTRY_W-1:0] !== model[!ver][slot(6, 200)].entry) fail("admin read");
        reads += 2;
      end
    join
    commit();
  endtask

  // random lists on random ports against the computation, committed so that the engines
  // read the runs from the operational bank
  task automatic test_random(int rounds);
    for (int round = 0; round < rounds; round++) begin
      port_mask_t ports;
      port_mask_t refused;
      ports = '0;
      repeat (1 + $urandom % 3) ports[$urandom%NUM_PORTS] = 1'b1;
      for (int port = 0; port < NUM_PORTS; port++) begin
        gcl_entry_t list[$];
        int unsigned len;
        longint unsigned sum;
        bit clean;
        int unsigned pick;
        if (!ports[port]) continue;
        clean = ($urandom % 10 < 7);
        pick = $urandom % 3;
        unique case (pick)
          0: len = 1 + $urandom % 4;
          1: len = 1 + $urandom % 300;
          default: len = 1 + $urandom % 60;
        endcase
        list = {};
        sum = 0;
        for (int i = 0; i < ((len > GCL_DEPTH) ? GCL_DEPTH : len); i++) begin
          logic [31:0] interval;
          pick = $urandom % 40;
          unique case (pick)
            0, 1, 2: interval = '0;
            3: interval = clean ? '0 : 32'($urandom % 200);
            4: interval = clean ? 32'(128 + $urandom % 1000) : $urandom;
            5, 6: interval = 32'(100_000 + $urandom % 200_000);
            default: interval = 32'(128 + $urandom % 3000);
          endcase
          if (!clean && $urandom % 4 == 0) interval = '0;
          list.push_back(make_entry(interval, 8'($urandom) | 8'($urandom)));
          sum += list[i].interval;
        end
        load_list(port, list, 1);
        pick = $urandom % (clean ? 3 : 5);
        unique case (pick)
          0: set_list_regs(port, len, sum + $urandom % 5000 + 128, 1'b0);
          1: set_list_regs(port, len, (sum > 64'hffff_ffff) ? 64'hffff_ffff : sum + 128, 1'b0);
          2: set_list_regs(port, len, (sum / 2) + 128, 1'b0);
          3: set_list_regs(port, len, 1 + $urandom % 200, 1'b0);
          default: set_list_regs(port, len, sum / 3 + $urandom % 300, 1'b0);
        endcase
      end
      check_lists(($urandom % 8 == 0) ? int'($urandom % 700) : -1, ($urandom % 6 == 0), refused);
      drop_refused(refused);
      if (refused == '0 || $urandom % 2 == 0) commit();
    end
  endtask

  initial begin
    int waited;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < NUM_ENTRIES; index++) begin
        model[bank][index] = '0;
        known[bank][index] = 1'b1;
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) read_mode[port] = READ_OPER;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    waited = 0;
    while (!init_done && waited < 2 * GCL_DEPTH) begin
      @(negedge clk);
      if (req_ready && !init_done) fail("command accepted while the banks are cleared");
      waited++;
    end
    if (!init_done) fail("clearing did not end");
    engines_on = 1'b1;
    for (int round = 0; round < 12; round++) begin
      repeat (300) check_command();
      commit();
    end
    test_directed();
    test_ports();
    test_cancel_and_read();
    test_random(40);
    repeat (200) check_command();
    commit();
    engines_on = 1'b0;
    repeat (4) @(negedge clk);
    if (reads < 1000 || engine_reads < 10000 || syncs < 20 || run_reads < 10000 || checks < 60
        || refusals < 10 || cancels < 4) begin
      fail($sformatf("too little activity: %0d run reads, %0d checks, %0d refusals, %0d cancels",
                     run_reads, checks, refusals, cancels));
    end
    if (errors == 0) begin
      $display("PASS gcl tables seed %0d: %0d reads, %0d engine reads (%0d with runs), %0d syncs, %0d checks (%0d refused, %0d cancelled, longest %0d cycles)",
               seed, reads, engine_reads, run_reads, syncs, checks, refusals, cancels,
               worst_check);
    end else begin
      $display("FAIL gcl tables seed %0d: %0d errors", seed, errors);
    end
    $finish;
  end

endmodule
