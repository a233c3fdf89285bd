// Reference counts of 8 cells, with completions from contexts 0, 1 and 4 and discarded queue
// heads, and one-cell frames (the chain fields are carried, not used). One frame head, chosen
// at reset, is watched through any number of uses: its copies complete in any order and from
// several contexts at once, or the frame is dropped without a copy.
module ct_qm_release_formal
  import ct_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic  [NUM_CTX-1:0] done_valid_i,
    input done_t [NUM_CTX-1:0] done_i,

    input logic  discard_valid_i,
    input done_t discard_i,

    input logic       count_wr_i,
    input cell_t      count_head_i,
    input logic [3:0] count_i,

    input logic      drop_i,
    input free_req_t drop_req_i,
    input logic      free_ready_i,
    input cell_t     watch_i
);

  localparam int unsigned CELLS = 8;
  localparam logic [NUM_CTX-1:0] ACTIVE = NUM_CTX'(16'h0013);
  localparam int unsigned FREE_BOUND = 19;

  logic [NUM_CTX-1:0] done_ready;
  logic discard_ready;
  logic count_busy;
  logic drop_full;
  logic free_valid;
  free_req_t free;

  ct_qm_release #(
      .CELLS(CELLS)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .done_valid_i(done_valid_i),
      .done_i      (done_i),
      .done_ready_o(done_ready),
      .discard_valid_i(discard_valid_i),
      .discard_i(discard_i),
      .discard_ready_o(discard_ready),
      .count_wr_i  (count_wr_i),
      .count_head_i(count_head_i),
      .count_i     (count_i),
      .count_busy_o(count_busy),
      .drop_i      (drop_i),
      .drop_req_i  (drop_req_i),
      .drop_full_o (drop_full),
      .free_valid_o(free_valid),
      .free_o      (free),
      .free_ready_i(free_ready_i)
  );

  // reset in the first cycle only, and one watched head
  logic started_q = 1'b0;
  cell_t watch_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!rst_ni) begin
      watch_q <= watch_i;
    end
  end

  // the watched frame: live from its count write or drop until its free is taken
  logic live_q;
  logic dropped_q;
  logic [3:0] copies_q;
  logic [3:0] offered;
  logic taken;
  logic freed;
  logic [7:0] wait_q;

  always_comb begin
    offered = '0;
    taken   = 1'b0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (done_valid_i[ctx] && (done_i[ctx].head == watch_q)) begin
        offered = offered + 1'b1;
        taken   = taken || done_ready[ctx];
      end
    end
    if (discard_valid_i && (discard_i.head == watch_q)) begin
      offered = offered + 1'b1;
      taken   = taken || discard_ready;
    end
  end

  assign freed = free_valid && free_ready_i && (free.head == watch_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q    <= 1'b0;
      dropped_q <= 1'b0;
      copies_q  <= '0;
      wait_q    <= '0;
    end else begin
      if ((count_wr_i && (count_head_i == watch_q)) || (drop_i && (drop_req_i.head == watch_q))) begin
        live_q    <= 1'b1;
        dropped_q <= drop_i;
        copies_q  <= count_wr_i ? count_i : '0;
      end else begin
        if (freed) begin
          live_q <= 1'b0;
        end
        copies_q <= copies_q - 4'(taken);
      end
      if (live_q && (copies_q == '0) && !freed) begin
        wait_q <= wait_q + 8'(free_ready_i);
      end else begin
        wait_q <= '0;
      end
    end
  end

  // the queue manager's side
  logic [NUM_CTX-1:0] wait_done_q;
  done_t [NUM_CTX-1:0] done_q;
  logic wait_discard_q;
  done_t discard_q;

  always_ff @(posedge clk_i) begin
    wait_done_q <= done_valid_i & ~done_ready & ACTIVE;
    wait_discard_q <= discard_valid_i && !discard_ready;
    discard_q <= discard_i;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (ACTIVE[ctx]) begin
        done_q[ctx] <= done_i[ctx];
      end
    end
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (32'(watch_i) < CELLS);
    if (rst_ni) begin
      assume (watch_i == watch_q);
      assume ((done_valid_i & ~ACTIVE) == '0);
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (wait_done_q[ctx]) begin
          assume (done_valid_i[ctx] && (done_i[ctx] == done_q[ctx]));
        end
        if (done_valid_i[ctx]) begin
          assume ((32'(done_i[ctx].head) < CELLS) && (done_i[ctx].tail == done_i[ctx].head)
                  && (done_i[ctx].cells == frame_cells_t'(1)));
        end
      end
      if (wait_discard_q) begin
        assume (discard_valid_i && (discard_i == discard_q));
      end
      if (discard_valid_i) begin
        assume ((32'(discard_i.head) < CELLS) && (discard_i.tail == discard_i.head)
                && (discard_i.cells == frame_cells_t'(1)));
      end
      assume (!(count_wr_i && (count_busy || drop_i)));
      assume (!drop_i || !drop_full);
      if (count_wr_i) begin
        assume ((count_i != '0) && (32'(count_i) <= NUM_PORTS) && (32'(count_head_i) < CELLS));
      end
      if (drop_i) begin
        assume ((32'(drop_req_i.head) < CELLS) && (drop_req_i.tail == drop_req_i.head)
                && (drop_req_i.cells == frame_cells_t'(1)));
      end

      // a head is enqueued again only after its free, and its copies complete once each
      if (count_wr_i && (count_head_i == watch_q)) begin
        assume (!live_q);
      end
      if (drop_i && (drop_req_i.head == watch_q)) begin
        assume (!live_q);
      end
      assume (offered <= (live_q ? copies_q : '0));
    end
  end

  // properties
  always_comb begin
    if (rst_ni) begin
      // freed once, after the last copy
      if (freed) begin
        assert (live_q && (copies_q == '0));
      end

      // and within FREE_BOUND ready cycles of its last copy
      assert (wait_q < 8'(FREE_BOUND));
      if (!(live_q && (copies_q == '0))) begin
        assert (wait_q == '0);
      end
    end
  end

  // where the watched frame is: its count in the RAM with a pending write applied, its
  // completions in the queue, and its chain in the release or drop queue
  logic [3:0] ram_count;
  logic [1:0] in_done;
  logic done_in_range;
  logic [2:0] in_release;
  logic [1:0] in_drop;
  logic pushing;

  always_comb begin
    if (u_dut.count_wr_q && (u_dut.count_head_q == watch_q)) begin
      ram_count = 4'(u_dut.count_q);
    end else if (u_dut.update_q && (u_dut.update_done_q.head == watch_q)) begin
      ram_count = 4'(u_dut.count_rdata) - 1'b1;
    end else begin
      ram_count = 4'(u_dut.u_count_ram.g_flops.mem_q[watch_q[2:0]]);
    end

    in_done = '0;
    done_in_range = 1'b1;
    for (int entry = 0; entry < 2; entry++) begin
      if (entry < 32'(u_dut.u_done_fifo.count_q)) begin
        done_in_range = done_in_range && (32'(done_t'(u_dut.u_done_fifo.mem_q[1'(u_dut.u_done_fifo.rd_ptr_q
            + 1'(entry))]).head) < CELLS);
      end
      if ((entry < 32'(u_dut.u_done_fifo.count_q))
          && (done_t'(u_dut.u_done_fifo.mem_q[1'(u_dut.u_done_fifo.rd_ptr_q + 1'(entry))]).head == watch_q)) begin
        in_done = in_done + 1'b1;
      end
    end
    in_release = '0;
    for (int entry = 0; entry < 4; entry++) begin
      if ((entry < 32'(u_dut.u_release_fifo.count_q))
          && (free_req_t'(u_dut.u_release_fifo.mem_q[2'(u_dut.u_release_fifo.rd_ptr_q + 2'(entry))]).head == watch_q)) begin
        in_release = in_release + 1'b1;
      end
    end
    in_drop = '0;
    for (int entry = 0; entry < 2; entry++) begin
      if ((entry < 32'(u_dut.u_drop_fifo.count_q))
          && (free_req_t'(u_dut.u_drop_fifo.mem_q[1'(u_dut.u_drop_fifo.rd_ptr_q + 1'(entry))]).head == watch_q)) begin
        in_drop = in_drop + 1'b1;
      end
    end
  end

  assign pushing = u_dut.release_push && (u_dut.update_done_q.head == watch_q);

  always_comb begin
    if (rst_ni) begin
      // nothing of the frame is in flight unless it is live
      if (!live_q) begin
        assert ((in_done == '0) && (in_release == '0) && (in_drop == '0) && !pushing);
        assert (!(u_dut.count_wr_q && (u_dut.count_head_q == watch_q)));
        assert (!(u_dut.update_q && (u_dut.update_done_q.head == watch_q)));
        assert (copies_q == '0);
      end

      // a forwarded frame counts its copies not yet completed, and is queued for release
      // exactly when its count reaches zero
      if (live_q && !dropped_q) begin
        assert ((copies_q <= 4'(NUM_PORTS)) && (5'(ram_count) == 5'(copies_q) + 5'(in_done)));
        assert (in_drop == '0);
        assert (32'(in_release) + 32'(pushing) == ((ram_count == '0) ? 1 : 0));
        assert (!pushing || (ram_count == '0));
      end

      // a dropped frame is in the drop queue only
      if (live_q && dropped_q) begin
        assert ((in_drop == 2'd1) && (in_release == '0) && !pushing && (in_done == '0));
        assert (copies_q == '0);
        assert (!(u_dut.count_wr_q && (u_dut.count_head_q == watch_q)));
        assert (!(u_dut.update_q && (u_dut.update_done_q.head == watch_q)));
      end

      // the count read for an update is still in the RAM
      if (u_dut.update_q) begin
        assert (u_dut.count_rdata == u_dut.u_count_ram.g_flops.mem_q[u_dut.update_done_q.head[2:0]]);
        assert (32'(u_dut.update_done_q.head) < CELLS);
      end
      if (u_dut.count_wr_q) begin
        assert (32'(u_dut.count_head_q) < CELLS);
      end
      assert (done_in_range);
    end
  end

  // An upper bound on the ready cycles still needed to free the watched frame, which falls in
  // every ready cycle and never rises. Each chain ahead in its queue costs two ready cycles
  // (itself and a chain of the other queue), and each completion ahead of its last one costs
  // up to three cycles (a count write, the read and the write back).
  logic done_first;
  logic done_second;
  logic watch_update;
  logic drop_first;
  logic release_first;
  logic [1:0] release_index;
  logic drop_index;
  logic [2:0] head_cost;
  logic [3:0] done_cost;
  logic [3:0] ahead;
  logic [5:0] rank;

  always_comb begin
    done_first = (u_dut.u_done_fifo.count_q != '0)
        && (u_dut.u_done_fifo.mem_q[u_dut.u_done_fifo.rd_ptr_q].head == watch_q);
    done_second = (32'(u_dut.u_done_fifo.count_q) == 2)
        && (u_dut.u_done_fifo.mem_q[1'(u_dut.u_done_fifo.rd_ptr_q + 1'b1)].head == watch_q);
    watch_update = u_dut.update_q && (u_dut.update_done_q.head == watch_q);

    drop_first = u_dut.stall_q ? u_dut.stall_pick_q : (u_dut.drop_turn_q || u_dut.release_empty);
    release_first = u_dut.stall_q ? !u_dut.stall_pick_q : !u_dut.drop_turn_q;

    release_index = '0;
    for (int entry = 0; entry < 4; entry++) begin
      if ((entry < 32'(u_dut.u_release_fifo.count_q))
          && (u_dut.u_release_fifo.mem_q[2'(u_dut.u_release_fifo.rd_ptr_q + 2'(entry))].head == watch_q)) begin
        release_index = 2'(entry);
      end
    end
    drop_index = 1'b0;
    if ((32'(u_dut.u_drop_fifo.count_q) == 2)
        && (u_dut.u_drop_fifo.mem_q[1'(u_dut.u_drop_fifo.rd_ptr_q + 1'b1)].head == watch_q)) begin
      drop_index = 1'b1;
    end

    // a count write can slip in after a write back or while the release queue is full
    if (u_dut.count_wr_q || u_dut.update_q || u_dut.release_full) begin
      head_cost = 3'd3;
    end else begin
      head_cost = 3'd2;
    end
    done_cost = '0;
    if (u_dut.update_q && (watch_update || done_first || done_second)) begin
      done_cost = done_cost + 1'b1;
    end
    if (done_first || done_second) begin
      done_cost = done_cost + 4'(head_cost);
    end
    if (done_second) begin
      done_cost = done_cost + 4'd3;
    end
    ahead = 4'(u_dut.u_release_fifo.count_q);
    if (u_dut.update_q && (done_first || done_second)) begin
      ahead = ahead + 1'b1;
    end
    if (done_second && !done_first) begin
      ahead = ahead + 1'b1;
    end

    if (dropped_q) begin
      rank = 6'(release_first) + 6'(2 * drop_index) + 1'b1;
    end else if (in_release != '0) begin
      rank = 6'(drop_first) + 6'(2 * release_index) + 1'b1;
    end else begin
      rank = 6'(done_cost) + 6'(drop_first) + 6'(2 * ahead) + 1'b1;
    end
  end

  // cycles waited and still to wait
  always_comb begin
    if (rst_ni && live_q && (copies_q == '0)) begin
      assert (8'(wait_q) + 8'(rank) < 8'(FREE_BOUND));
    end
  end

endmodule
