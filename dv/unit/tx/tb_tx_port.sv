module tb_tx_port;
  import ct_pkg::*;

  parameter int unsigned PORT = 2;

  localparam int unsigned CLK_HALF_NS = 2;
  localparam int unsigned READY_DELAY = 12;
  localparam int unsigned WATCHDOG_CYCLES = 40000;
  localparam int unsigned MAX_QUEUED = 24;
  localparam int unsigned LOOK_BACK = 4;
  localparam int unsigned CREDIT_ONE = 1024;
  // closes and windows saturate here
  localparam longint RUN_MAX = (1 << GCL_RUN_W) - 1;

  // 10G line rate at 320 MHz: 84 and 1538 bytes on the wire for 64 and 1518-byte frames
  localparam int unsigned RATE_LIMIT_64 = 21;
  localparam int unsigned RATE_LIMIT_1518 = 393;
  // selection 2, read slot 2, buffer 3, editor and output register 4, queue manager 1
  localparam int unsigned LATENCY_LIMIT = 12;
  // cells a context holds for a frame waiting for its gate
  localparam int unsigned STAGED_CELLS = 2;
  // a context leaves no gap for a MAC that takes a beat in every cycle while its urgent reads
  // wait at most three cycles
  localparam int unsigned LONG_WAIT = 4;
  localparam int unsigned OTHER_READERS = 6;
  localparam int unsigned SHARED_READERS = 2 + OTHER_READERS;

  typedef byte unsigned bytes_t[$];

  typedef enum int {
    MAC_FULL,
    MAC_PACE_10G,
    MAC_PACE_1G,
    MAC_RANDOM,
    MAC_HELD,
    MAC_MERGE
  } mac_mode_e;

  class tx_frame;
    int id;
    tc_t tc;
    int stream;
    cell_t head;
    cell_t tail;
    int cells;
    frame_info_t info;
    bytes_t data;
    bytes_t wanted;
    bit ended;
    bit discarded;
    longint head_at;
    longint first_beat;
    longint last_beat;
  endclass

  // design under test
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ready = 1'b0;
  time_t now = '0;
  port_cfg_t port_cfg = '0;
  logic time_step = 1'b0;
  sched_cfg_t [1:0] sched_cfg = '0;
  logic ver = 1'b0;
  logic flip = 1'b0;
  logic commit_pending = 1'b0;
  time_t commit_eff = '0;
  logic commit_cancel = 1'b0;
  logic gcl_written = 1'b0;
  logic gcl_check_busy = 1'b0;
  logic gcl_rd_en;
  logic gcl_rd_bank;
  logic [GCL_AW-1:0] gcl_rd_addr;
  gcl_word_t gcl_rd_data;
  gcl_word_t gcl_ram[2][GCL_DEPTH];

  qhead_t [NUM_TC-1:0] qhead = '0;
  logic deq_valid;
  deq_req_t deq;
  logic deq_ready = 1'b0;
  logic rsp_valid = 1'b0;
  deq_rsp_t rsp = '0;

  logic [1:0] rd_valid;
  cell_t [1:0] rd_cell;
  logic [1:0] rd_urgent;
  logic [1:0] rd_ready;
  logic [1:0] rd_data_valid;
  cell_data_t rd_data;
  cell_t rd_next;

  logic [1:0] done_valid;
  done_t [1:0] done;
  logic [1:0] done_ready = '0;

  logic [1:0][BEAT_W-1:0] tdata;
  logic [1:0][KEEP_W-1:0] tkeep;
  logic [1:0] tlast;
  logic [1:0] tvalid;
  logic [1:0] tready = '0;
  logic hold;
  logic tx_express;
  logic tx_preempt;
  len_t [1:0] tx_bytes;
  len_t [NUM_TC-1:0] max_sdu = '0;
  logic [2:0] discard;
  tc_t [2:0] discard_tc;

  always #(CLK_HALF_NS) clk = !clk;

  always_ff @(posedge clk) begin
    if (gcl_rd_en) begin
      gcl_rd_data <= gcl_ram[gcl_rd_bank][gcl_rd_addr];
    end
  end

  ct_tx_port #(
      .PORT(PORT)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ready_i         (ready),
      .now_i           (now),
      .time_step_i     (time_step),
      .port_cfg_i      (port_cfg),
      .sched_cfg_i     (sched_cfg),
      .ver_i           (ver),
      .flip_i          (flip),
      .commit_pending_i(commit_pending),
      .commit_eff_i    (commit_eff),
      .commit_cancel_i (commit_cancel),
      .gcl_written_i   (gcl_written),
      .gcl_check_busy_i(gcl_check_busy),
      .gcl_rd_en_o     (gcl_rd_en),
      .gcl_rd_bank_o   (gcl_rd_bank),
      .gcl_rd_addr_o   (gcl_rd_addr),
      .gcl_rd_data_i   (gcl_rd_data),
      .cbs_cfg_i       ('0),
      .backlog_i       ('0),
      .max_sdu_i       (max_sdu),
      .qhead_i         (qhead),
      .deq_valid_o     (deq_valid),
      .deq_o           (deq),
      .deq_ready_i     (deq_ready),
      .rsp_valid_i     (rsp_valid),
      .rsp_i           (rsp),
      .rd_valid_o      (rd_valid),
      .rd_cell_o       (rd_cell),
      .rd_urgent_o     (rd_urgent),
      .rd_ready_i      (rd_ready),
      .rd_data_valid_i (rd_data_valid),
      .rd_data_i       (rd_data),
      .rd_next_i       (rd_next),
      .done_valid_o    (done_valid),
      .done_o          (done),
      .done_ready_i    (done_ready),
      .tx_e_tdata_o    (tdata[0]),
      .tx_e_tkeep_o    (tkeep[0]),
      .tx_e_tlast_o    (tlast[0]),
      .tx_e_tvalid_o   (tvalid[0]),
      .tx_e_tready_i   (tready[0]),
      .tx_p_tdata_o    (tdata[1]),
      .tx_p_tkeep_o    (tkeep[1]),
      .tx_p_tlast_o    (tlast[1]),
      .tx_p_tvalid_o   (tvalid[1]),
      .tx_p_tready_i   (tready[1]),
      .hold_o          (hold),
      .tx_express_o    (tx_express),
      .tx_preempt_o    (tx_preempt),
      .tx_bytes_o      (tx_bytes),
      .tx_class_o      (),
      .discard_o       (discard),
      .discard_tc_o    (discard_tc)
  );

  // test state
  string test_name;
  string note = "";
  int unsigned seed;
  int errors = 0;
  longint cycle = 0;
  longint last_progress = 0;
  int next_id = 0;
  int frames_target = 0;
  int frames_made = 0;
  int frames_sent = 0;
  int frames_done = 0;
  int bytes_sent[2] = '{0, 0};
  int pulses_seen[2] = '{0, 0};
  int deq_checks = 0;
  int contested = 0;
  int enq_percent = 30;
  int deq_ready_percent = 70;
  int done_ready_percent = 70;
  int early_head_percent = 50;
  bit read_slots_odd = 1'b0;
  bit fast_services = 1'b0;
  bit traffic_on = 1'b0;
  mac_mode_e mac_mode[2];
  int class_weight[NUM_TC];

  logic [CELL_W-1:0] cell_mem[NUM_CELLS];
  cell_t cell_link[NUM_CELLS];
  int cell_owner[NUM_CELLS];
  int free_cells[$];

  tx_frame class_q[NUM_TC][$];
  tx_frame in_flight[NUM_TC][$];
  tx_frame expect_q[2][$];
  tx_frame done_q[2][$];
  tx_frame rsp_frame_q[$];
  int rsp_stream_q[$];
  longint rsp_cycle_q[$];
  longint rsp_last_cycle = 0;

  // head cache view: a dequeued head may stay visible until the cycle after its response
  longint stale_from[NUM_TC];
  longint stale_until[NUM_TC];
  qhead_t stale_view[NUM_TC];
  longint view_valid_since[NUM_TC];
  longint preempt_changed[NUM_TC];
  longint class_busy_last[NUM_TC][2];
  longint class_req_last[NUM_TC];
  bit deq_seen_prev = 1'b0;

  // discards: the rule in force, what the design reported and what it completed
  bit window_rule = 1'b0;
  longint window_rule_from = 0;
  longint longest_ns[NUM_TC];
  int discard_pulse_tc[3][$];
  int discard_done_tc[3][$];
  int head_discards = 0;
  int context_discards = 0;
  longint discard_late_ns = 0;
  longint context_late_ns = 0;

  // cell reads per frame, by frame id
  int frame_reads[int];
  int discard_reads = 0;

  // read port model
  int read_wait[2];
  int wait_urgent[2];
  int wait_normal[2];
  int urgent_wait[2];
  int urgent_wait_max = 0;
  longint long_grant_at[2];
  int long_waits = 0;
  int gaps_seen = 0;
  bit read_pipe_valid[BUF_RD_LAT];
  int read_pipe_ctx[BUF_RD_LAT];
  cell_t read_pipe_cell[BUF_RD_LAT];
  bit grant_pick = 1'b0;

  // read port shared with the contexts of other ports that pull a cell every few cycles
  bit shared_reads = 1'b0;
  int other_count = 0;
  bit other_req[OTHER_READERS];
  int other_left[OTHER_READERS];
  int shared_next = 0;
  int shared_pick;
  bit write_taken = 1'b0;

  // MAC model
  int credit[2];
  int stall_left[2];
  bit in_frame[2];
  bytes_t rx_bytes_now[2];
  tx_frame rx_frame_now[2];
  int pulse_expect[2] = '{-1, -1};

  function automatic void fail(string msg);
    errors++;
    $display("ERROR %0d @%0d: %s", errors, cycle, msg);
    if (errors > 20) begin
      $display("FAIL tx %s seed %0d: too many errors", test_name, seed);
      $finish;
    end
  endfunction

  // reference editing, written from the byte layout of the frame
  function automatic bit tpid_at(bytes_t data, int at);
    if (data.size() < at + 2) return 1'b0;
    return ({data[at], data[at+1]} == 16'h8100) || ({data[at], data[at+1]} == 16'h88a8);
  endfunction

  function automatic bytes_t reference_edit(bytes_t data, frame_info_t info);
    bytes_t result;
    bytes_t outer;
    bytes_t inner;
    bytes_t rtag;
    int pos;
    bit keep_tag;
    bit keep_rtag;
    logic [15:0] tci;

    tci = {info.pcp, info.dei, info.vid};
    keep_tag = !info.untag[PORT];
    keep_rtag = info.rtag_out[PORT];
    pos = 12;
    if (info.tagged_in) begin
      outer = data[12:15];
      pos   = 16;
      if (data.size() >= 20 && tpid_at(data, 16)) begin
        inner = data[16:19];
        pos   = 20;
      end
    end
    if (info.rtag_in) begin
      rtag = data[pos:pos+5];
      pos  = pos + 6;
    end

    for (int i = 0; i < 6; i++) begin
      result.push_back(info.rewrite_da ? info.rw_da[47-8*i-:8] : data[i]);
    end
    for (int i = 6; i < 12; i++) result.push_back(data[i]);
    if (keep_tag) begin
      if (info.tagged_in) begin
        result.push_back(outer[0]);
        result.push_back(outer[1]);
      end else begin
        result.push_back(8'h81);
        result.push_back(8'h00);
      end
      result.push_back(tci[15:8]);
      result.push_back(tci[7:0]);
    end
    foreach (inner[i]) result.push_back(inner[i]);
    if (keep_rtag) begin
      if (info.rtag_in) begin
        for (int i = 0; i < 4; i++) result.push_back(rtag[i]);
      end else begin
        result.push_back(8'hf1);
        result.push_back(8'hc1);
        result.push_back(8'h00);
        result.push_back(8'h00);
      end
      result.push_back(info.seq[15:8]);
      result.push_back(info.seq[7:0]);
    end
    for (int i = pos; i < data.size(); i++) result.push_back(data[i]);
    return result;
  endfunction

  // frame generation, vlan is 0 for untagged, 1 for one tag and 2 for two
  function automatic int header_bytes(int vlan, bit rtag_in);
    if (vlan == 1 && !rtag_in) return 16;
    return 12 + 4 * vlan + (rtag_in ? 6 : 0) + 2;
  endfunction

  function automatic tx_frame make_frame(int length, int vlan, bit rtag_in, bit untag, bit rtag_out,
                                         bit rewrite_da, tc_t tc);
    tx_frame f;
    int pos;
    logic [15:0] ether;
    f = new();
    f.id = next_id++;
    f.tc = tc;
    f.stream = -1;
    for (int i = 0; i < length; i++) f.data.push_back(8'($urandom));
    if (vlan > 0) begin
      {f.data[12], f.data[13]} = ($urandom_range(1) == 1) ? 16'h88a8 : 16'h8100;
    end else if (tpid_at(f.data, 12)) begin
      f.data[12] = 8'h08;
    end
    if (vlan == 2) begin
      {f.data[16], f.data[17]} = ($urandom_range(1) == 1) ? 16'h88a8 : 16'h8100;
    end else if (vlan == 1 && tpid_at(f.data, 16)) begin
      f.data[16] = 8'h08;
    end
    // a truncated second tag is not an inner tag
    if (vlan == 1 && !rtag_in && length >= 18 && length < 20 && $urandom_range(1) == 1) begin
      {f.data[16], f.data[17]} = ETH_TPID_CTAG;
    end
    pos = 12 + 4 * vlan;
    if (rtag_in) begin
      f.data[pos] = 8'hf1;
      f.data[pos+1] = 8'hc1;
      pos = pos + 6;
    end
    ether = ($urandom_range(1) == 1) ? ETH_TYPE_IPV4 : 16'h88f7;
    if (pos + 1 < length && !tpid_at(f.data, pos)) begin
      {f.data[pos], f.data[pos+1]} = ether;
    end

    f.info = '0;
    f.info.ver = 1'($urandom);
    f.info.stream = stream_t'($urandom);
    f.info.stream_valid = 1'($urandom);
    f.info.seq = rtag_in ? {f.data[pos-2], f.data[pos-1]} : seq_t'($urandom);
    if ($urandom_range(3) == 0) f.info.seq = seq_t'($urandom);
    f.info.rtag_out = port_mask_t'($urandom);
    f.info.rtag_out[PORT] = rtag_out;
    f.info.rw_da = mac_t'({$urandom, $urandom});
    f.info.rewrite_da = rewrite_da;
    f.info.dei = 1'($urandom);
    f.info.pcp = pcp_t'($urandom);
    f.info.vid = vid_t'($urandom);
    f.info.untag = port_mask_t'($urandom);
    f.info.untag[PORT] = untag;
    f.info.rtag_in = rtag_in;
    f.info.tagged_in = vlan > 0;
    f.info.length = len_t'(length);
    f.cells = (length + CELL_BYTES - 1) / CELL_BYTES;
    f.info.cells = frame_cells_t'(f.cells);
    f.wanted = reference_edit(f.data, f.info);
    return f;
  endfunction

  function automatic tx_frame random_frame(tc_t tc);
    int vlan;
    bit rtag_in;
    int length;
    int pick;
    vlan = $urandom_range(2);
    rtag_in = $urandom_range(2) == 0;
    pick = $urandom_range(9);
    if (pick < 3) begin
      length = $urandom_range(14, 130);
    end else if (pick < 6) begin
      length = CELL_BYTES * $urandom_range(1, 32) + $urandom_range(0, 2) - 1;
    end else if (pick < 8) begin
      length = $urandom_range(14, MAX_FRAME_BYTES);
    end else begin
      length = $urandom_range(1500, MAX_FRAME_BYTES);
    end
    if (length > MAX_FRAME_BYTES) length = MAX_FRAME_BYTES;
    if (length < header_bytes(vlan, rtag_in)) begin
      vlan = 0;
      rtag_in = 0;
    end
    return make_frame(
        length, vlan, rtag_in, 1'($urandom), 1'($urandom), $urandom_range(3) == 0, tc
    );
  endfunction

  // place a frame in free cells, chained, and queue it
  function automatic bit enqueue(tx_frame f);
    int cell_index;
    int prev;
    bit odd_padding;
    if (free_cells.size() < f.cells + 1) return 1'b0;
    odd_padding = $urandom_range(1) == 1;
    prev = -1;
    for (int c = 0; c < f.cells; c++) begin
      int slot;
      logic [CELL_W-1:0] word;
      slot = $urandom_range(free_cells.size() - 1);
      cell_index = free_cells[slot];
      free_cells.delete(slot);
      for (int b = 0; b < CELL_BYTES; b++) begin
        int at;
        at = c * CELL_BYTES + b;
        word[8*b+:8] = (at < f.data.size()) ? f.data[at] : 8'($urandom);
        // a tag protocol identifier just past a short frame must not be taken for an inner tag
        if (at >= f.data.size() && (at == 16 || at == 17) && odd_padding) begin
          word[8*b+:8] = (at == 16) ? 8'h81 : 8'h00;
        end
      end
      cell_mem[cell_index]   = word;
      cell_owner[cell_index] = f.id;
      cell_link[cell_index]  = cell_t'($urandom);
      if (prev < 0) begin
        f.head = cell_t'(cell_index);
      end else begin
        cell_link[prev] = cell_t'(cell_index);
      end
      prev = cell_index;
    end
    f.tail = cell_t'(prev);
    f.info.tail = f.tail;
    f.head_at = -1;
    class_q[f.tc].push_back(f);
    frames_made++;
    return 1'b1;
  endfunction

  // the wire time plus margin of a frame against the longest window of its class
  function automatic bit never_fits(tx_frame f);
    if (!window_rule || longint'(now) < window_rule_from) return 1'b0;
    return longest_ns[f.tc] != 0 && wire_time(f.wanted.size()) + 16 > longest_ns[f.tc];
  endfunction

  function automatic bit over_sdu(tx_frame f);
    return max_sdu[f.tc] != '0 && f.wanted.size() > int'(max_sdu[f.tc]);
  endfunction

  // discard time measured from the later of the rule taking effect and the frame reaching the
  // head of its queue
  function automatic void note_discard(tx_frame f, bit in_context);
    longint late;
    late = longint'(now) - ((f.head_at > window_rule_from) ? f.head_at : window_rule_from);
    if (late > discard_late_ns) discard_late_ns = late;
    if (in_context && late > context_late_ns) context_late_ns = late;
  endfunction

  function automatic int reads_of(tx_frame f);
    int reads;
    reads = frame_reads.exists(f.id) ? frame_reads[f.id] : 0;
    frame_reads.delete(f.id);
    return reads;
  endfunction

  task automatic free_frame(tx_frame f);
    int cell_index;
    cell_index = f.head;
    for (int c = 0; c < f.cells; c++) begin
      int next;
      if (cell_owner[cell_index] != f.id) fail("cell freed twice");
      next = cell_link[cell_index];
      cell_owner[cell_index] = -1;
      free_cells.push_back(cell_index);
      cell_index = next;
    end
    frames_done++;
  endtask

  function automatic qhead_t view_of(int tc);
    qhead_t view;
    view = '0;
    if (class_q[tc].size() > 0) begin
      view.valid = 1'b1;
      view.head = class_q[tc][0].head;
      view.egress_len = len_t'(class_q[tc][0].wanted.size());
    end
    return view;
  endfunction

  function automatic tc_t pick_class();
    int total;
    int draw;
    total = 0;
    foreach (class_weight[i]) total += class_weight[i];
    draw = $urandom_range(total - 1);
    for (int i = 0; i < NUM_TC; i++) begin
      if (draw < class_weight[i]) return tc_t'(i);
      draw -= class_weight[i];
    end
    return '0;
  endfunction

  function automatic int queued_frames();
    int total;
    total = 0;
    for (int i = 0; i < NUM_TC; i++) total += class_q[i].size();
    return total;
  endfunction

  // Read grants: an urgent request waits at most three cycles, others longer. A shared read
  // port grants round robin with urgent requests first, in odd cycles and in the even cycles
  // that no write takes.
  always_comb begin
    bit eligible[2];
    bit want[SHARED_READERS];
    bit any_urgent;
    rd_ready = '0;
    shared_pick = -1;
    any_urgent = 1'b0;
    for (int reader = 0; reader < SHARED_READERS; reader++) begin
      want[reader] = (reader < 2) ? (rd_valid[reader] && rd_urgent[reader]) : other_req[reader-2];
      any_urgent |= want[reader];
    end
    if (!any_urgent) begin
      for (int ctx = 0; ctx < 2; ctx++) want[ctx] = rd_valid[ctx];
    end
    if (shared_reads && (cycle[0] == 1'b1 || !write_taken)) begin
      for (int step = 0; step < SHARED_READERS; step++) begin
        int reader;
        reader = (shared_next + step) % SHARED_READERS;
        if (want[reader] && shared_pick < 0) shared_pick = reader;
      end
    end
    for (int ctx = 0; ctx < 2; ctx++) begin
      // with read slots on odd cycles only, an urgent request goes in the next one
      if (read_slots_odd) begin
        eligible[ctx] = rd_valid[ctx] && cycle[0] == 1'b1
            && (rd_urgent[ctx] || read_wait[ctx] >= wait_normal[ctx]);
      end else begin
        eligible[ctx] = rd_valid[ctx]
            && (read_wait[ctx] >= (rd_urgent[ctx] ? wait_urgent[ctx] : wait_normal[ctx]));
      end
    end
    if (shared_reads) begin
      if (shared_pick == 0 || shared_pick == 1) rd_ready[shared_pick] = 1'b1;
    end else if (eligible[0] && eligible[1]) begin
      if (rd_urgent[0] != rd_urgent[1]) begin
        rd_ready[rd_urgent[1]] = 1'b1;
      end else begin
        rd_ready[grant_pick] = 1'b1;
      end
    end else if (eligible[0]) begin
      rd_ready[0] = 1'b1;
    end else if (eligible[1]) begin
      rd_ready[1] = 1'b1;
    end
  end

  always_comb begin
    int last;
    last = BUF_RD_LAT - 1;
    rd_data_valid = '0;
    rd_data = '0;
    rd_next = '0;
    if (read_pipe_valid[last]) begin
      rd_data_valid[read_pipe_ctx[last]] = 1'b1;
      rd_data = cell_mem[read_pipe_cell[last]];
      rd_next = cell_link[read_pipe_cell[last]];
    end
  end

  // checks of the scheduler choice, made in the first cycle a request is visible
  task automatic check_request();
    int stream;
    int tc;
    stream = deq.stream;
    tc = deq.tc;
    deq_checks++;
    if (preempt_changed[tc] + LOOK_BACK < cycle && port_cfg.tc_preempt[tc] != stream[0]) begin
      fail($sformatf("class %0d sent to stream %0d against its preemption bit", tc, stream));
    end
    for (int h = tc + 1; h < NUM_TC; h++) begin
      if (!gates_active && port_cfg.tc_preempt[h] == stream[0]
          && preempt_changed[h] + LOOK_BACK < cycle
          && view_valid_since[h] >= 0 && view_valid_since[h] + LOOK_BACK <= cycle
          && class_busy_last[h][1-stream] + LOOK_BACK + 1 < cycle
          && class_req_last[h] + LOOK_BACK < cycle) begin
        fail($sformatf("stream %0d took class %0d while class %0d waited", stream, tc, h));
      end
    end
    // count the choices made while a lower class of the stream also waited
    for (int l = 0; l < tc; l++) begin
      if (port_cfg.tc_preempt[l] == stream[0] && qhead[l].valid) begin
        contested++;
        break;
      end
    end
    // the choice was made on the head view of two cycles before
    if (cycle - 2 >= stale_from[tc] && cycle - 2 <= stale_until[tc]) begin
      fail($sformatf("class %0d requested on the head it had already taken", tc));
    end
    class_req_last[tc] = cycle;
  endtask

  // scheduled traffic: reference timeline of the committed list, window of four segments
  typedef struct {
    longint start;
    longint stop;
    logic [NUM_TC-1:0] gates;
  } seg_t;

  seg_t timeline[$];
  bit gates_active = 1'b0;
  longint now_prev[3] = '{0, 0, 0};
  int starts_checked = 0;
  int openings_checked = 0;
  longint started_at[NUM_TC];
  logic [NUM_TC-1:0] watch_openings = '0;

  function automatic int find_segment(longint at);
    int low;
    int high;
    low  = 0;
    high = timeline.size() - 1;
    while (low <= high) begin
      int middle;
      middle = (low + high) / 2;
      if (timeline[middle].stop <= at) low = middle + 1;
      else if (timeline[middle].start > at) high = middle - 1;
      else return middle;
    end
    return -1;
  endfunction

  function automatic bit open_at(int tc, longint at);
    int index;
    index = find_segment(at);
    return index >= 0 && timeline[index].gates[tc];
  endfunction

  // end of the unbroken open run from a segment, followed no further than the saturation
  function automatic longint close_from(int first, int tc);
    longint value;
    value = timeline[first].stop;
    for (int index = first; index < timeline.size(); index++) begin
      if (!timeline[index].gates[tc] || timeline[index].start != value && index > first) break;
      value = timeline[index].stop;
      if (value > timeline[first].start + 2 * RUN_MAX) break;
    end
    return value;
  endfunction

  // wire time in ns: padded frame, FCS, preamble and gap at the port rate
  function automatic longint wire_time(int length);
    longint bytes;
    longint ps;
    bytes = ((length < 60) ? 60 : length) + 4 + 8 + 12;
    case (port_cfg.speed)
      SPEED_10G: ps = 800;
      SPEED_2G5: ps = 3200;
      SPEED_1G:  ps = 8000;
      default:   ps = 80000;
    endcase
    return (bytes * ps + 999) / 1000;
  endfunction

  // a first beat valid in cycle m: gate open at now(m - 2) and the frame ends, with the
  // 16 ns margin, before the close as seen from now(m - 3)
  task automatic check_start(tx_frame f);
    int index;
    longint room;
    if (!gates_active) return;
    starts_checked++;
    index = find_segment(now_prev[1]);
    if (index < 0 || !timeline[index].gates[f.tc]) begin
      fail($sformatf("class %0d frame %0d starts with its gate closed", f.tc, f.id));
      return;
    end
    room = close_from(index, f.tc) - now_prev[2];
    if (wire_time(f.wanted.size()) + 16 > room) begin
      fail($sformatf(
           "class %0d frame %0d of %0d bytes starts %0d ns before its close",
           f.tc,
           f.id,
           f.wanted.size(),
           room
           ));
    end
    started_at[f.tc] = cycle;
  endtask

  // one beat accepted on a stream
  task automatic take_beat(int s);
    int count;
    if (!in_frame[s]) begin
      if (expect_q[s].size() == 0) begin
        fail($sformatf("stream %0d sends a frame nobody handed it", s));
        return;
      end
      rx_frame_now[s] = expect_q[s][0];
      rx_frame_now[s].first_beat = cycle;
      if (never_fits(rx_frame_now[s])) begin
        fail($sformatf("class %0d frame %0d of %0d bytes starts although it fits no window",
                       rx_frame_now[s].tc, rx_frame_now[s].id, rx_frame_now[s].wanted.size()));
      end
      check_start(rx_frame_now[s]);
      rx_bytes_now[s] = {};
      in_frame[s] = 1'b1;
      for (int i = 0; i < in_flight[rx_frame_now[s].tc].size(); i++) begin
        tx_frame g;
        g = in_flight[rx_frame_now[s].tc][i];
        if (g.id == rx_frame_now[s].id) break;
        if (g.stream != s) begin
          fail($sformatf(
               "class %0d frame %0d starts on stream %0d before frame %0d ended",
               rx_frame_now[s].tc,
               rx_frame_now[s].id,
               s,
               g.id
               ));
        end
      end
    end
    count = 0;
    for (int lane = 0; lane < KEEP_W; lane++) begin
      if (tkeep[s][lane]) begin
        if (count != lane) fail($sformatf("stream %0d tkeep not contiguous: %b", s, tkeep[s]));
        rx_bytes_now[s].push_back(tdata[s][8*lane+:8]);
        count++;
      end else if (tdata[s][8*lane+:8] != 8'h00) begin
        fail($sformatf("stream %0d nonzero byte outside tkeep", s));
      end
    end
    if (!tlast[s] && count != KEEP_W) fail($sformatf("stream %0d short beat before tlast", s));
    if (count == 0) fail($sformatf("stream %0d empty beat", s));
    if (tlast[s]) begin
      tx_frame f;
      f = expect_q[s].pop_front();
      in_frame[s] = 1'b0;
      if (rx_bytes_now[s].size() != f.wanted.size()) begin
        fail($sformatf(
             "frame %0d on stream %0d: %0d bytes, expected %0d (len %0d tag %0d rtag %0d/%0d untag %0d)",
             f.id,
             s,
             rx_bytes_now[s].size(),
             f.wanted.size(),
             f.info.length,
             f.info.tagged_in,
             f.info.rtag_in,
             f.info.rtag_out[PORT],
             f.info.untag[PORT]
             ));
      end else begin
        foreach (f.wanted[i]) begin
          if (rx_bytes_now[s][i] != f.wanted[i]) begin
            fail($sformatf(
                 "frame %0d on stream %0d: byte %0d is %02x, expected %02x (len %0d tag %0d rtag %0d/%0d untag %0d da %0d)",
                 f.id,
                 s,
                 i,
                 rx_bytes_now[s][i],
                 f.wanted[i],
                 f.info.length,
                 f.info.tagged_in,
                 f.info.rtag_in,
                 f.info.rtag_out[PORT],
                 f.info.untag[PORT],
                 f.info.rewrite_da
                 ));
            break;
          end
        end
      end
      f.ended = 1'b1;
      f.last_beat = cycle;
      for (int i = 0; i < in_flight[f.tc].size(); i++) begin
        if (in_flight[f.tc][i].id == f.id) begin
          in_flight[f.tc].delete(i);
          break;
        end
      end
      done_q[s].push_back(f);
      pulse_expect[s] = f.wanted.size();
      frames_sent++;
      bytes_sent[s] += f.wanted.size();
      last_progress = cycle;
    end
  endtask

  // models on the rising edge, inputs change with nonblocking assignments
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      now   <= now + 3;

      // statistics pulses lag the last beat by one cycle
      for (int s = 0; s < 2; s++) begin
        bit pulse;
        pulse = (s == 0) ? tx_express : tx_preempt;
        if (pulse_expect[s] >= 0) begin
          if (!pulse || tx_bytes[s] != len_t'(pulse_expect[s])) begin
            fail($sformatf(
                 "stream %0d end pulse %0d bytes %0d, expected %0d",
                 s,
                 pulse,
                 tx_bytes[s],
                 pulse_expect[s]
                 ));
          end
          pulses_seen[s]++;
        end else if (pulse || tx_bytes[s] != '0) begin
          fail($sformatf("stream %0d unexpected end pulse", s));
        end
        pulse_expect[s] = -1;
      end
      if (hold && !gates_active) fail("hold asserted");

      // egress streams
      for (int s = 0; s < 2; s++) begin
        if (tvalid[s] && !ready) fail($sformatf("stream %0d valid before ready", s));
        if (in_frame[s] && !tvalid[s]) begin
          // a gap for a MAC that pulls faster than line rate follows a read that waited long
          if (shared_reads && ((rd_valid[s] && read_wait[s] >= LONG_WAIT)
              || cycle - long_grant_at[s] <= BUF_RD_LAT + 2)) begin
            gaps_seen++;
          end else begin
            fail($sformatf("stream %0d gap within a frame", s));
          end
        end
        if (tvalid[s] && tready[s]) take_beat(s);
      end

      // a watched class whose gate opens must start a frame 2 cycles after the opening
      if (gates_active) begin
        for (int tc = 0; tc < NUM_TC; tc++) begin
          if (watch_openings[tc] && open_at(tc, now_prev[1]) && !open_at(tc, now_prev[2])) begin
            openings_checked++;
            if (started_at[tc] != cycle) begin
              fail($sformatf("class %0d did not start when its gate opened", tc));
            end
          end
        end
      end
      now_prev[2] = now_prev[1];
      now_prev[1] = now_prev[0];
      now_prev[0] = longint'(now);

      // completions
      for (int ctx = 0; ctx < 2; ctx++) begin
        if (done_valid[ctx] && done_ready[ctx]) begin
          tx_frame f;
          int reads;
          if (done_q[ctx].size() == 0 && expect_q[ctx].size() > 0 && !in_frame[ctx]
              && done[ctx].head == expect_q[ctx][0].head) begin
            // a frame completed without a beat was discarded from the context
            f = expect_q[ctx].pop_front();
            if (!never_fits(f)) begin
              fail($sformatf("context %0d discarded class %0d frame %0d of %0d bytes that fits",
                             ctx, f.tc, f.id, f.wanted.size()));
            end
            if (done[ctx].tail != f.tail || done[ctx].cells != frame_cells_t'(f.cells)) begin
              fail($sformatf("context %0d discard completion %0h/%0d, expected %0h/%0d", ctx,
                             done[ctx].tail, done[ctx].cells, f.tail, f.cells));
            end
            // only the cells staged while the frame waited for its gate were read
            reads = reads_of(f);
            discard_reads += reads;
            if (reads > STAGED_CELLS || reads > f.cells) begin
              fail($sformatf("context %0d read %0d cells of discarded frame %0d of %0d cells", ctx,
                             reads, f.id, f.cells));
            end
            for (int i = 0; i < in_flight[f.tc].size(); i++) begin
              if (in_flight[f.tc][i].id == f.id) begin
                in_flight[f.tc].delete(i);
                break;
              end
            end
            f.discarded = 1'b1;
            note_discard(f, 1'b1);
            discard_done_tc[ctx+1].push_back(f.tc);
            context_discards++;
            free_frame(f);
            last_progress = cycle;
          end else if (done_q[ctx].size() == 0) begin
            fail($sformatf("context %0d completion without a finished frame", ctx));
          end else begin
            int cell_index;
            f = done_q[ctx].pop_front();
            if (done[ctx].head != f.head || done[ctx].tail != f.tail
                || done[ctx].cells != frame_cells_t'(f.cells)) begin
              fail($sformatf(
                   "context %0d completion %0h/%0h/%0d, expected %0h/%0h/%0d",
                   ctx,
                   done[ctx].head,
                   done[ctx].tail,
                   done[ctx].cells,
                   f.head,
                   f.tail,
                   f.cells
                   ));
            end
            reads = reads_of(f);
            if (reads != f.cells) begin
              fail($sformatf("context %0d read %0d cells of sent frame %0d of %0d cells", ctx, reads,
                             f.id, f.cells));
            end
            cell_index = f.head;
            for (int c = 0; c < f.cells; c++) begin
              int next;
              if (cell_owner[cell_index] != f.id) fail("cell freed twice");
              next = cell_link[cell_index];
              cell_owner[cell_index] = -1;
              free_cells.push_back(cell_index);
              cell_index = next;
            end
            frames_done++;
          end
        end
        done_ready[ctx] <= fast_services || $urandom_range(99) < done_ready_percent;
      end

      // reads: grant bookkeeping and the fixed-latency return pipe
      for (int stage = BUF_RD_LAT - 1; stage > 0; stage--) begin
        read_pipe_valid[stage] <= read_pipe_valid[stage-1];
        read_pipe_ctx[stage]   <= read_pipe_ctx[stage-1];
        read_pipe_cell[stage]  <= read_pipe_cell[stage-1];
      end
      read_pipe_valid[0] <= 1'b0;
      for (int ctx = 0; ctx < 2; ctx++) begin
        if (rd_valid[ctx] && rd_ready[ctx]) begin
          if (urgent_wait[ctx] > urgent_wait_max) urgent_wait_max = urgent_wait[ctx];
          if (read_wait[ctx] >= LONG_WAIT) long_grant_at[ctx] = cycle;
          if (urgent_wait[ctx] >= LONG_WAIT && tready[ctx]) long_waits++;
          urgent_wait[ctx] = 0;
          if (cell_owner[rd_cell[ctx]] < 0) begin
            fail($sformatf("context %0d reads free cell %0h", ctx, rd_cell[ctx]));
          end else if (frame_reads.exists(cell_owner[rd_cell[ctx]])) begin
            frame_reads[cell_owner[rd_cell[ctx]]]++;
          end else begin
            frame_reads[cell_owner[rd_cell[ctx]]] = 1;
          end
          read_pipe_valid[0] <= 1'b1;
          read_pipe_ctx[0] <= ctx;
          read_pipe_cell[0] <= rd_cell[ctx];
          read_wait[ctx] <= 0;
          wait_urgent[ctx] <= fast_services ? 0 : $urandom_range(1);
          wait_normal[ctx] <= fast_services ? 0 : $urandom_range(8);
        end else if (rd_valid[ctx]) begin
          read_wait[ctx] <= read_wait[ctx] + 1;
          if (rd_urgent[ctx]) urgent_wait[ctx]++;
        end else begin
          read_wait[ctx] <= 0;
        end
      end
      // round robin between requests of equal urgency
      if (rd_valid == 2'b11 && rd_ready != '0 && rd_urgent[0] == rd_urgent[1]) begin
        grant_pick <= !grant_pick;
      end

      // other readers of a shared read port
      if (shared_pick >= 0) shared_next <= (shared_pick + 1) % SHARED_READERS;
      for (int reader = 0; reader < OTHER_READERS; reader++) begin
        if (shared_pick == reader + 2) begin
          other_req[reader]  <= 1'b0;
          other_left[reader] <= $urandom_range(4, 8);
        end else if (!other_req[reader] && reader < other_count) begin
          if (other_left[reader] == 0) other_req[reader] <= 1'b1;
          else other_left[reader] <= other_left[reader] - 1;
        end
      end
      write_taken <= $urandom_range(3) == 0;

      // discard reports, one cycle after the dequeue or the completion of the context
      for (int slot = 0; slot < 3; slot++) begin
        if (discard[slot]) discard_pulse_tc[slot].push_back(int'(discard_tc[slot]));
        while (discard_pulse_tc[slot].size() > 0 && discard_done_tc[slot].size() > 0) begin
          int reported;
          int expected;
          reported = discard_pulse_tc[slot].pop_front();
          expected = discard_done_tc[slot].pop_front();
          if (reported != expected) begin
            fail($sformatf("discard slot %0d reports class %0d, expected %0d", slot, reported,
                           expected));
          end
        end
      end

      // dequeue requests and responses
      if (deq_valid && !deq_seen_prev && !deq.discard) check_request();
      deq_seen_prev = deq_valid && !deq_ready;
      if (deq_valid && deq_ready && deq.discard) begin
        tx_frame f;
        if (class_q[deq.tc].size() == 0) begin
          fail($sformatf("discard from empty class %0d", deq.tc));
        end else begin
          f = class_q[deq.tc].pop_front();
          if (!over_sdu(f) && !never_fits(f)) begin
            fail($sformatf("class %0d head frame %0d of %0d bytes discarded", f.tc, f.id,
                           f.wanted.size()));
          end
          if (reads_of(f) != 0) fail($sformatf("discarded head frame %0d was read", f.id));
          f.discarded = 1'b1;
          note_discard(f, 1'b0);
          discard_done_tc[0].push_back(f.tc);
          head_discards++;
          stale_view[deq.tc] = qhead[deq.tc];
          stale_from[deq.tc] = cycle + 1;
          stale_until[deq.tc] = cycle;
          free_frame(f);
          last_progress = cycle;
        end
      end else if (deq_valid && deq_ready) begin
        tx_frame f;
        int delay;
        if (class_q[deq.tc].size() == 0) begin
          fail($sformatf("dequeue from empty class %0d", deq.tc));
        end else begin
          f = class_q[deq.tc].pop_front();
          f.stream = deq.stream;
          in_flight[f.tc].push_back(f);
          stale_view[deq.tc] = qhead[deq.tc];
          delay = fast_services ? 1 : $urandom_range(1, 4);
          if (rsp_last_cycle + 1 > cycle + delay) delay = int'(rsp_last_cycle + 1 - cycle);
          rsp_last_cycle = cycle + delay;
          rsp_frame_q.push_back(f);
          rsp_stream_q.push_back(deq.stream);
          rsp_cycle_q.push_back(rsp_last_cycle);
          stale_from[deq.tc]  = cycle + 1;
          stale_until[deq.tc] = ($urandom_range(99) < early_head_percent) ? cycle : rsp_last_cycle;
        end
      end
      deq_ready <= fast_services || $urandom_range(99) < deq_ready_percent;

      rsp_valid <= 1'b0;
      if (rsp_cycle_q.size() > 0 && rsp_cycle_q[0] == cycle + 1) begin
        tx_frame f;
        int s;
        f = rsp_frame_q.pop_front();
        s = rsp_stream_q.pop_front();
        void'(rsp_cycle_q.pop_front());
        rsp_valid <= 1'b1;
        rsp.stream <= 1'(s);
        rsp.head <= f.head;
        rsp.egress_len <= len_t'(f.wanted.size());
        rsp.info <= f.info;
        expect_q[s].push_back(f);
      end

      // class bookkeeping for the priority check
      for (int tc = 0; tc < NUM_TC; tc++) begin
        for (int i = 0; i < in_flight[tc].size(); i++) begin
          class_busy_last[tc][in_flight[tc][i].stream] = cycle;
        end
      end

      // new frames
      if (traffic_on && frames_made < frames_target && queued_frames() < MAX_QUEUED
          && $urandom_range(
              99
          ) < enq_percent) begin
        void'(enqueue(random_frame(pick_class())));
      end

      // head cache view for the next cycle
      for (int tc = 0; tc < NUM_TC; tc++) begin
        qhead_t view;
        if (class_q[tc].size() > 0 && class_q[tc][0].head_at < 0) begin
          class_q[tc][0].head_at = longint'(now);
        end
        view = (stale_until[tc] > cycle) ? stale_view[tc] : view_of(tc);
        if (!view.valid) begin
          view_valid_since[tc] = -1;
        end else if (view_valid_since[tc] < 0) begin
          view_valid_since[tc] = cycle + 1;
        end
        qhead[tc] <= view;
      end

      // MAC pull patterns
      for (int s = 0; s < 2; s++) begin
        bit take;
        case (mac_mode[s])
          MAC_FULL: take = 1'b1;
          MAC_HELD: take = 1'b0;
          // the preemptable stream waits while an express frame is open
          MAC_MERGE: take = !in_frame[0];
          MAC_PACE_10G, MAC_PACE_1G: begin
            credit[s] += (mac_mode[s] == MAC_PACE_10G) ? 500 : 50;
            if (tvalid[s] && tready[s]) begin
              credit[s] -= CREDIT_ONE;
              if (tlast[s]) credit[s] -= 20 * CREDIT_ONE / 8;
            end
            if (credit[s] > 2 * CREDIT_ONE) credit[s] = 2 * CREDIT_ONE;
            take = credit[s] >= CREDIT_ONE;
          end
          default: begin
            if (stall_left[s] > 0) begin
              stall_left[s]--;
              take = 1'b0;
            end else begin
              if ($urandom_range(399) == 0) stall_left[s] = $urandom_range(20, 300);
              take = $urandom_range(99) < 60;
            end
          end
        endcase
        tready[s] <= take;
      end
    end
  end

  task automatic clear_models();
    free_cells = {};
    for (int c = 0; c < NUM_CELLS; c++) begin
      cell_owner[c] = -1;
      cell_link[c]  = cell_t'($urandom);
      cell_mem[c]   = {16{$urandom}};
      free_cells.push_back(c);
    end
    for (int tc = 0; tc < NUM_TC; tc++) begin
      class_q[tc] = {};
      in_flight[tc] = {};
      stale_from[tc] = 0;
      stale_until[tc] = -1;
      stale_view[tc] = '0;
      view_valid_since[tc] = -1;
      preempt_changed[tc] = -100;
      class_busy_last[tc][0] = -100;
      class_busy_last[tc][1] = -100;
      class_req_last[tc] = -100;
    end
    for (int s = 0; s < 2; s++) begin
      expect_q[s] = {};
      done_q[s] = {};
      in_frame[s] = 1'b0;
      credit[s] = 0;
      stall_left[s] = 0;
      pulse_expect[s] = -1;
      read_wait[s] = 0;
      urgent_wait[s] = 0;
      wait_urgent[s] = 0;
      wait_normal[s] = 0;
      long_grant_at[s] = -100;
    end
    for (int reader = 0; reader < OTHER_READERS; reader++) begin
      other_req[reader]  = 1'b0;
      other_left[reader] = $urandom_range(8);
    end
    for (int stage = 0; stage < BUF_RD_LAT; stage++) begin
      read_pipe_valid[stage] = 1'b0;
      read_pipe_ctx[stage]   = 0;
      read_pipe_cell[stage]  = '0;
    end
    frames_made = 0;
    frames_done = 0;
    rsp_frame_q = {};
    rsp_stream_q = {};
    rsp_cycle_q = {};
    rsp_last_cycle = cycle;
    frame_reads.delete();
    deq_seen_prev = 1'b0;
    rsp_valid = 1'b0;
    qhead = '0;
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    ready = 1'b0;
    traffic_on = 1'b0;
    repeat (cycles) @(negedge clk);
    clear_models();
    if (tvalid != '0 || deq_valid || rd_valid != '0 || done_valid != '0) begin
      fail("outputs active in reset");
    end
    rst_n = 1'b1;
    // frames wait in the queues before ready rises and must stay there
    for (int i = 0; i < 4; i++) void'(enqueue(random_frame(tc_t'($urandom_range(NUM_TC - 1)))));
    repeat (READY_DELAY) begin
      @(negedge clk);
      if (tvalid != '0 || deq_valid || rd_valid != '0) fail("activity before ready");
    end
    ready = 1'b1;
  endtask

  task automatic set_preempt(logic [NUM_TC-1:0] mask);
    for (int tc = 0; tc < NUM_TC; tc++) begin
      if (port_cfg.tc_preempt[tc] != mask[tc]) preempt_changed[tc] = cycle;
    end
    port_cfg.tc_preempt = mask;
  endtask

  function automatic bit drained();
    return queued_frames() == 0 && rsp_cycle_q.size() == 0 && expect_q[0].size() == 0
        && expect_q[1].size() == 0 && done_q[0].size() == 0 && done_q[1].size() == 0
        && !in_frame[0] && !in_frame[1] && frames_done == frames_made;
  endfunction

  task automatic wait_drained();
    last_progress = cycle;
    while (!drained()) begin
      @(negedge clk);
      if (cycle - last_progress > WATCHDOG_CYCLES) begin
        fail($sformatf(
             "no progress: %0d queued, %0d/%0d expected, %0d made, %0d done",
             queued_frames(),
             expect_q[0].size(),
             expect_q[1].size(),
             frames_made,
             frames_done
             ));
        $display("FAIL tx %s seed %0d", test_name, seed);
        $finish;
      end
    end
  endtask

  // every edit combination over lengths at and around cell boundaries
  task automatic run_edits();
    int lengths[$];
    for (int l = 14; l <= 80; l++) lengths.push_back(l);
    for (int k = 2; k <= 32; k++) begin
      for (int d = -2; d <= 1; d++) begin
        if (k * CELL_BYTES + d <= MAX_FRAME_BYTES) lengths.push_back(k * CELL_BYTES + d);
      end
    end
    lengths.push_back(1514);
    lengths.push_back(1518);
    lengths.push_back(1522);
    mac_mode[0] = MAC_FULL;
    mac_mode[1] = MAC_FULL;
    read_slots_odd = 1'b1;
    set_preempt(8'hf0);
    frames_target = 1 << 30;
    for (int vlan = 0; vlan <= 2; vlan++) begin
      for (int combo = 0; combo < 16; combo++) begin
        foreach (lengths[i]) begin
          tx_frame f;
          if (lengths[i] < header_bytes(vlan, combo[0])) continue;
          f = make_frame(
              lengths[i],
              vlan,
              combo[0],
              combo[1],
              combo[2],
              combo[3],
              tc_t'($urandom_range(
                  NUM_TC - 1))
          );
          while (queued_frames() >= MAX_QUEUED || !enqueue(f)) @(negedge clk);
          last_progress = cycle;
        end
      end
    end
    wait_drained();
  endtask

  // traffic in phases. With slow_macs the queues fill behind paced MACs and classes compete.
  task automatic run_random(int frames, bit slow_macs);
    frames_target = frames_made + frames;
    traffic_on = 1'b1;
    while (frames_made < frames_target) begin
      if (slow_macs) begin
        mac_mode[0] = ($urandom_range(1) == 0) ? MAC_PACE_1G : MAC_PACE_10G;
        mac_mode[1] = ($urandom_range(1) == 0) ? MAC_PACE_1G : MAC_RANDOM;
        enq_percent = 60;
      end else begin
        mac_mode[0] = mac_mode_e'($urandom_range(MAC_PACE_1G));
        mac_mode[1] = mac_mode_e'($urandom_range(MAC_RANDOM));
        enq_percent = $urandom_range(5, 60);
      end
      if ($urandom_range(1) == 0) set_preempt(port_cfg.tc_preempt ^ (8'h1 << $urandom_range(7)));
      read_slots_odd = $urandom_range(1) == 0;
      deq_ready_percent = $urandom_range(30, 100);
      done_ready_percent = $urandom_range(30, 100);
      repeat ($urandom_range(500, 3000)) @(negedge clk);
    end
    traffic_on = 1'b0;
    wait_drained();
  endtask

  // Each round queues 24 frames while both MACs hold tready low. Then the express MAC takes a
  // beat in every cycle and the preemptable MAC whenever no express frame is open, and the
  // contexts share their read port with the contexts of other ports.
  task automatic run_fast_drain(int rounds);
    int sent_before;
    fast_services = 1'b1;
    deq_ready_percent = 100;
    done_ready_percent = 100;
    set_preempt(8'h0f);
    wait_drained();
    sent_before = frames_sent;
    frames_target = 1 << 30;
    for (int round = 0; round < rounds; round++) begin
      mac_mode[0] = MAC_HELD;
      mac_mode[1] = MAC_HELD;
      repeat (2) @(negedge clk);
      for (int i = 0; i < MAX_QUEUED; i++) begin
        int vlan;
        bit rtag_in;
        vlan = $urandom_range(2);
        rtag_in = $urandom_range(2) == 0;
        void'(enqueue(make_frame($urandom_range(60, 1459), vlan, rtag_in, 1'($urandom),
                                 1'($urandom), $urandom_range(3) == 0,
                                 tc_t'($urandom_range(NUM_TC - 1)))));
      end
      repeat (300) @(negedge clk);
      shared_reads = 1'b1;
      other_count  = $urandom_range(2, OTHER_READERS);
      mac_mode[0]  = MAC_FULL;
      mac_mode[1]  = MAC_MERGE;
      wait_drained();
      shared_reads = 1'b0;
      other_count  = 0;
    end
    note = $sformatf("%s, %0d urgent reads waited %0d cycles or more while their MAC pulled, %0d gap cycles",
                     note, long_waits, LONG_WAIT, gaps_seen);
    if (frames_sent - sent_before != rounds * int'(MAX_QUEUED)) begin
      fail($sformatf("%0d frames sent, expected %0d", frames_sent - sent_before,
                     rounds * MAX_QUEUED));
    end
    if (long_waits == 0) fail("no urgent read waited long while its MAC pulled");
  endtask

  // idle port: cycles from a head becoming visible to the first beat, with a one-cycle
  // queue manager and immediate read grants
  task automatic run_latency();
    int lengths[6] = '{60, 64, 65, 128, 129, 1518};
    int worst;
    worst = 0;
    fast_services = 1'b1;
    mac_mode[0] = MAC_FULL;
    mac_mode[1] = MAC_FULL;
    set_preempt(8'h0f);
    wait_drained();
    repeat (20) @(negedge clk);
    for (int i = 0; i < 48; i++) begin
      tx_frame f;
      longint  visible;
      f = make_frame(lengths[i%6], 0, 1'b0, 1'b1, 1'b0, 1'b0, tc_t'(i % NUM_TC));
      void'(enqueue(f));
      visible = cycle + 1;
      wait_drained();
      repeat (4) @(negedge clk);
      $display("latency length %0d stream %0d: %0d cycles", f.info.length, f.stream,
               f.first_beat - visible);
      if (f.first_beat - visible > worst) worst = int'(f.first_beat - visible);
    end
    note = $sformatf("%s, worst latency %0d cycles", note, worst);
    if (worst > LATENCY_LIMIT) fail($sformatf("latency %0d above %0d", worst, LATENCY_LIMIT));
  endtask

  // back-to-back frames of one class on a full-rate MAC must keep up with 10G line rate
  task automatic run_rate(int length, int limit);
    tx_frame first;
    tx_frame last;
    int count;
    longint span;
    count = 200;
    fast_services = 1'b1;
    mac_mode[0] = MAC_FULL;
    mac_mode[1] = MAC_FULL;
    set_preempt(8'h00);
    for (int i = 0; i < count; i++) begin
      tx_frame f;
      f = make_frame(length, 0, 1'b0, 1'b1, 1'b0, 1'b0, tc_t'(7));
      if (i == 0) first = f;
      last = f;
      while (queued_frames() >= MAX_QUEUED || !enqueue(f)) @(negedge clk);
    end
    wait_drained();
    span = last.last_beat - first.first_beat + 1;
    note = $sformatf(
        "%s, %0d-byte frames %0d.%02d cycles apart",
        note,
        length,
        span / count,
        (span * 100 / count) % 100
    );
    if (span > longint'(limit) * count) begin
      fail($sformatf("length %0d takes over %0d cycles a frame", length, limit));
    end
  endtask

  // commit a list at an effective time, as the commit engine and the table sync would
  task automatic commit_list(gcl_entry_t entries[$], longint cycle_time, longint at);
    stage_list(entries, cycle_time, at);
    flip_list(at);
  endtask

  // Entries with the open run after each one, found by a plain walk of the nominal cycle as
  // the list check does.
  task automatic store_list(gcl_entry_t entries[$], longint cycle_time);
    longint duration[$];
    longint offset;
    offset = 0;
    foreach (entries[index]) begin
      longint stop;
      stop = offset + longint'(entries[index].interval);
      if (index == entries.size() - 1 || stop > cycle_time) stop = cycle_time;
      duration.push_back(stop - offset);
      offset = stop;
    end
    for (int index = 0; index < GCL_DEPTH; index++) begin
      gcl_ram[!ver][index] = '0;
      if (index < entries.size()) gcl_ram[!ver][index].entry = entries[index];
      for (int tc = 0; tc < NUM_TC; tc++) begin
        longint sum;
        sum = 0;
        for (int next = index + 1; next < entries.size(); next++) begin
          if (duration[next] == 0) continue;
          if (!entries[next].gates[tc]) break;
          sum += duration[next];
        end
        if (index < entries.size()) begin
          gcl_ram[!ver][index].run[tc] = gcl_run_t'((sum > RUN_MAX) ? RUN_MAX : sum);
        end
      end
    end
  endtask

  task automatic stage_list(gcl_entry_t entries[$], longint cycle_time, longint at);
    longint start;
    longint offset;
    store_list(entries, cycle_time);
    sched_cfg[!ver].gcl_len = GCL_LEN_W'(entries.size());
    sched_cfg[!ver].cycle_time = 32'(cycle_time);
    sched_cfg[!ver].cycle_ext = '0;

    timeline = {};
    timeline.push_back('{start: 0, stop: at, gates: '1});
    start = at;
    while (start < at + 40_000_000) begin
      offset = 0;
      foreach (entries[index]) begin
        longint stop;
        if (offset >= cycle_time) break;
        stop = (index == entries.size() - 1) ? cycle_time : offset + longint'(entries[index].interval);
        if (stop > cycle_time) stop = cycle_time;
        if (stop > offset)
          timeline.push_back('{start: start + offset, stop: start + stop,
                             gates: entries[index].gates});
        offset = stop;
      end
      start += cycle_time;
    end

    @(negedge clk);
    gcl_written = 1'b1;
    commit_eff = time_t'(at);
    commit_pending = 1'b1;
    gates_active = 1'b1;
  endtask

  task automatic flip_list(longint at);
    while (longint'(now) < at) @(negedge clk);
    flip = 1'b1;
    @(negedge clk);
    flip = 1'b0;
    commit_pending = 1'b0;
    ver = !ver;
    repeat (4) @(negedge clk);
    for (int index = 0; index < GCL_DEPTH; index++) gcl_ram[!ver][index] = gcl_ram[ver][index];
    sched_cfg[!ver] = sched_cfg[ver];
    gcl_written = 1'b0;
  endtask

  // random lists and random traffic: every start is checked against the gate and guard band
  task automatic run_gates(int frames);
    gcl_entry_t entries[$];
    longint sum;
    sum = 0;
    for (int index = 0; index < $urandom_range(2, 6); index++) begin
      gcl_entry_t entry;
      entry.op = GCL_SET_GATES;
      entry.gates = NUM_TC'($urandom);
      entry.interval = 32'($urandom_range(1000, 30_000));
      sum += longint'(entry.interval);
      entries.push_back(entry);
    end
    // one long window open to every class, so that every frame fits somewhere
    sum -= longint'(entries[entries.size()-1].interval);
    entries[entries.size()-1].gates = '1;
    entries[entries.size()-1].interval = 32'($urandom_range(20_000, 25_000));
    sum += longint'(entries[entries.size()-1].interval);
    mac_mode[0] = MAC_FULL;
    mac_mode[1] = MAC_FULL;
    set_preempt(8'($urandom));
    wait_drained();
    commit_list(entries, sum + $urandom_range(0, 2000), longint'(now) + 5000);
    frames_target = frames_made + frames;
    traffic_on = 1'b1;
    while (frames_made < frames_target) @(negedge clk);
    traffic_on = 1'b0;
    wait_drained();
    note = $sformatf("%s, %0d starts checked against their gates", note, starts_checked);
  endtask

  // two classes, one per stream, with windows that alternate: each opening starts a frame
  task automatic run_openings(int windows);
    gcl_entry_t entries[$];
    longint sum;
    longint stop_at;
    fast_services = 1'b1;
    deq_ready_percent = 100;
    done_ready_percent = 100;
    mac_mode[0] = MAC_FULL;
    mac_mode[1] = MAC_FULL;
    set_preempt(8'h02);
    wait_drained();
    entries = {};
    entries.push_back('{op: GCL_SET_GATES, gates: 8'h80,
                      interval: 32'($urandom_range(3000, 6000))});
    entries.push_back('{op: GCL_SET_AND_HOLD, gates: 8'h00,
                      interval: 32'($urandom_range(500, 2000))});
    entries.push_back('{op: GCL_SET_AND_RELEASE, gates: 8'h02,
                      interval: 32'($urandom_range(3000, 6000))});
    entries.push_back('{op: GCL_SET_GATES, gates: 8'h00, interval: 32'($urandom_range(500, 2000))
                      });
    sum = 0;
    foreach (entries[index]) sum += longint'(entries[index].interval);
    watch_openings = 8'h82;
    commit_list(entries, sum, longint'(now) + 5000);
    stop_at = longint'(now) + windows * sum;
    frames_target = 1 << 30;
    while (longint'(now) < stop_at) begin
      for (int tc = 1; tc < NUM_TC; tc += 6) begin
        if (class_q[tc].size() < 3) begin
          tx_frame f;
          f = make_frame($urandom_range(60, 200), 0, 1'b0, 1'b1, 1'b0, 1'b0, tc_t'(tc));
          void'(enqueue(f));
        end
      end
      @(negedge clk);
    end
    watch_openings = '0;
    wait_drained();
    note = $sformatf("%s, %0d gate openings each started a frame 2 cycles later", note,
                     openings_checked);
    if (openings_checked < windows) fail($sformatf("only %0d openings", openings_checked));
  endtask

  // Two express classes with adjacent windows, each kept backlogged with frames that fill
  // its window, and a MAC that takes the express stream at line rate. The frame taken while
  // the last one of a window is on the wire must fit after it, or it would hold the stream
  // through the other class's window.
  task automatic run_adjacent(int windows);
    gcl_entry_t entries[$];
    longint sum;
    longint stop_at;
    fast_services = 1'b1;
    deq_ready_percent = 100;
    done_ready_percent = 100;
    mac_mode[0] = MAC_PACE_1G;
    mac_mode[1] = MAC_FULL;
    set_preempt(8'h00);
    wait_drained();
    entries = {};
    entries.push_back('{op: GCL_SET_GATES, gates: 8'h80,
                      interval: 32'($urandom_range(3000, 6000))});
    entries.push_back('{op: GCL_SET_GATES, gates: 8'h40,
                      interval: 32'($urandom_range(3000, 6000))});
    entries.push_back('{op: GCL_SET_GATES, gates: 8'h00, interval: 32'($urandom_range(500, 2000))
                      });
    sum = 0;
    foreach (entries[index]) sum += longint'(entries[index].interval);
    watch_openings = 8'hc0;
    commit_list(entries, sum, longint'(now) + 5000);
    stop_at = longint'(now) + windows * sum;
    frames_target = 1 << 30;
    while (longint'(now) < stop_at) begin
      for (int tc = 6; tc < NUM_TC; tc++) begin
        if (class_q[tc].size() < 3) begin
          tx_frame f;
          f = make_frame($urandom_range(60, 300), 0, 1'b0, 1'b1, 1'b0, 1'b0, tc_t'(tc));
          void'(enqueue(f));
        end
      end
      @(negedge clk);
    end
    watch_openings = '0;
    wait_drained();
    note = $sformatf("%s, %0d adjacent gate openings each started a frame 2 cycles later", note,
                     openings_checked);
    if (openings_checked < windows) fail($sformatf("only %0d openings", openings_checked));
  endtask

  // Longest window of a class from the list: the longest open run of one cycle, with a run
  // at the cycle end joined to the one at its start, or 0 if no segment opens the class. A
  // class open in every segment saturates.
  function automatic longint longest_window(gcl_entry_t entries[$], longint cycle_time, int tc);
    longint duration[$];
    logic [NUM_TC-1:0] gates[$];
    longint offset;
    longint best;
    longint run;
    longint head;
    bit head_open;
    offset = 0;
    foreach (entries[index]) begin
      longint stop;
      if (offset >= cycle_time) break;
      stop = (index == entries.size() - 1) ? cycle_time : offset + longint'(entries[index].interval);
      if (stop > cycle_time) stop = cycle_time;
      if (stop > offset) begin
        duration.push_back(stop - offset);
        gates.push_back(entries[index].gates);
      end
      offset = stop;
    end
    best = 0;
    run = 0;
    head = 0;
    head_open = 1'b1;
    foreach (duration[index]) begin
      if (gates[index][tc]) begin
        run += duration[index];
        if (head_open) head = run;
      end else begin
        head_open = 1'b0;
        if (run > best) best = run;
        run = 0;
      end
    end
    if (head_open) return RUN_MAX;
    if (run + head > best) best = run + head;
    return (best > RUN_MAX) ? RUN_MAX : best;
  endfunction

  function automatic int count_class(int tc);
    return class_q[tc].size();
  endfunction

  // A list opens class 6 only after a closed first window, and long frames of class 6 wait for
  // it, the first one in its egress context. A second list, in force shortly before that
  // opening, gives class 6 a window too short for them. The waiting frames are discarded, the
  // one in the context without a beat, and the short frames behind them are sent in the new
  // windows. Preemptable class 2 frames queued behind its closed gate meet a maximum SDU set
  // meanwhile.
  task automatic run_never_fits();
    localparam int unsigned LONG_CLASS = 6;
    localparam int unsigned SDU_CLASS = 2;
    localparam int unsigned SDU_LIMIT = 500;
    gcl_entry_t first_list[$];
    gcl_entry_t second_list[$];
    longint first_cycle;
    longint second_cycle;
    longint first_at;
    longint second_at;
    int long_bytes;
    int short_bytes;
    int expected_discards;
    int over_limit;
    // half the seeds drain the context against slow read grants and completions
    fast_services = seed[0];
    early_head_percent = 100;
    deq_ready_percent = fast_services ? 100 : 60;
    done_ready_percent = fast_services ? 100 : 60;
    mac_mode[0] = MAC_FULL;
    mac_mode[1] = MAC_FULL;
    set_preempt(8'h1 << SDU_CLASS);
    wait_drained();

    first_list.push_back('{op: GCL_SET_GATES, gates: ~(8'h1 << LONG_CLASS | 8'h1 << SDU_CLASS),
                          interval: 32'd6000});
    first_list.push_back('{op: GCL_SET_GATES, gates: 8'hff, interval: 32'd20000});
    first_cycle = 26000;
    // lengths and a class window between them, clear of either by more than one cycle
    long_bytes = $urandom_range(1000, MAX_FRAME_BYTES - 8);
    short_bytes = $urandom_range(60, 120);
    second_list.push_back('{op: GCL_SET_GATES, gates: 8'h1 << LONG_CLASS,
                           interval: 32'($urandom_range(
                               wire_time(short_bytes) + 116, wire_time(long_bytes) - 84))});
    second_list.push_back('{op: GCL_SET_GATES, gates: ~(8'h1 << LONG_CLASS),
                           interval: 32'($urandom_range(8000, 12000))});
    second_cycle = longint'(second_list[0].interval) + longint'(second_list[1].interval);
    for (int tc = 0; tc < NUM_TC; tc++) begin
      longest_ns[tc] = longest_window(second_list, second_cycle, tc);
    end
    if (wire_time(long_bytes) + 16 <= longest_ns[LONG_CLASS] + 8
        || wire_time(short_bytes) + 16 + 8 > longest_ns[LONG_CLASS]) begin
      fail("frame lengths do not straddle the class window");
    end

    first_at = longint'(now) + 5000;
    commit_list(first_list, first_cycle, first_at);
    frames_target = 1 << 30;
    expected_discards = 0;
    over_limit = 0;
    for (int i = 0; i < 6; i++) begin
      tx_frame f;
      bit is_long;
      is_long = (i < 2) || $urandom_range(1) == 1;
      f = make_frame(is_long ? long_bytes : short_bytes, 0, 1'b0, 1'b1, 1'b0, 1'b0,
                     tc_t'(LONG_CLASS));
      void'(enqueue(f));
      if (is_long) expected_discards++;
      f = make_frame($urandom_range(200, 900), 0, 1'b0, 1'b1, 1'b0, 1'b0, tc_t'(SDU_CLASS));
      void'(enqueue(f));
      if (f.wanted.size() > SDU_LIMIT) over_limit++;
    end
    max_sdu[SDU_CLASS] = len_t'(SDU_LIMIT);

    // The second list is committed once the first class 6 frame waits in its context for the
    // opening, and is in force before that opening.
    while (expect_q[0].size() == 0 && longint'(now) < first_at + 6000) @(negedge clk);
    second_at = longint'(now) + 150;
    if (expect_q[0].size() != 1 || expect_q[0][0].tc != tc_t'(LONG_CLASS)
        || second_at >= first_at + 6000) begin
      fail("no class 6 frame waits in the express context before its opening");
    end
    window_rule = 1'b1;
    window_rule_from = second_at;
    stage_list(second_list, second_cycle, second_at);
    flip_list(second_at);

    // traffic of other classes on both streams meanwhile
    traffic_on = 1'b1;
    enq_percent = 5;
    repeat (4000) @(negedge clk);
    traffic_on = 1'b0;
    wait_drained();
    window_rule = 1'b0;
    max_sdu = '0;
    if (context_discards < 1) fail("no frame was discarded from a context");
    if (head_discards + context_discards < expected_discards + over_limit) begin
      fail($sformatf("%0d discards at the head and %0d from a context, expected %0d", head_discards,
                     context_discards, expected_discards + over_limit));
    end
    if (discard_late_ns > 2000) begin
      fail($sformatf("a discard came %0d ns late", discard_late_ns));
    end
    for (int slot = 0; slot < 3; slot++) begin
      if (discard_pulse_tc[slot].size() != 0 || discard_done_tc[slot].size() != 0) begin
        fail($sformatf("discard slot %0d: %0d reports and %0d discards unmatched", slot,
                       discard_pulse_tc[slot].size(), discard_done_tc[slot].size()));
      end
    end
    note = $sformatf(
        "%s, window %0d ns, %0d head and %0d context discards (%0d cells read), latest %0d ns after its rule (%0d ns from a context)",
        note, longest_ns[LONG_CLASS], head_discards, context_discards, discard_reads,
        discard_late_ns, context_late_ns);
  endtask

  // The longest window of every class after random lists go live, by a commit and by a time
  // step, against the rule computed from the entries. Lists have up to eight entries, zero
  // intervals, and cut and stretched last entries, and every fourth one has up to 256 short
  // entries.
  task automatic run_window(int lists);
    int compared;
    compared = 0;
    wait_drained();
    for (int round = 0; round < lists; round++) begin
      gcl_entry_t entries[$];
      longint sum;
      longint cycle_time;
      sum = 0;
      if (round % 4 == 3) begin
        // up to 256 entries of 128 ns and more, each class open in runs of many of them
        int count;
        logic [NUM_TC-1:0] gates;
        count = $urandom_range(2, GCL_DEPTH);
        gates = NUM_TC'($urandom);
        for (int index = 0; index < count; index++) begin
          gcl_entry_t entry;
          if ($urandom_range(19) == 0) gates[$urandom_range(NUM_TC - 1)] ^= 1'b1;
          entry.op = GCL_SET_GATES;
          entry.gates = gates;
          entry.interval = ($urandom_range(15) == 0) ? '0 : 32'($urandom_range(128, 300));
          sum += longint'(entry.interval);
          entries.push_back(entry);
        end
        cycle_time = sum + $urandom_range(0, 200);
      end else begin
        for (int index = 0; index < $urandom_range(1, 8); index++) begin
          gcl_entry_t entry;
          entry.op = GCL_SET_GATES;
          entry.gates = NUM_TC'($urandom);
          if ($urandom_range(2) == 0) entry.gates = entry.gates | NUM_TC'($urandom);
          entry.interval = ($urandom_range(7) == 0) ? '0 : 32'($urandom_range(200, 6000));
          sum += longint'(entry.interval);
          entries.push_back(entry);
        end
        cycle_time = sum + $urandom_range(0, 3000) - 1500;
      end
      if (cycle_time < 500) cycle_time = 500;
      commit_list(entries, cycle_time, longint'(now) + 3000);
      for (int pass = 0; pass < 2; pass++) begin
        int waited;
        waited = 0;
        repeat (4) @(negedge clk);
        while (!dut.u_window.valid_o && waited < 40000) begin
          @(negedge clk);
          waited++;
        end
        if (!dut.u_window.valid_o) begin
          fail($sformatf("list %0d: no longest window after %0d cycles", round, waited));
          continue;
        end
        for (int tc = 0; tc < NUM_TC; tc++) begin
          longint expected;
          expected = longest_window(entries, cycle_time, tc);
          compared++;
          if (longint'(dut.u_window.longest_o[tc]) != expected) begin
            fail($sformatf("list %0d pass %0d class %0d: longest window %0d, expected %0d", round,
                           pass, tc, dut.u_window.longest_o[tc], expected));
          end
        end
        // the same list again after a time step, which resumes it
        time_step = 1'b1;
        @(negedge clk);
        time_step = 1'b0;
      end

      // a list staged, joined and cancelled leaves the windows of the list in force
      begin
        gcl_entry_t other[$];
        seg_t kept[$];
        kept = timeline;
        other.push_back('{op: GCL_SET_GATES, gates: 8'h01, interval: 32'd300});
        other.push_back('{op: GCL_SET_GATES, gates: 8'hfe, interval: 32'd300});
        stage_list(other, 600, longint'(now) + 3000);
        timeline = kept;
        repeat (600) @(negedge clk);
        commit_cancel = 1'b1;
        @(negedge clk);
        commit_cancel = 1'b0;
        commit_pending = 1'b0;
        gcl_written = 1'b0;
        for (int index = 0; index < GCL_DEPTH; index++) gcl_ram[!ver][index] = gcl_ram[ver][index];
        sched_cfg[!ver] = sched_cfg[ver];
        repeat (600) @(negedge clk);
        if (!dut.u_window.valid_o) fail($sformatf("list %0d: no longest window after a cancel", round));
        for (int tc = 0; tc < NUM_TC; tc++) begin
          longint expected;
          expected = longest_window(entries, cycle_time, tc);
          compared++;
          if (longint'(dut.u_window.longest_o[tc]) != expected) begin
            fail($sformatf("list %0d after a cancel class %0d: longest window %0d, expected %0d",
                           round, tc, dut.u_window.longest_o[tc], expected));
          end
        end
      end
    end
    note = $sformatf("%s, %0d longest windows compared", note, compared);
  endtask

  // A 1G port with sixteen 2 us entries. Class 0 is open in all of them and class 7 in every
  // other one. Frames of 1,514 bytes take 12.3 us on the wire, longer than six entries, and
  // must all be sent through the open run of class 0, with none discarded.
  task automatic run_long_run(int frames);
    gcl_entry_t entries[$];
    int sent_before;
    int long_frames;
    port_cfg.speed = SPEED_1G;
    fast_services = 1'b1;
    deq_ready_percent = 100;
    done_ready_percent = 100;
    mac_mode[0] = MAC_PACE_1G;
    mac_mode[1] = MAC_FULL;
    set_preempt(8'h00);
    wait_drained();
    for (int index = 0; index < 16; index++) begin
      entries.push_back('{op: GCL_SET_GATES, gates: (index % 2 == 0) ? 8'h81 : 8'h01,
                        interval: 32'd2000});
    end
    for (int tc = 0; tc < NUM_TC; tc++) begin
      longest_ns[tc] = longest_window(entries, 32_000, tc);
    end
    if (longest_ns[0] != RUN_MAX || longest_ns[7] != 2000) begin
      fail($sformatf("longest windows %0d and %0d", longest_ns[0], longest_ns[7]));
    end
    commit_list(entries, 32_000, longint'(now) + 5000);
    window_rule = 1'b1;
    window_rule_from = longint'(now);
    sent_before = frames_sent;
    long_frames = 0;
    frames_target = 1 << 30;
    for (int i = 0; i < frames; i++) begin
      tx_frame f;
      f = make_frame(1514, 0, 1'b0, 1'b1, 1'b0, 1'b0, tc_t'(0));
      while (queued_frames() >= MAX_QUEUED || !enqueue(f)) @(negedge clk);
      long_frames++;
      if ($urandom_range(2) == 0) begin
        f = make_frame($urandom_range(60, 200), 0, 1'b0, 1'b1, 1'b0, 1'b0, tc_t'(7));
        while (queued_frames() >= MAX_QUEUED || !enqueue(f)) @(negedge clk);
      end
      last_progress = cycle;
    end
    wait_drained();
    window_rule = 1'b0;
    if (head_discards + context_discards != 0) begin
      fail($sformatf("%0d head and %0d context discards", head_discards, context_discards));
    end
    if (frames_sent - sent_before < long_frames) begin
      fail($sformatf("%0d frames sent, expected at least %0d", frames_sent - sent_before,
                     long_frames));
    end
    note = $sformatf("%s, %0d frames of 1,514 bytes sent through 2 us entries, %0d starts checked",
                     note, long_frames, starts_checked);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "edits";
    void'($urandom(seed));
    foreach (class_weight[i]) class_weight[i] = 1;
    port_cfg.speed = (PORT < 2) ? SPEED_10G : SPEED_1G;
    apply_reset(5);

    case (test_name)
      "edits": run_edits();
      "random": begin
        foreach (class_weight[i]) class_weight[i] = $urandom_range(1, 8);
        set_preempt(8'($urandom));
        run_random(3000, 1'b0);
      end
      "priority": begin
        set_preempt(8'b0101_0101);
        run_random(2000, 1'b1);
      end
      "latency": run_latency();
      "fast_drain": run_fast_drain(6);
      "gates": run_gates(1500);
      "openings": run_openings(40);
      "adjacent": run_adjacent(40);
      "never_fits": run_never_fits();
      "window": run_window(40);
      "long_run": run_long_run(40);
      "rate": begin
        run_rate(64, RATE_LIMIT_64);
        run_rate(1518, RATE_LIMIT_1518);
      end
      "reset": begin
        set_preempt(8'($urandom));
        frames_target = 1 << 30;
        traffic_on = 1'b1;
        mac_mode[0] = MAC_FULL;
        mac_mode[1] = MAC_RANDOM;
        repeat (3000) @(negedge clk);
        // mid-frame reset, then a clean second run
        #1;
        apply_reset(3);
        run_random(800, 1'b0);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (20) @(negedge clk);
    if (pulses_seen[0] + pulses_seen[1] != frames_sent && test_name != "reset") begin
      fail("end pulses do not match frames");
    end
    if (errors == 0) begin
      $display(
          "PASS tx %s seed %0d port %0d: %0d frames, %0d+%0d bytes, %0d requests checked (%0d contested), urgent reads waited up to %0d cycles%s",
          test_name, seed, PORT, frames_sent, bytes_sent[0], bytes_sent[1], deq_checks, contested,
          urgent_wait_max, note);
    end else begin
      $display("FAIL tx %s seed %0d: %0d errors", test_name, seed, errors);
    end
    $finish;
  end

endmodule
