`timescale 1ns / 1ps

module ct_buf_tb;
  import ct_pkg::*;

  localparam int unsigned SLOW_PORT = 5;
  localparam int unsigned TIGHT_PORT = 6;
  localparam int unsigned ALLOC_TIMEOUT = 200;
  localparam int unsigned STALL_LIMIT = 5000;
  localparam int unsigned HEAD_REFILL_LIMIT = 64;
  localparam logic [NUM_PORTS-1:0] FAST_PORTS = NUM_PORTS'(2'b11);
  localparam logic [NUM_CTX-1:0] FAST_CTX = NUM_CTX'(4'b1111);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // design signals
  logic [NUM_PORTS-1:0] alloc_valid;
  cell_t [NUM_PORTS-1:0] alloc_cell;
  logic [NUM_PORTS-1:0] alloc_pop;
  logic [NUM_PORTS-1:0] wr_valid;
  cell_wr_t [NUM_PORTS-1:0] wr;
  logic [NUM_PORTS-1:0] wr_ready;
  logic [NUM_PORTS-1:0] rx_free_valid;
  free_req_t [NUM_PORTS-1:0] rx_free;
  logic [NUM_PORTS-1:0] rx_free_ready;
  logic q_free_valid;
  free_req_t q_free;
  logic q_free_ready;
  logic [NUM_CTX-1:0] rd_valid;
  cell_t [NUM_CTX-1:0] rd_cell;
  logic [NUM_CTX-1:0] rd_urgent;
  logic [NUM_CTX-1:0] rd_ready;
  logic [NUM_CTX-1:0] rd_data_valid;
  cell_data_t rd_data;
  cell_t rd_next;
  cell_cnt_t free_count;
  logic init_done;

  port_cfg_t [NUM_PORTS-1:0] port_cfg;
  logic enq_valid;
  enq_req_t enq;
  logic enq_ready;
  qhead_t [NUM_PORTS-1:0][NUM_TC-1:0] qhead;
  logic [NUM_PORTS-1:0] deq_valid;
  deq_req_t [NUM_PORTS-1:0] deq;
  logic [NUM_PORTS-1:0] deq_ready;
  logic [NUM_PORTS-1:0] rsp_valid;
  deq_rsp_t [NUM_PORTS-1:0] rsp;
  logic [NUM_CTX-1:0] done_valid;
  done_t [NUM_CTX-1:0] done;
  logic [NUM_CTX-1:0] done_ready;
  logic [NUM_PORTS-1:0] enq_ev;
  logic [NUM_PORTS-1:0] qdrop_valid;
  drop_reason_e [NUM_PORTS-1:0] qdrop_reason;

  // per-agent drivers
  logic fe_pop[NUM_PORTS];
  logic fe_wr_valid[NUM_PORTS];
  cell_wr_t fe_wr[NUM_PORTS];
  logic fe_free_valid[NUM_PORTS];
  free_req_t fe_free[NUM_PORTS];
  logic sc_deq_valid[NUM_PORTS];
  deq_req_t sc_deq[NUM_PORTS];
  logic cx_rd_valid[NUM_CTX];
  cell_t cx_rd_cell[NUM_CTX];
  logic cx_urgent[NUM_CTX];
  logic cx_done_valid[NUM_CTX];
  done_t cx_done[NUM_CTX];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_drive
    assign alloc_pop[port]     = fe_pop[port];
    assign wr_valid[port]      = fe_wr_valid[port];
    assign wr[port]            = fe_wr[port];
    assign rx_free_valid[port] = fe_free_valid[port];
    assign rx_free[port]       = fe_free[port];
    assign deq_valid[port]     = sc_deq_valid[port];
    assign deq[port]           = sc_deq[port];
  end

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx_drive
    assign rd_valid[ctx]   = cx_rd_valid[ctx];
    assign rd_cell[ctx]    = cx_rd_cell[ctx];
    assign rd_urgent[ctx]  = cx_urgent[ctx];
    assign done_valid[ctx] = cx_done_valid[ctx];
    assign done[ctx]       = cx_done[ctx];
  end

  ct_buffer u_buffer (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .alloc_valid_o  (alloc_valid),
      .alloc_cell_o   (alloc_cell),
      .alloc_pop_i    (alloc_pop),
      .wr_valid_i     (wr_valid),
      .wr_i           (wr),
      .wr_ready_o     (wr_ready),
      .rx_free_valid_i(rx_free_valid),
      .rx_free_i      (rx_free),
      .rx_free_ready_o(rx_free_ready),
      .q_free_valid_i (q_free_valid),
      .q_free_i       (q_free),
      .q_free_ready_o (q_free_ready),
      .rd_valid_i     (rd_valid),
      .rd_cell_i      (rd_cell),
      .rd_urgent_i    (rd_urgent),
      .rd_ready_o     (rd_ready),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_o      (rd_data),
      .rd_next_o      (rd_next),
      .free_count_o   (free_count),
      .init_done_o    (init_done)
  );

  ct_queue_mgr u_queue_mgr (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .port_cfg_i    (port_cfg),
      .max_sdu_i     ('0),
      .enq_valid_i   (enq_valid),
      .enq_i         (enq),
      .enq_ready_o   (enq_ready),
      .qhead_o       (qhead),
      .backlog_o     (),
      .deq_valid_i   (deq_valid),
      .deq_i         (deq),
      .deq_ready_o   (deq_ready),
      .rsp_valid_o   (rsp_valid),
      .rsp_o         (rsp),
      .done_valid_i  (done_valid),
      .done_i        (done),
      .done_ready_o  (done_ready),
      .free_valid_o  (q_free_valid),
      .free_o        (q_free),
      .free_ready_i  (q_free_ready),
      .enq_ev_o      (enq_ev),
      .qdrop_valid_o (qdrop_valid),
      .qdrop_reason_o(qdrop_reason),
      .qdrop_tc_o    ()
  );

  // shared FIFO at depths that are not a power of two, against a queue model
  localparam int unsigned FIFO_DEPTHS[3] = '{3, 5, 6};

  for (genvar index = 0; index < 3; index++) begin : g_fifo_check
    localparam int unsigned DEPTH = FIFO_DEPTHS[index];

    logic push = 1'b0;
    logic pop = 1'b0;
    logic [15:0] push_data = '0;
    logic [15:0] pop_data;
    logic empty;
    logic full;
    logic [$clog2(DEPTH+1)-1:0] count;
    logic [15:0] model[$];
    logic [31:0] noise = 32'h2545_f491 + 32'(index);
    int unsigned cycles = 0;
    int unsigned fills = 0;

    ct_fifo #(
        .DEPTH(DEPTH),
        .T    (logic [15:0])
    ) u_fifo (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .push_i     (push),
        .push_data_i(push_data),
        .pop_i      (pop),
        .pop_data_o (pop_data),
        .empty_o    (empty),
        .full_o     (full),
        .count_o    (count)
    );

    // A generator of its own keeps the numbers that the rest of the testbench draws unchanged.
    // Phases of 64 cycles favour pushes and pops in turn, so the FIFO fills and drains.
    always @(negedge clk) begin
      logic filling;
      noise = noise ^ (noise << 13);
      noise = noise ^ (noise >> 17);
      noise = noise ^ (noise << 5);
      cycles++;
      filling = cycles[6];
      pop = rst_n && !empty && (filling ? (noise[1:0] == 2'd0) : (noise[1:0] != 2'd0));
      push = rst_n && (!full || pop) && (filling ? (noise[3:2] != 2'd0) : (noise[3:2] == 2'd0));
      push_data = noise[31:16];
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        model.delete();
      end else begin
        if ((empty != (model.size() == 0)) || (full != (model.size() == DEPTH))
            || (int'(count) != model.size())) begin
          fail($sformatf("FIFO of depth %0d: empty %b, full %b, count %0d, model holds %0d", DEPTH,
                         empty, full, count, model.size()));
        end else if ((model.size() != 0) && (pop_data != model[0])) begin
          fail($sformatf("FIFO of depth %0d: head %h, expected %h", DEPTH, pop_data, model[0]));
        end
        if (full) fills++;
        if (pop) void'(model.pop_front());
        if (push) model.push_back(push_data);
      end
    end
  end

  // reference model
  class frame_c;
    cell_t cells[$];
    frame_info_t info;
    port_mask_t dest;
    logic [NUM_PORTS-1:0][TC_W-1:0] tc;
    int copies;
    int admitted;
    bit decided;
  endclass

  frame_c frames[int];
  cell_data_t cell_data[NUM_CELLS];
  cell_t cell_next[NUM_CELLS];
  bit in_use[NUM_CELLS];
  int enq_todo[$];
  int enq_pending[$];
  int model_queue[NUM_QUEUES][$];
  int model_queue_cells[NUM_QUEUES];
  int model_port_cells[NUM_PORTS];
  int queue_limit[NUM_PORTS];
  int port_limit[NUM_PORTS];
  int rsp_expect[NUM_PORTS][$];
  int rsp_expect_stream[NUM_PORTS][$];
  int ctx_job[NUM_CTX][$];
  bit ctx_busy[NUM_CTX];
  int read_due[NUM_CTX][$];
  bit ret_valid[NUM_CTX];
  cell_data_t ret_data[NUM_CTX];
  cell_t ret_next[NUM_CTX];
  int deq_stage_now[$];
  int deq_stage_one[$];
  int head_wait[NUM_QUEUES];
  cell_t held_cell[NUM_PORTS];

  bit egress_pause;
  bit halted;
  bit traffic_on;
  int unsigned edge_count;
  int unsigned progress_edge;
  int unsigned read_starved;
  int unsigned write_starved;
  int unsigned errors;
  int drop_percent;
  int fe_gap;
  int unsigned n_cell_writes;
  int max_cells;
  bit unicast_only;

  // coverage tallies
  int unsigned n_frames_written;
  int unsigned n_rx_drops;
  int unsigned n_no_buffer;
  int unsigned n_enqueued;
  int unsigned n_empty_dest;
  int unsigned n_multicast;
  int unsigned n_refused;
  int unsigned n_partial_multicast;
  int unsigned n_none_admitted;
  int unsigned n_reads;
  int unsigned n_done;
  int unsigned n_discards;
  int unsigned n_done_close;
  int unsigned n_frees;
  int unsigned min_free_count;
  int last_done_head;
  int unsigned last_done_edge;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR at edge %0d: %s", edge_count, msg);
    if (errors >= 10) begin
      $display("FAIL buf");
      $finish;
    end
  endfunction

  // egress length of a copy, from the tagging and R-TAG rules
  function automatic int egress_len(input frame_info_t info, input int port);
    int length;
    length = int'(info.length);
    if (info.tagged_in && info.untag[port]) begin
      length -= 4;
    end else if (!info.tagged_in && !info.untag[port]) begin
      length += 4;
    end
    if (info.rtag_in && !info.rtag_out[port]) begin
      length -= 6;
    end else if (!info.rtag_in && info.rtag_out[port]) begin
      length += 6;
    end
    return length & 'hfff;
  endfunction

  function automatic cell_data_t random_data();
    cell_data_t data;
    for (int word = 0; word < CELL_W / 32; word++) begin
      data[word*32+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic int pick_cells();
    int roll;
    int cells;
    roll = $urandom_range(99);
    if (roll < 55) begin
      cells = $urandom_range(2, 1);
    end else if (roll < 90) begin
      cells = $urandom_range(10, 3);
    end else begin
      cells = $urandom_range(MAX_FRAME_CELLS, 11);
    end
    return (cells > max_cells) ? max_cells : cells;
  endfunction

  function automatic void release_cells(input frame_c frame);
    foreach (frame.cells[index]) begin
      if (!in_use[frame.cells[index]]) begin
        fail($sformatf("cell %0d freed while not in use", frame.cells[index]));
      end
      in_use[frame.cells[index]] = 1'b0;
    end
  endfunction

  // agents drive after the falling edge and see the design settle before the rising one
  task automatic tick();
    @(negedge clk);
    while (halted) @(negedge clk);
  endtask

  // front end with a pre-allocated cell, cell writes and drops
  task automatic fe_take_cell(input int port, input int unsigned timeout, output cell_t taken_cell,
                              output bit ok);
    int unsigned waited;
    waited = 0;
    ok = 1'b0;
    while (!alloc_valid[port]) begin
      if (waited >= timeout) begin
        return;
      end
      tick();
      waited++;
    end
    taken_cell = alloc_cell[port];
    if (in_use[taken_cell]) begin
      fail($sformatf("cell %0d handed to port %0d while in use", taken_cell, port));
    end
    in_use[taken_cell] = 1'b1;
    fe_pop[port] = 1'b1;
    tick();
    fe_pop[port] = 1'b0;
    ok = 1'b1;
  endtask

  task automatic fe_write(input int port, input cell_t addr, input cell_t next);
    bit handshake;
    cell_data_t data;
    data              = random_data();
    cell_data[addr]   = data;
    cell_next[addr]   = next;
    fe_wr_valid[port] = 1'b1;
    fe_wr[port]       = '{addr: addr, next: next, data: data};
    do begin
      #1;
      handshake = wr_ready[port];
      tick();
    end while (!handshake);
    fe_wr_valid[port] = 1'b0;
  endtask

  task automatic fe_release(input int port, input frame_c frame);
    bit handshake;
    fe_free_valid[port] = 1'b1;
    fe_free[port] = '{
        head: frame.cells[0],
        tail: frame.cells[frame.cells.size()-1],
        cells: frame_cells_t'(frame.cells.size())
    };
    do begin
      #1;
      handshake = rx_free_ready[port];
      tick();
    end while (!handshake);
    fe_free_valid[port] = 1'b0;
    release_cells(frame);
  endtask

  task automatic fe_run(input int port, input int count);
    cell_t cur;
    cell_t next;
    bit ok;
    cur = held_cell[port];
    for (int number = 0; number < count; number++) begin
      frame_c frame;
      int cells;
      bit aborted;
      frame   = new();
      cells   = pick_cells();
      aborted = 1'b0;
      repeat ($urandom_range(fe_gap)) tick();
      for (int index = 0; index < cells; index++) begin
        fe_take_cell(port, ALLOC_TIMEOUT, next, ok);
        if (!ok) begin
          aborted = 1'b1;
          break;
        end
        fe_write(port, cur, next);
        frame.cells.push_back(cur);
        cur = next;
      end
      if (aborted) begin
        n_no_buffer++;
        if (frame.cells.size() != 0) begin
          fe_release(port, frame);
        end
        continue;
      end
      n_frames_written++;
      if ($urandom_range(99) < drop_percent) begin
        n_rx_drops++;
        fe_release(port, frame);
        continue;
      end
      frame.info = '{
          ver: 1'($urandom),
          stream: stream_t'($urandom),
          stream_valid: 1'($urandom),
          seq: seq_t'($urandom),
          rtag_out: port_mask_t'($urandom),
          rw_da: {16'($urandom), 32'($urandom)},
          rewrite_da: 1'($urandom),
          dei: 1'($urandom),
          pcp: pcp_t'($urandom),
          vid: vid_t'($urandom),
          untag: port_mask_t'($urandom),
          rtag_in: 1'($urandom),
          tagged_in: 1'($urandom),
          cells: frame_cells_t'(cells),
          tail: frame.cells[cells-1],
          length: len_t'((cells - 1) * CELL_BYTES + $urandom_range(CELL_BYTES, 1))
      };
      if (frame.info.length < len_t'(MIN_FRAME_BYTES)) begin
        frame.info.length = len_t'(MIN_FRAME_BYTES);
      end
      frames[int'(frame.cells[0])] = frame;
      enq_todo.push_back(int'(frame.cells[0]));
    end
    held_cell[port] = cur;
  endtask

  // decision pipeline stand-in
  task automatic enq_run();
    bit handshake;
    forever begin
      int head;
      frame_c frame;
      int roll;
      port_t src;
      while (enq_todo.size() == 0) tick();
      head  = enq_todo.pop_front();
      frame = frames[head];
      src   = port_t'($urandom_range(NUM_PORTS - 1));
      roll  = $urandom_range(99);
      if (unicast_only) begin
        frame.dest = port_mask_t'(1) << $urandom_range(NUM_PORTS - 1);
      end else if (roll < 5) begin
        frame.dest = '0;
      end else if (roll < 25) begin
        frame.dest = ~(port_mask_t'(1) << src);
      end else if (roll < 45) begin
        frame.dest = port_mask_t'($urandom) & ~(port_mask_t'(1) << src);
      end else begin
        frame.dest = port_mask_t'(1) << $urandom_range(NUM_PORTS - 1);
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        frame.tc[port] = tc_t'($urandom_range(NUM_TC - 1));
      end
      if (frame.dest == '0) begin
        n_empty_dest++;
      end
      enq_valid = 1'b1;
      enq = '{
          src_port: src,
          head: cell_t'(head),
          dest: frame.dest,
          tc: frame.tc,
          info: frame.info
      };
      do begin
        #1;
        handshake = enq_ready;
        tick();
      end while (!handshake);
      enq_valid = 1'b0;
      enq_pending.push_back(head);
      n_enqueued++;
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(8)) tick();
      end
    end
  endtask

  // port scheduler, picking a valid head for an idle stream
  task automatic sched_run(input int port);
    bit handshake;
    forever begin
      int stream;
      int choice;
      int valid_tc[$];
      tick();
      if (egress_pause) begin
        continue;
      end
      stream = $urandom_range(1);
      if (ctx_busy[2*port+stream]) begin
        stream = 1 - stream;
      end
      if (ctx_busy[2*port+stream]) begin
        continue;
      end
      valid_tc.delete();
      for (int tc = 0; tc < NUM_TC; tc++) begin
        if (qhead[port][tc].valid) begin
          valid_tc.push_back(tc);
        end
      end
      if (valid_tc.size() == 0) begin
        continue;
      end
      if ($urandom_range(1) == 0) begin
        choice = valid_tc[valid_tc.size()-1];
      end else begin
        choice = valid_tc[$urandom_range(valid_tc.size()-1)];
      end
      // some heads are discarded, which takes no context and gets no response
      sc_deq_valid[port] = 1'b1;
      if ($urandom_range(7) == 0) begin
        sc_deq[port] = '{discard: 1'b1, tc: tc_t'(choice), stream: 1'b0};
      end else begin
        ctx_busy[2*port+stream] = 1'b1;
        sc_deq[port] = '{discard: 1'b0, tc: tc_t'(choice), stream: 1'(stream)};
      end
      do begin
        #1;
        handshake = deq_ready[port];
        tick();
      end while (!handshake);
      sc_deq_valid[port] = 1'b0;
    end
  endtask

  // egress context, following the chain from the read data
  task automatic ctx_run(input int ctx);
    bit handshake;
    forever begin
      int head;
      frame_c frame;
      cell_t cur;
      while (ctx_job[ctx].size() == 0) tick();
      head  = ctx_job[ctx].pop_front();
      frame = frames[head];
      if (ctx / 2 == SLOW_PORT) begin
        repeat ($urandom_range(120)) tick();
      end
      cur = cell_t'(head);
      for (int index = 0; index < frame.cells.size(); index++) begin
        if (cur != frame.cells[index]) begin
          fail($sformatf(
               "ctx %0d frame %0d cell %0d is %0d, expected %0d",
               ctx,
               head,
               index,
               cur,
               frame.cells[index]
               ));
        end
        cx_rd_valid[ctx] = 1'b1;
        cx_rd_cell[ctx]  = cur;
        cx_urgent[ctx]   = ($urandom_range(7) == 0);
        do begin
          #1;
          handshake = rd_ready[ctx];
          tick();
        end while (!handshake);
        cx_rd_valid[ctx] = 1'b0;
        while (!ret_valid[ctx]) tick();
        ret_valid[ctx] = 1'b0;
        if (ret_data[ctx] != cell_data[cur]) begin
          fail($sformatf("ctx %0d cell %0d data mismatch", ctx, cur));
        end
        if (ret_next[ctx] != cell_next[cur]) begin
          fail($sformatf(
               "ctx %0d cell %0d next %0d, expected %0d", ctx, cur, ret_next[ctx], cell_next[cur]));
        end
        cur = ret_next[ctx];
      end
      cx_done_valid[ctx] = 1'b1;
      cx_done[ctx] = '{head: cell_t'(head), tail: frame.info.tail, cells: frame.info.cells};
      do begin
        #1;
        handshake = done_ready[ctx];
        tick();
      end while (!handshake);
      cx_done_valid[ctx] = 1'b0;
      if (frame.copies <= 0) begin
        fail($sformatf("completion of frame %0d with no copy outstanding", head));
      end
      frame.copies--;
      n_done++;
      if ((last_done_head == head) && (edge_count - last_done_edge <= 2)) begin
        n_done_close++;
      end
      last_done_head = head;
      last_done_edge = edge_count;
      ctx_busy[ctx]  = 1'b0;
    end
  endtask

  // decision of one enqueue, seen through its events
  function automatic void check_enqueue();
    int head;
    frame_c frame;
    int admitted;
    while (enq_pending.size() != 0) begin
      if (!frames.exists(enq_pending[0])) begin
        void'(enq_pending.pop_front());
        continue;
      end
      frame = frames[enq_pending[0]];
      if (frame.dest != '0) begin
        break;
      end
      frame.decided = 1'b1;
      void'(enq_pending.pop_front());
    end
    if (enq_pending.size() == 0) begin
      fail("admission events with no enqueue pending");
      return;
    end
    head     = enq_pending.pop_front();
    frame    = frames[head];
    admitted = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      int queue;
      bit fits;
      queue = port * NUM_TC + int'(frame.tc[port]);
      fits = (model_queue_cells[queue] + int'(frame.info.cells) <= queue_limit[port]) &&
          (model_port_cells[port] + int'(frame.info.cells) <= port_limit[port]);
      if (enq_ev[port] != (frame.dest[port] && fits)) begin
        fail($sformatf(
             "frame %0d port %0d admitted %0b, expected %0b (queue %0d port %0d cells %0d)",
             head,
             port,
             enq_ev[port],
             frame.dest[port] && fits,
             model_queue_cells[queue],
             model_port_cells[port],
             frame.info.cells
             ));
      end
      if (qdrop_valid[port] != (frame.dest[port] && !fits)) begin
        fail($sformatf(
             "frame %0d port %0d refused %0b, expected %0b",
             head,
             port,
             qdrop_valid[port],
             frame.dest[port] && !fits
             ));
      end
      if (qdrop_valid[port] && (qdrop_reason[port] != DROP_QUEUE_FULL)) begin
        fail("refused copy without DROP_QUEUE_FULL");
      end
      if (frame.dest[port] && fits) begin
        admitted++;
        model_queue[queue].push_back(head);
        model_queue_cells[queue] += int'(frame.info.cells);
        model_port_cells[port] += int'(frame.info.cells);
      end else if (frame.dest[port]) begin
        n_refused++;
      end
    end
    frame.copies   = admitted;
    frame.admitted = admitted;
    frame.decided  = 1'b1;
    if (admitted > 1) begin
      n_multicast++;
    end
    if ((admitted != 0) && (admitted != $countones(frame.dest))) begin
      n_partial_multicast++;
    end
    if (admitted == 0) begin
      n_none_admitted++;
    end
  endfunction

  function automatic void apply_dequeues(input int stage[$]);
    foreach (stage[index]) begin
      int queue;
      int cells;
      queue = stage[index] >> 16;
      cells = stage[index] & 'hffff;
      model_queue_cells[queue] -= cells;
      model_port_cells[queue/NUM_TC] -= cells;
    end
  endfunction

  // one monitor process, so the model sees every edge in a fixed order
  always @(posedge clk) begin
    if (rst_n && !halted) begin
      edge_count++;

      // a dequeue seen at edge e counts for the enqueue whose events are seen at e + 2
      apply_dequeues(deq_stage_one);
      deq_stage_one = deq_stage_now;
      deq_stage_now.delete();

      if ((enq_ev | qdrop_valid) != '0) begin
        check_enqueue();
        progress_edge = edge_count;
      end

      // head caches against the model
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int tc = 0; tc < NUM_TC; tc++) begin
          int queue;
          queue = port * NUM_TC + tc;
          if (qhead[port][tc].valid) begin
            head_wait[queue] = 0;
            if (model_queue[queue].size() == 0) begin
              fail($sformatf("queue %0d.%0d head valid but queue empty", port, tc));
            end else if (int'(qhead[port][tc].head) != model_queue[queue][0]) begin
              fail($sformatf(
                   "queue %0d.%0d head %0d, expected %0d",
                   port,
                   tc,
                   qhead[port][tc].head,
                   model_queue[queue][0]
                   ));
            end else if (int'(qhead[port][tc].egress_len) != egress_len(
                    frames[model_queue[queue][0]].info, port
                )) begin
              fail($sformatf(
                   "queue %0d.%0d head length %0d, expected %0d",
                   port,
                   tc,
                   qhead[port][tc].egress_len,
                   egress_len(
                       frames[model_queue[queue][0]].info, port
                   )
                   ));
            end
          end else if (model_queue[queue].size() != 0) begin
            head_wait[queue]++;
            if (head_wait[queue] > HEAD_REFILL_LIMIT) begin
              fail($sformatf("queue %0d.%0d head not refilled", port, tc));
              head_wait[queue] = 0;
            end
          end
        end
      end

      // dequeues
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (deq_valid[port] && deq_ready[port]) begin
          int queue;
          int head;
          queue = port * NUM_TC + int'(deq[port].tc);
          if (model_queue[queue].size() == 0) begin
            fail($sformatf("dequeue from empty queue %0d.%0d", port, deq[port].tc));
          end else begin
            head = model_queue[queue].pop_front();
            if (deq[port].discard) begin
              // the copy is released by the queue manager itself
              if (frames[head].copies <= 0) begin
                fail($sformatf("discard of frame %0d with no copy outstanding", head));
              end
              frames[head].copies--;
              n_discards++;
            end else begin
              rsp_expect[port].push_back(head);
              rsp_expect_stream[port].push_back(int'(deq[port].stream));
            end
            deq_stage_now.push_back((queue << 16) | int'(frames[head].info.cells));
          end
          progress_edge = edge_count;
        end
      end

      // responses in request order per port
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (rsp_valid[port]) begin
          if (rsp_expect[port].size() == 0) begin
            fail($sformatf("unexpected response on port %0d", port));
          end else begin
            int head;
            int stream;
            head   = rsp_expect[port].pop_front();
            stream = rsp_expect_stream[port].pop_front();
            if ((int'(rsp[port].head) != head) || (int'(rsp[port].stream) != stream)) begin
              fail($sformatf(
                   "port %0d response head %0d stream %0d, expected %0d %0d",
                   port,
                   rsp[port].head,
                   rsp[port].stream,
                   head,
                   stream
                   ));
            end else begin
              if (rsp[port].info != frames[head].info) begin
                fail($sformatf("port %0d response info of frame %0d differs", port, head));
              end
              if (int'(rsp[port].egress_len) != egress_len(frames[head].info, port)) begin
                fail($sformatf(
                     "port %0d response length %0d, expected %0d",
                     port,
                     rsp[port].egress_len,
                     egress_len(
                         frames[head].info, port
                     )
                     ));
              end
              ctx_job[2*port+stream].push_back(head);
            end
          end
        end
      end

      // Urgent reads go first, then 10G contexts and ports. Each side of the cell RAM is
      // served within two cycles.
      if (((rd_ready & ~rd_urgent) != '0) && ((rd_valid & rd_urgent) != '0)) begin
        fail("read granted past an urgent request");
      end
      if (((rd_ready & ~FAST_CTX) != '0) && ((rd_valid & rd_urgent) == '0)
          && ((rd_valid & FAST_CTX) != '0)) begin
        fail("read granted past a 10G context");
      end
      if (((wr_ready & ~FAST_PORTS) != '0) && ((wr_valid & FAST_PORTS) != '0)) begin
        fail("cell write granted past a 10G port");
      end
      if (((done_ready & ~FAST_CTX) != '0) && ((done_valid & FAST_CTX) != '0)) begin
        fail("completion taken past a 10G context");
      end
      if ((wr_valid == '0) && (rd_valid != '0) && (rd_ready == '0)) begin
        fail("unused write slot not lent to a waiting read");
      end
      read_starved  = (rd_valid != '0) && (rd_ready == '0) ? read_starved + 1 : 0;
      write_starved = (wr_valid != '0) && (wr_ready == '0) ? write_starved + 1 : 0;
      if ((read_starved > 1) || (write_starved > 1)) begin
        fail($sformatf(
             "cell RAM side waited %0d cycles", (read_starved > 1) ? read_starved : write_starved));
      end

      // read data exactly BUF_RD_LAT cycles after the grant
      if (!$onehot0(rd_data_valid)) begin
        fail("read data for two contexts in one cycle");
      end
      if (wr_ready != '0 && rd_ready != '0) begin
        fail("cell write and read granted in one cycle");
      end
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        bit due;
        due = (read_due[ctx].size() != 0) && (read_due[ctx][0] == int'(edge_count));
        if (rd_data_valid[ctx] != due) begin
          fail($sformatf("ctx %0d read data valid %0b, expected %0b", ctx, rd_data_valid[ctx], due
               ));
        end
        if (due) begin
          void'(read_due[ctx].pop_front());
          ret_valid[ctx] = 1'b1;
          ret_data[ctx]  = rd_data;
          ret_next[ctx]  = rd_next;
        end
        if (rd_valid[ctx] && rd_ready[ctx]) begin
          read_due[ctx].push_back(int'(edge_count) + BUF_RD_LAT);
          n_reads++;
          progress_edge = edge_count;
        end
      end

      // chains released by the queue manager
      if (q_free_valid && q_free_ready) begin
        int head;
        head = int'(q_free.head);
        progress_edge = edge_count;
        n_frees++;
        if (!frames.exists(head)) begin
          fail($sformatf("free of unknown frame %0d", head));
        end else begin
          frame_c frame;
          frame = frames[head];
          if (!frame.decided) begin
            int index;
            index = -1;
            foreach (enq_pending[pos]) begin
              if ((index < 0) && (enq_pending[pos] == head)) begin
                index = pos;
              end
            end
            if ((index < 0) || (frame.dest != '0)) begin
              fail($sformatf("frame %0d freed before its admission", head));
            end else begin
              for (int pos = 0; pos < index; pos++) begin
                if (frames[enq_pending[pos]].dest != '0) begin
                  fail($sformatf("frame %0d freed ahead of an earlier enqueue", head));
                end
                frames[enq_pending[pos]].decided = 1'b1;
              end
              frame.decided = 1'b1;
              repeat (index + 1) void'(enq_pending.pop_front());
            end
          end
          if (frame.copies != 0) begin
            fail($sformatf("frame %0d freed with %0d copies outstanding", head, frame.copies));
          end
          if ((q_free.tail != frame.cells[frame.cells.size()-1]) ||
              (int'(q_free.cells) != frame.cells.size())) begin
            fail($sformatf(
                 "frame %0d freed with tail %0d cells %0d", head, q_free.tail, q_free.cells));
          end
          release_cells(frame);
          frames.delete(head);
        end
      end

      if ((wr_valid & wr_ready) != '0) begin
        n_cell_writes++;
      end
      if ((wr_valid & wr_ready) != '0 || (alloc_pop != '0) || ((rx_free_valid & rx_free_ready) != '0)
          || (enq_valid && enq_ready) || ((done_valid & done_ready) != '0)) begin
        progress_edge = edge_count;
      end
      if (free_count < min_free_count) begin
        min_free_count = free_count;
      end
      if (traffic_on && !egress_pause && (edge_count - progress_edge > STALL_LIMIT)) begin
        fail("no progress: deadlock");
        $display("FAIL buf");
        $finish;
      end
    end
  end

  function automatic bit idle();
    int busy;
    busy = 0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      busy += ctx_busy[ctx];
    end
    return (frames.size() == 0) && (enq_todo.size() == 0) && (busy == 0);
  endfunction

  task automatic drain(input string phase);
    int unsigned start;
    start = edge_count;
    while (!idle()) begin
      tick();
      if (edge_count - start > 400000) begin
        fail($sformatf("%s: traffic did not drain (%0d frames left)", phase, frames.size()));
        $display("FAIL buf");
        $finish;
      end
    end
    repeat (50) tick();
  endtask

  function automatic void check_idle_state(input string phase);
    int held;
    held = 0;
    foreach (in_use[index]) begin
      held += in_use[index];
    end
    if (held != NUM_PORTS) begin
      fail($sformatf("%s: %0d cells in use, expected one per front end", phase, held));
    end
    if (int'(free_count) != NUM_CELLS - held) begin
      fail($sformatf("%s: free count %0d, expected %0d", phase, free_count, NUM_CELLS - held));
    end
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if ((model_queue[queue].size() != 0) || (model_queue_cells[queue] != 0)) begin
        fail($sformatf("%s: model queue %0d not empty", phase, queue));
      end
      if (qhead[queue/NUM_TC][queue%NUM_TC].valid) begin
        fail($sformatf("%s: queue %0d head still valid", phase, queue));
      end
    end
    if (enq_pending.size() != 0) begin
      fail($sformatf("%s: %0d enqueues never decided", phase, enq_pending.size()));
    end
  endfunction

  task automatic run_front_ends(input int count);
    fork
      begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          automatic int fe_port = port;
          fork
            fe_run(fe_port, count);
          join_none
        end
        wait fork;
      end
    join
  endtask

  // take every cell once, check they are distinct, then give them back
  task automatic sweep_all_cells();
    cell_t taken[$];
    cell_t taken_cell;
    bit ok;
    for (int port = 0; port < NUM_PORTS; port++) begin
      frame_c single;
      single = new();
      single.cells.push_back(held_cell[port]);
      fe_release(port, single);
    end
    repeat (20) tick();
    if (int'(free_count) != NUM_CELLS) begin
      fail($sformatf("sweep: free count %0d before taking every cell", free_count));
    end
    // a cell parked in one port's slot is not offered to another, so take from any port
    for (int round = 0; round < NUM_CELLS; round++) begin
      int unsigned waited;
      int port;
      waited = 0;
      port   = -1;
      while (port < 0) begin
        for (int candidate = 0; candidate < NUM_PORTS; candidate++) begin
          if ((port < 0) && alloc_valid[(round+candidate)%NUM_PORTS]) begin
            port = (round + candidate) % NUM_PORTS;
          end
        end
        if (port < 0) begin
          if (waited >= 2000) begin
            break;
          end
          tick();
          waited++;
        end
      end
      if (port < 0) begin
        fail($sformatf("sweep: only %0d cells could be taken", round));
        break;
      end
      fe_take_cell(port, 0, taken_cell, ok);
      taken.push_back(taken_cell);
    end
    repeat (50) tick();
    if ((alloc_valid != '0) || (free_count != '0)) begin
      fail($sformatf(
           "sweep: cells still offered (valid %b, free count %0d)", alloc_valid, free_count));
    end
    if (taken.size() != NUM_CELLS) begin
      fail("sweep: cell count short");
    end
    foreach (taken[index]) begin
      frame_c single;
      single = new();
      single.cells.push_back(taken[index]);
      fe_release(index % NUM_PORTS, single);
    end
    repeat (20) tick();
    if (int'(free_count) != NUM_CELLS) begin
      fail($sformatf("sweep: free count %0d after returning every cell", free_count));
    end
  endtask

  task automatic clear_drivers();
    for (int port = 0; port < NUM_PORTS; port++) begin
      fe_pop[port] = 1'b0;
      fe_wr_valid[port] = 1'b0;
      fe_wr[port] = '0;
      fe_free_valid[port] = 1'b0;
      fe_free[port] = '0;
      sc_deq_valid[port] = 1'b0;
      sc_deq[port] = '0;
    end
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      cx_rd_valid[ctx] = 1'b0;
      cx_rd_cell[ctx] = '0;
      cx_urgent[ctx] = 1'b0;
      cx_done_valid[ctx] = 1'b0;
      cx_done[ctx] = '0;
    end
    enq_valid = 1'b0;
    enq = '0;
  endtask

  // agents stay frozen, so this drives the ports directly
  task automatic check_after_reset();
    bit seen[NUM_CELLS];
    int unsigned waited;
    waited = 0;
    while (!init_done) @(negedge clk);
    repeat (20) @(negedge clk);
    if (int'(free_count) != NUM_CELLS) begin
      fail($sformatf("reset: free count %0d", free_count));
    end
    if ((rsp_valid != '0) || (enq_ev != '0) || (qdrop_valid != '0) || q_free_valid
        || (rd_data_valid != '0)) begin
      fail("reset: events after reset with no traffic");
    end
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (qhead[queue/NUM_TC][queue%NUM_TC].valid) begin
        fail($sformatf("reset: queue %0d head valid", queue));
      end
    end
    for (int round = 0; round < NUM_CELLS; round++) begin
      int port;
      port = -1;
      while ((port < 0) && (waited < 100000)) begin
        for (int candidate = 0; candidate < NUM_PORTS; candidate++) begin
          if ((port < 0) && alloc_valid[candidate]) begin
            port = candidate;
          end
        end
        if (port < 0) begin
          @(negedge clk);
          waited++;
        end
      end
      if (port < 0) begin
        fail($sformatf("reset: only %0d cells after reset", round));
        break;
      end
      if (seen[alloc_cell[port]]) begin
        fail($sformatf("reset: cell %0d handed out twice", alloc_cell[port]));
      end
      seen[alloc_cell[port]] = 1'b1;
      fe_pop[port] = 1'b1;
      @(negedge clk);
      fe_pop[port] = 1'b0;
    end
    repeat (50) @(negedge clk);
    if ((alloc_valid != '0) || (free_count != '0)) begin
      fail($sformatf("reset: cells offered after all were taken (free count %0d)", free_count));
    end
  endtask

  task automatic set_limits(input int port, input int queue_cells, input int port_cells);
    queue_limit[port] = queue_cells;
    port_limit[port] = port_cells;
    port_cfg[port].queue_limit = cell_cnt_t'(queue_cells);
    port_cfg[port].port_limit = cell_cnt_t'(port_cells);
  endtask

  initial begin
    int frames_per_port;
    cell_t taken_cell;
    bit ok;
    if (!$value$plusargs("frames=%d", frames_per_port)) begin
      frames_per_port = 300;
    end
    port_cfg = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      set_limits(port, 512, 1536);
      fe_pop[port] = 1'b0;
      fe_wr_valid[port] = 1'b0;
      fe_wr[port] = '0;
      fe_free_valid[port] = 1'b0;
      fe_free[port] = '0;
      sc_deq_valid[port] = 1'b0;
      sc_deq[port] = '0;
    end
    set_limits(SLOW_PORT, 12, 30);
    set_limits(TIGHT_PORT, 40, 64);
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      cx_rd_valid[ctx] = 1'b0;
      cx_rd_cell[ctx] = '0;
      cx_urgent[ctx] = 1'b0;
      cx_done_valid[ctx] = 1'b0;
      cx_done[ctx] = '0;
      ctx_busy[ctx] = 1'b0;
      ret_valid[ctx] = 1'b0;
    end
    enq_valid = 1'b0;
    enq = '0;
    drop_percent = 5;
    fe_gap = 6;
    max_cells = MAX_FRAME_CELLS;
    min_free_count = NUM_CELLS;
    last_done_head = -1;

    repeat (4) tick();
    rst_n = 1'b1;
    tick();
    while (!init_done) tick();

    fork
      enq_run();
    join_none
    for (int port = 0; port < NUM_PORTS; port++) begin
      automatic int sc_port = port;
      fork
        sched_run(sc_port);
      join_none
    end
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      automatic int cx = ctx;
      fork
        ctx_run(cx);
      join_none
    end

    // every front end holds one pre-allocated cell
    for (int port = 0; port < NUM_PORTS; port++) begin
      cell_t taken_cell;
      bit ok;
      fe_take_cell(port, 1000, taken_cell, ok);
      if (!ok) begin
        fail("no cell after reset");
      end
      held_cell[port] = taken_cell;
    end
    traffic_on = 1'b1;

    // random traffic with one slow port and one tight port
    $display("phase random: %0d frames per port", frames_per_port);
    run_front_ends(frames_per_port);
    drain("random");
    check_idle_state("random");

    // buffer exhaustion, egress stopped until front ends run out of cells
    $display("phase exhaustion");
    for (int port = 0; port < NUM_PORTS; port++) begin
      set_limits(port, NUM_CELLS, NUM_CELLS);
    end
    egress_pause = 1'b1;
    drop_percent = 0;
    fork
      begin
        int unsigned start;
        start = edge_count;
        while ((n_no_buffer < 40) && (edge_count - start < 200000)) tick();
        egress_pause = 1'b0;
      end
    join_none
    run_front_ends(frames_per_port / 2);
    wait (!egress_pause);
    drain("exhaustion");
    check_idle_state("exhaustion");

    // multicast into full queues with small frames
    $display("phase multicast");
    for (int port = 0; port < NUM_PORTS; port++) begin
      set_limits(port, 6, 20);
    end
    max_cells = 4;
    run_front_ends(frames_per_port / 2);
    drain("multicast");
    check_idle_state("multicast");

    // saturation with 64-byte unicast frames and no gaps between cells
    $display("phase saturation");
    for (int port = 0; port < NUM_PORTS; port++) begin
      set_limits(port, NUM_CELLS, NUM_CELLS);
    end
    max_cells = 1;
    drop_percent = 0;
    fe_gap = 0;
    unicast_only = 1'b1;
    begin
      int unsigned start;
      int unsigned writes;
      int unsigned reads;
      int unsigned completions;
      int unsigned cycles;
      start = edge_count;
      writes = n_cell_writes;
      reads = n_reads;
      completions = n_done;
      run_front_ends(frames_per_port);
      drain("saturation");
      cycles = edge_count - start;
      $display("saturation: %0d cycles, %.3f cell writes, %.3f cell reads, %.3f frames out a cycle",
               cycles, real'(n_cell_writes - writes) / cycles, real'(n_reads - reads) / cycles,
               real'(n_done - completions) / cycles);
      if (real'(n_done - completions) / cycles < 0.15) begin
        fail("saturation: fewer than 0.15 frames a cycle");
      end
    end
    check_idle_state("saturation");

    $display("phase sweep");
    traffic_on = 1'b0;
    sweep_all_cells();

    // reset in the middle of traffic, after which the design must come back empty
    $display("phase reset");
    for (int port = 0; port < NUM_PORTS; port++) begin
      fe_take_cell(port, 1000, taken_cell, ok);
      held_cell[port] = taken_cell;
      set_limits(port, 64, 256);
    end
    max_cells = MAX_FRAME_CELLS;
    drop_percent = 5;
    fe_gap = 2;
    unicast_only = 1'b0;
    traffic_on = 1'b1;
    fork
      run_front_ends(100000);
    join_none
    repeat (3000) tick();
    halted = 1'b1;
    traffic_on = 1'b0;
    clear_drivers();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    check_after_reset();

    $display("frames %0d, rx drops %0d, no buffer %0d, enqueued %0d, empty dest %0d",
             n_frames_written, n_rx_drops, n_no_buffer, n_enqueued, n_empty_dest);
    $display("multicast %0d, partial %0d, none admitted %0d, refused copies %0d", n_multicast,
             n_partial_multicast, n_none_admitted, n_refused);
    $display("reads %0d, completions %0d (close pairs %0d), frees %0d, min free count %0d",
             n_reads, n_done, n_done_close, n_frees, min_free_count);
    $display("discarded heads %0d", n_discards);

    // the run must have reached its corner cases
    if (n_no_buffer == 0) fail("coverage: buffer never ran out");
    if (n_partial_multicast == 0) fail("coverage: no multicast with a refused copy");
    if (n_none_admitted == 0) fail("coverage: no frame with every copy refused");
    if (n_empty_dest == 0) fail("coverage: no frame with an empty destination set");
    if (n_rx_drops == 0) fail("coverage: no front-end drop");
    if (n_done_close == 0) fail("coverage: no back-to-back completions of one frame");
    if (n_discards == 0) fail("coverage: no head discarded");
    if (min_free_count > 16) fail("coverage: buffer not exhausted");
    if ((g_fifo_check[0].fills == 0) || (g_fifo_check[1].fills == 0)
        || (g_fifo_check[2].fills == 0)) begin
      fail("coverage: a FIFO of a depth that is not a power of two never filled");
    end
    $display("FIFOs of depth 3, 5 and 6 full in %0d, %0d and %0d cycles", g_fifo_check[0].fills,
             g_fifo_check[1].fills, g_fifo_check[2].fills);

    if (errors == 0) begin
      $display("PASS buf");
    end else begin
      $display("FAIL buf");
    end
    $finish;
  end

endmodule

