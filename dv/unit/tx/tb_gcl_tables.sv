module tb_gcl_tables;
  import ct_pkg::*;

  localparam int unsigned CLK_HALF_NS = 2;
  localparam int unsigned NUM_ENTRIES = NUM_PORTS * GCL_DEPTH;
  localparam int unsigned ENTRY_W = $bits(gcl_entry_t);
  localparam int unsigned TIMEOUT = 2000;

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
  gcl_entry_t [NUM_PORTS-1:0] rd_data;
  logic [NUM_PORTS-1:0] written;
  logic init_done;

  always #(CLK_HALF_NS) clk = !clk;

  ct_gcl_tables dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ver_i      (ver),
      .req_valid_i(req_valid),
      .req_i      (req),
      .req_ready_o(req_ready),
      .rsp_valid_o(rsp_valid),
      .rsp_o      (rsp),
      .sync_req_i (sync_req),
      .sync_done_o(sync_done),
      .rd_en_i    (rd_en),
      .rd_bank_i  (rd_bank),
      .rd_addr_i  (rd_addr),
      .rd_data_o  (rd_data),
      .written_o  (written),
      .init_done_o(init_done)
  );

  gcl_entry_t model[2][NUM_ENTRIES];
  logic [NUM_PORTS-1:0] model_written = '0;
  int unsigned seed;
  int errors = 0;
  int reads = 0;
  int engine_reads = 0;
  int syncs = 0;
  bit engines_on = 1'b0;
  bit syncing = 1'b0;
  logic [NUM_PORTS-1:0] expect_rd = '0;
  gcl_entry_t [NUM_PORTS-1:0] expect_data;
  logic [NUM_PORTS-1:0][GCL_AW-1:0] expect_addr;
  logic [NUM_PORTS-1:0] expect_bank;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR @%0t: %s", $time, what);
  endtask

  // list engines read the operational bank at random, and every read is checked a cycle later
  always @(negedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (expect_rd[port]) begin
        engine_reads++;
        if (rd_data[port] !== expect_data[port]) begin
          fail($sformatf("port %0d engine read %h, expected %h (bank %0d entry %0d, other %h, sync %0d)", port, rd_data[port],
                         expect_data[port], expect_bank[port], expect_addr[port], model[!expect_bank[port]][port*GCL_DEPTH+int'(expect_addr[port])], syncing));
        end
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic enable;
      logic [GCL_AW-1:0] addr;
      enable = engines_on && ($urandom % 3 == 0);
      addr = GCL_AW'($urandom);
      rd_en[port] = enable;
      rd_bank[port] = ver;
      rd_addr[port] = addr;
      expect_rd[port] = enable;
      expect_addr[port] = addr;
      expect_bank[port] = ver;
      expect_data[port] = model[ver][port*GCL_DEPTH+int'(addr)];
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
      model[!ver][index] = entry;
      model_written[index/GCL_DEPTH] = 1'b1;
    end else begin
      reads++;
      if (result.data[ENTRY_W-1:0] !== model[view ? ver : !ver][index]
          || result.data[TBL_DATA_W-1] !== 1'b1) begin
        fail($sformatf("read %0d view %0d: %h, expected %h", index, view,
                       result.data[ENTRY_W-1:0], model[view ? ver : !ver][index]));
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
    for (int index = 0; index < NUM_ENTRIES; index++) model[!ver][index] = model[ver][index];
    model_written = '0;
    syncing = 1'b0;
    syncs++;
    @(negedge clk);
    if (written !== '0) fail("written flags kept after the sync");
  endtask

  initial begin
    int waited;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < NUM_ENTRIES; index++) model[bank][index] = '0;
    end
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
    engines_on = 1'b0;
    repeat (4) @(negedge clk);
    if (reads < 1000 || engine_reads < 10000 || syncs != 12) fail("too little activity");
    if (errors == 0) begin
      $display("PASS gcl tables seed %0d: %0d reads, %0d engine reads, %0d syncs", seed, reads,
               engine_reads, syncs);
    end else begin
      $display("FAIL gcl tables seed %0d: %0d errors", seed, errors);
    end
    $finish;
  end

endmodule
