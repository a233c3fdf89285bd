`include "ct_assert.svh"

module ct_fdb
  import ct_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic       [31:0] now_low_i,
    input  logic              ver_i,
    input  logic              age_en_i,
    input  logic       [31:0] age_period_i,
    input  logic              lk_en_i,
    input  logic              lk_ver_i,
    input  mac_t              lk_mac_i,
    input  vid_t              lk_vid_i,
    output logic              lk_hit_o,
    output port_mask_t        lk_ports_o,
    input  logic              learn_valid_i,
    input  learn_req_t        learn_i,
    output port_mask_t        learn_fail_o,
    input  logic              cmd_valid_i,
    input  tbl_req_t          cmd_i,
    output logic              rsp_valid_o,
    output tbl_rsp_t          rsp_o,
    input  logic              sync_req_i,
    output logic              sync_done_o,
    output logic              init_done_o,
    output logic              starve_o
);

  localparam int unsigned KEY_W = $bits(fdb_key_t);
  localparam int unsigned ROW_W = $bits(fdb_row_t);
  localparam int unsigned LEARN_DEPTH = 8;
  localparam int unsigned LEARN_PTR_W = $clog2(LEARN_DEPTH);
  localparam logic [FDB_WAYS-1:0][31:0] HASH_SEED = {
    32'h3c6e_f372, 32'ha54f_f53a, 32'h510e_527f, 32'h9b05_688c
  };
  // the microsecond deadline wraps with the low 32 bits of block time
  localparam int unsigned US_TIME_W = 32;
  localparam logic signed [US_TIME_W-1:0] US_NS = 1000;

  typedef logic [FDB_ROW_W-1:0] row_addr_t;

  function automatic port_mask_t port_bit(input port_t port);
    return port_mask_t'(1) << port;
  endfunction

  // RAM ports
  logic [FDB_WAYS-1:0] ram_en;
  logic [FDB_WAYS-1:0] ram_we;
  row_addr_t [FDB_WAYS-1:0] ram_addr;
  logic [FDB_WAYS-1:0][ROW_W-1:0] ram_wdata;
  logic [FDB_WAYS-1:0][ROW_W-1:0] ram_rdata;
  fdb_row_t [FDB_WAYS-1:0] rd_row;

  // lookup pipeline
  fdb_key_t lk_key;
  row_addr_t [FDB_WAYS-1:0] lk_row;
  logic s1_en_q;
  logic s1_ver_q;
  fdb_key_t s1_key_q;
  row_addr_t [FDB_WAYS-1:0] s1_row_q;
  logic s2_en_q;
  logic s2_ver_q;
  fdb_key_t s2_key_q;
  logic [FDB_WAYS-1:0] s2_way_hit;
  port_mask_t [FDB_WAYS-1:0] s2_way_ports;
  logic s2_hit;
  port_mask_t s2_ports;
  logic s2_conflict;
  logic lk_hit_q;
  port_mask_t lk_ports_q;

  // engine
  fdb_key_t lq_key;
  fdb_key_t hash_key;
  row_addr_t [FDB_WAYS-1:0] op_hash;
  logic bg_read;
  logic bg_write;
  logic bg_gnt;
  logic [FDB_WAYS-1:0] wr_mask;
  row_addr_t [FDB_WAYS-1:0] eng_row;
  fdb_row_t [FDB_WAYS-1:0] wr_row;
  port_mask_t eng_fail;

  // learn queue
  learn_req_t [LEARN_DEPTH-1:0] lq_q;
  logic [LEARN_PTR_W-1:0] lq_wr_q;
  logic [LEARN_PTR_W-1:0] lq_rd_q;
  logic [LEARN_PTR_W:0] lq_count_q;
  logic lq_push;
  logic lq_pop;
  logic lq_full;
  port_mask_t lq_overflow;
  port_mask_t fail_hold_q;
  port_mask_t learn_fail_q;

  // aging timer
  logic signed [US_TIME_W-1:0] us_deadline_q;
  logic signed [US_TIME_W-1:0] us_left_q;
  logic us_hold_q;
  logic us_last_q;
  logic [31:0] us_count_q;
  logic us_resync;
  logic us_tick;
  logic period_end;

  assign lk_key = '{vid: lk_vid_i, mac: lk_mac_i};
  assign lq_key = '{vid: lq_q[lq_rd_q].vid, mac: lq_q[lq_rd_q].sa};

  for (genvar way = 0; way < FDB_WAYS; way++) begin : g_way
    ct_lkp_hash #(
        .KEY_W (KEY_W),
        .HASH_W(FDB_ROW_W),
        .SEED  (HASH_SEED[way])
    ) u_lk_hash (
        .key_i (lk_key),
        .hash_o(lk_row[way])
    );

    ct_lkp_hash #(
        .KEY_W (KEY_W),
        .HASH_W(FDB_ROW_W),
        .SEED  (HASH_SEED[way])
    ) u_op_hash (
        .key_i (hash_key),
        .hash_o(op_hash[way])
    );

    // the lookup owns the ways in its read cycle and the engine gets the remaining cycles
    always_comb begin
      ram_en[way]    = s1_en_q || (bg_gnt && (bg_read || (bg_write && wr_mask[way])));
      ram_we[way]    = !s1_en_q && bg_write;
      ram_addr[way]  = s1_en_q ? s1_row_q[way] : eng_row[way];
      ram_wdata[way] = wr_row[way];
    end

    ct_ram_sp #(
        .DEPTH(FDB_ROWS),
        .WIDTH(ROW_W)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (ram_en[way]),
        .we_i   (ram_we[way]),
        .addr_i (ram_addr[way]),
        .wdata_i(ram_wdata[way]),
        .rdata_o(ram_rdata[way])
    );

    assign rd_row[way] = fdb_row_t'(ram_rdata[way]);
  end

  assign bg_gnt = !s1_en_q;

  // lookup compare
  always_comb begin
    s2_hit   = 1'b0;
    s2_ports = '0;
    for (int unsigned way = 0; way < FDB_WAYS; way++) begin
      s2_way_hit[way] = rd_row[way].valid[s2_ver_q] && (rd_row[way].key == s2_key_q);
      s2_way_ports[way] = rd_row[way].is_static ? rd_row[way].ports[s2_ver_q] :
          port_bit(rd_row[way].port);
      if (s2_way_hit[way]) begin
        s2_hit   = 1'b1;
        s2_ports = s2_ports | s2_way_ports[way];
      end
    end
  end

  always_comb begin
    s2_conflict = 1'b0;
    for (int unsigned way = 0; way < FDB_WAYS; way++) begin
      if (s2_way_hit[way] && (s2_way_ports[way] != s2_ports)) s2_conflict = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_en_q    <= 1'b0;
      s1_ver_q   <= 1'b0;
      s1_key_q   <= '0;
      s1_row_q   <= '0;
      s2_en_q    <= 1'b0;
      s2_ver_q   <= 1'b0;
      s2_key_q   <= '0;
      lk_hit_q   <= 1'b0;
      lk_ports_q <= '0;
    end else begin
      s1_en_q    <= lk_en_i;
      s1_ver_q   <= lk_ver_i;
      s1_key_q   <= lk_key;
      s1_row_q   <= lk_row;
      s2_en_q    <= s1_en_q;
      s2_ver_q   <= s1_ver_q;
      s2_key_q   <= s1_key_q;
      lk_hit_q   <= s2_en_q && s2_hit;
      lk_ports_q <= s2_en_q ? s2_ports : '0;
    end
  end

  assign lk_hit_o = lk_hit_q;
  assign lk_ports_o = lk_ports_q;

  // a refresh that finds the learn queue full is dropped, any other request fails
  assign lq_full = (lq_count_q == (LEARN_PTR_W + 1)'(LEARN_DEPTH));
  assign lq_push = learn_valid_i && (!lq_full || lq_pop);
  assign lq_overflow = (learn_valid_i && !lq_push && !learn_i.refresh) ? port_bit(
      learn_i.port
  ) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lq_q       <= '0;
      lq_wr_q    <= '0;
      lq_rd_q    <= '0;
      lq_count_q <= '0;
    end else begin
      if (lq_push) begin
        lq_q[lq_wr_q] <= learn_i;
        lq_wr_q <= lq_wr_q + LEARN_PTR_W'(1);
      end
      if (lq_pop) begin
        lq_rd_q <= lq_rd_q + LEARN_PTR_W'(1);
      end
      lq_count_q <= lq_count_q + (LEARN_PTR_W + 1)'(lq_push) - (LEARN_PTR_W + 1)'(lq_pop);
    end
  end

  // Aging counts whole microseconds of block time, and a time step restarts the current one.
  // The distance to the deadline is registered, so the deadline is held for a cycle after it
  // moves, which is safe because block time advances about 3 ns a cycle.
  assign us_resync = !us_hold_q && ((us_left_q > US_NS) || (us_left_q < -US_NS));
  assign us_tick = !us_hold_q && !us_resync && (us_left_q <= 0);
  assign period_end = age_en_i && us_tick && us_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      us_deadline_q <= '0;
      us_left_q     <= '0;
      us_hold_q     <= 1'b1;
      us_last_q     <= 1'b0;
      us_count_q    <= '0;
    end else begin
      us_left_q <= us_deadline_q - now_low_i;
      us_hold_q <= !age_en_i || us_resync || us_tick;
      us_last_q <= (us_count_q + 32'd1 >= age_period_i);
      if (!age_en_i) begin
        us_deadline_q <= now_low_i + US_NS;
        us_count_q    <= '0;
      end else if (us_resync) begin
        us_deadline_q <= now_low_i + US_NS;
      end else if (us_tick) begin
        us_deadline_q <= us_deadline_q + US_NS;
        us_count_q    <= period_end ? '0 : us_count_q + 32'd1;
      end
    end
  end

  ct_fdb_engine u_engine (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ver_i       (ver_i),
      .age_en_i    (age_en_i),
      .period_end_i(period_end),
      .learn_pend_i(lq_count_q != '0),
      .learn_key_i (lq_key),
      .learn_port_i(lq_q[lq_rd_q].port),
      .learn_pop_o (lq_pop),
      .learn_fail_o(eng_fail),
      .cmd_valid_i (cmd_valid_i),
      .cmd_i       (cmd_i),
      .rsp_valid_o (rsp_valid_o),
      .rsp_o       (rsp_o),
      .sync_req_i  (sync_req_i),
      .sync_done_o (sync_done_o),
      .init_done_o (init_done_o),
      .starve_o    (starve_o),
      .hash_key_o  (hash_key),
      .hash_row_i  (op_hash),
      .gnt_i       (bg_gnt),
      .rd_row_i    (rd_row),
      .read_o      (bg_read),
      .write_o     (bg_write),
      .write_mask_o(wr_mask),
      .row_o       (eng_row),
      .wdata_o     (wr_row)
  );

  // two failures of one port in one cycle: the second is reported a cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_hold_q  <= '0;
      learn_fail_q <= '0;
    end else begin
      fail_hold_q  <= (lq_overflow & eng_fail) | (fail_hold_q & (lq_overflow | eng_fail));
      learn_fail_q <= lq_overflow | eng_fail | fail_hold_q;
    end
  end

  assign learn_fail_o = learn_fail_q;

  `CT_ASSERT(a_lookup_after_init, lk_en_i |-> init_done_o)
  `CT_ASSERT(a_lq_bounds, lq_count_q <= (LEARN_PTR_W + 1)'(LEARN_DEPTH))
  `CT_ASSERT(a_lq_no_pop_empty, lq_pop |-> (lq_count_q != '0))
  `CT_ASSERT(a_way_one_owner, s1_en_q |-> !(bg_gnt && (bg_read || bg_write)))
  // a key being moved is held in two slots for a few cycles, both with the same result
  `CT_ASSERT(a_lookup_one_result, s2_en_q |-> !s2_conflict)
  `CT_ASSERT_KNOWN(a_lk_en_known, lk_en_i)

endmodule
