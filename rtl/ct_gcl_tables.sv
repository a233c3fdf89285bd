`include "ct_assert.svh"

module ct_gcl_tables
  import ct_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic ver_i,

    input  logic     req_valid_i,
    input  tbl_req_t req_i,
    output logic     req_ready_o,
    output logic     rsp_valid_o,
    output tbl_rsp_t rsp_o,
    input  logic     sync_req_i,
    output logic     sync_done_o,

    input  logic      [NUM_PORTS-1:0]             rd_en_i,
    input  logic      [NUM_PORTS-1:0]             rd_bank_i,
    input  logic      [NUM_PORTS-1:0][GCL_AW-1:0] rd_addr_i,
    output gcl_word_t [NUM_PORTS-1:0]             rd_data_o,

    input  logic                                      check_i,
    input  logic                                      cancel_i,
    input  sched_cfg_t [          1:0][NUM_PORTS-1:0] sched_cfg_bank_i,
    input  logic       [NUM_PORTS-1:0]                sched_written_i,
    output logic       [NUM_PORTS-1:0]                check_busy_o,
    output logic                                      refuse_o,
    output port_mask_t                                refuse_ports_o,

    output logic [NUM_PORTS-1:0] written_o,
    output logic                 init_done_o
);

  localparam int unsigned ENTRY_W = $bits(gcl_entry_t);
  localparam int unsigned WORD_W = $bits(gcl_word_t);
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned NUM_ENTRIES = NUM_PORTS * GCL_DEPTH;
  localparam int unsigned COPY_W = GCL_AW + 1;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_ACCESS,
    ST_RESPOND
  } state_e;

  typedef logic [COPY_W-1:0] copy_t;

  state_e state_q;
  // the table id is known to be TBL_GCL here
  /* verilator lint_off UNUSEDSIGNAL */
  tbl_req_t cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  port_t cmd_port;
  logic cmd_bank;
  logic cmd_req;
  logic cmd_go;
  logic cmd_read_q;

  logic init_q;
  copy_t init_idx_q;

  logic sync_q;
  copy_t [NUM_PORTS-1:0] copy_idx_q;
  logic [NUM_PORTS-1:0] copy_rd_q;
  logic [NUM_PORTS-1:0] copy_done;
  logic [NUM_PORTS-1:0] copy_req;
  logic [NUM_PORTS-1:0] copy_go;

  logic [NUM_PORTS-1:0] written_q;

  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] ram_en;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] ram_we;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][GCL_AW-1:0] ram_addr;
  gcl_word_t [NUM_PORTS-1:0][NUM_BANKS-1:0] ram_wdata;
  gcl_word_t [NUM_PORTS-1:0][NUM_BANKS-1:0] ram_rdata;
  logic [NUM_PORTS-1:0] rd_bank_q;
  port_t cmd_port_q;
  logic cmd_bank_q;

  // list check at ARM, one walker per port on its admin bank
  logic [NUM_PORTS-1:0] check_want;
  logic [NUM_PORTS-1:0] check_start;
  logic [NUM_PORTS-1:0] check_free;
  logic [NUM_PORTS-1:0] check_busy;
  logic [NUM_PORTS-1:0] check_scanned;
  logic [NUM_PORTS-1:0] check_refused;
  logic [NUM_PORTS-1:0] check_req;
  logic [NUM_PORTS-1:0] check_en;
  logic [NUM_PORTS-1:0] check_we;
  logic [NUM_PORTS-1:0][GCL_AW-1:0] check_addr;
  gcl_word_t [NUM_PORTS-1:0] check_wdata;
  logic [NUM_PORTS-1:0] checked_q;
  logic check_active_q;
  logic refuse_q;
  port_mask_t refuse_ports_q;
  logic check_stop;
  logic all_scanned;
  logic any_refused;
  logic all_idle;
  // only the length and cycle time of the admin list registers are read
  /* verilator lint_off UNUSEDSIGNAL */
  sched_cfg_t [NUM_PORTS-1:0] sched_admin;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cmd_port = port_t'(cmd_q.index[GCL_AW+:PORT_W]);
  assign cmd_bank = (cmd_q.op == TOP_WRITE) ? !ver_i : (cmd_q.view ? ver_i : !ver_i);

  // the command waits while its bank is read by the list engine of its port or under check
  assign cmd_req = (state_q == ST_ACCESS) && !init_q && !sync_q
      && !(check_busy_o[cmd_port] && cmd_bank == !ver_i);
  assign cmd_go = cmd_req && !(rd_en_i[cmd_port] && rd_bank_i[cmd_port] == cmd_bank);

  // sync: read the operational entry, write it into the admin bank a cycle later
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_copy
    assign copy_done[port] = copy_idx_q[port][GCL_AW];
    assign copy_req[port]  = sync_q && !copy_done[port];
    assign copy_go[port]   = copy_req[port] && !(rd_en_i[port] && rd_bank_i[port] == ver_i);
  end

  // Every other access yields to the list engine's read of its bank, so each is placed here
  // before that read, which overrides it in the cycles the other sees as taken. The engine's
  // request then reaches the RAM through one multiplexer, not through the others' decisions.
  always_comb begin
    ram_en    = '0;
    ram_we    = '0;
    ram_addr  = '0;
    ram_wdata = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (init_q) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          ram_en[port][bank]   = 1'b1;
          ram_we[port][bank]   = 1'b1;
          ram_addr[port][bank] = init_idx_q[GCL_AW-1:0];
        end
      end
      if (copy_req[port]) begin
        ram_en[port][ver_i]   = 1'b1;
        ram_addr[port][ver_i] = copy_idx_q[port][GCL_AW-1:0];
      end
      if (check_req[port] && !init_q) begin
        ram_en[port][!ver_i]    = 1'b1;
        ram_we[port][!ver_i]    = check_we[port];
        ram_addr[port][!ver_i]  = check_addr[port];
        ram_wdata[port][!ver_i] = check_wdata[port];
      end
      if (copy_rd_q[port]) begin
        ram_en[port][!ver_i]    = 1'b1;
        ram_we[port][!ver_i]    = 1'b1;
        ram_addr[port][!ver_i]  = copy_idx_q[port][GCL_AW-1:0] - GCL_AW'(1);
        ram_wdata[port][!ver_i] = ram_rdata[port][ver_i];
      end
      if (cmd_req && (cmd_port == port_t'(port))) begin
        ram_en[port][cmd_bank]    = 1'b1;
        ram_we[port][cmd_bank]    = (cmd_q.op == TOP_WRITE);
        ram_addr[port][cmd_bank]  = cmd_q.index[GCL_AW-1:0];
        ram_wdata[port][cmd_bank] = '{run: '0, entry: gcl_entry_t'(cmd_q.data[ENTRY_W-1:0])};
      end
      if (rd_en_i[port]) begin
        ram_en[port][rd_bank_i[port]]   = 1'b1;
        ram_we[port][rd_bank_i[port]]   = 1'b0;
        ram_addr[port][rd_bank_i[port]] = rd_addr_i[port];
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      ct_ram_sp #(
          .DEPTH(GCL_DEPTH),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .en_i   (ram_en[port][bank]),
          .we_i   (ram_we[port][bank]),
          .addr_i (ram_addr[port][bank]),
          .wdata_i(ram_wdata[port][bank]),
          .rdata_o(ram_rdata[port][bank])
      );
    end
    assign rd_data_o[port] = ram_rdata[port][rd_bank_q[port]];
  end

  // A list is checked when it is written in the staging and runs, by its entries or its
  // registers, because the engine restarts exactly these lists at the flip.
  assign sched_admin = sched_cfg_bank_i[!ver_i];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_list_check
    assign check_want[port] = (written_q[port] || sched_written_i[port])
        && (sched_admin[port].gcl_len != '0) && (sched_admin[port].cycle_time != '0);
    assign check_start[port] = check_i && check_want[port];
    assign check_free[port] = !init_q && !(rd_en_i[port] && rd_bank_i[port] == !ver_i);

    ct_gcl_check u_check (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .start_i    (check_start[port]),
        .stop_i     (check_stop),
        .len_i      (sched_admin[port].gcl_len),
        .cycle_i    (sched_admin[port].cycle_time),
        .free_i     (check_free[port]),
        .ram_req_o  (check_req[port]),
        .ram_en_o   (check_en[port]),
        .ram_we_o   (check_we[port]),
        .ram_addr_o (check_addr[port]),
        .ram_wdata_o(check_wdata[port]),
        .ram_rdata_i(ram_rdata[port][!ver_i]),
        .busy_o     (check_busy[port]),
        .scanned_o  (check_scanned[port]),
        .refused_o  (check_refused[port])
    );
  end

  // Every checked list stays busy until all of them are scanned and any refusal is given, so
  // no engine joins a list of a commit that is refused afterwards.
  assign all_scanned = ((check_scanned | ~checked_q) == '1);
  assign any_refused = ((check_refused & checked_q) != '0);
  assign all_idle = ((check_busy & checked_q) == '0);
  assign check_stop = cancel_i || refuse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q      <= '0;
      check_active_q <= 1'b0;
      refuse_q       <= 1'b0;
      refuse_ports_q <= '0;
    end else begin
      refuse_q <= 1'b0;
      if (check_i) begin
        checked_q      <= check_want;
        check_active_q <= (check_want != '0);
      end else if (check_stop) begin
        check_active_q <= 1'b0;
      end else if (check_active_q) begin
        if (all_scanned && any_refused) begin
          refuse_q       <= 1'b1;
          refuse_ports_q <= check_refused & checked_q;
        end else if (all_idle) begin
          check_active_q <= 1'b0;
        end
      end
    end
  end

  assign check_busy_o   = check_active_q ? checked_q : '0;
  assign refuse_o       = refuse_q;
  assign refuse_ports_o = refuse_ports_q;

  // clearing both banks after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b1;
      init_idx_q <= '0;
    end else if (init_q) begin
      init_idx_q <= init_idx_q + copy_t'(1);
      if (init_idx_q == copy_t'(GCL_DEPTH - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  // sync copy, each port at its own pace
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q      <= 1'b0;
      copy_idx_q  <= '0;
      copy_rd_q   <= '0;
      sync_done_o <= 1'b0;
    end else begin
      sync_done_o <= 1'b0;
      copy_rd_q   <= copy_go;
      if (sync_req_i) begin
        sync_q     <= 1'b1;
        copy_idx_q <= '0;
      end else if (sync_q) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (copy_go[port]) begin
            copy_idx_q[port] <= copy_idx_q[port] + copy_t'(1);
          end
        end
        if (copy_done == '1 && copy_rd_q == '0) begin
          sync_q      <= 1'b0;
          sync_done_o <= 1'b1;
        end
      end
    end
  end

  // lists written in the staging, until the sync of the commit that takes them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (sync_req_i) begin
      written_q <= '0;
    end else if (cmd_go && cmd_q.op == TOP_WRITE) begin
      written_q[cmd_port] <= 1'b1;
    end
  end

  // table commands, one at a time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ST_IDLE;
      cmd_q       <= '0;
      cmd_read_q  <= 1'b0;
      cmd_port_q  <= '0;
      cmd_bank_q  <= 1'b0;
      rd_bank_q   <= '0;
      rsp_valid_o <= 1'b0;
      rsp_o       <= '0;
    end else begin
      rd_bank_q   <= rd_bank_i;
      rsp_valid_o <= 1'b0;
      cmd_read_q  <= 1'b0;
      unique case (state_q)
        ST_IDLE: begin
          if (req_valid_i && req_ready_o) begin
            cmd_q <= req_i;
            if (!(req_i.op inside {TOP_READ, TOP_WRITE})) begin
              rsp_valid_o <= 1'b1;
              rsp_o <= '{status: TST_BAD_OP, index: req_i.index, data: '0};
            end else if (32'(req_i.index) >= NUM_ENTRIES) begin
              rsp_valid_o <= 1'b1;
              rsp_o <= '{status: TST_BAD_INDEX, index: req_i.index, data: '0};
            end else begin
              state_q <= ST_ACCESS;
            end
          end
        end
        ST_ACCESS: begin
          if (cmd_go) begin
            cmd_read_q <= (cmd_q.op == TOP_READ);
            cmd_port_q <= cmd_port;
            cmd_bank_q <= cmd_bank;
            state_q <= ST_RESPOND;
          end
        end
        default: begin
          rsp_valid_o  <= 1'b1;
          rsp_o.status <= TST_OK;
          rsp_o.index  <= cmd_q.index;
          rsp_o.data   <= cmd_q.data;
          if (cmd_read_q) begin
            rsp_o.data <= '0;
            rsp_o.data[ENTRY_W-1:0] <= ram_rdata[cmd_port_q][cmd_bank_q].entry;
            rsp_o.data[TBL_DATA_W-1] <= 1'b1;
          end
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // commands wait for the clearing after reset and for a running sync
  assign req_ready_o = (state_q == ST_IDLE) && !rsp_valid_o && !init_q && !sync_q;
  assign written_o   = written_q;
  assign init_done_o = !init_q;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_check
    `CT_ASSERT(a_copy_not_engine_bank,
               copy_rd_q[port] |-> !(rd_en_i[port] && rd_bank_i[port] != ver_i))
    `CT_ASSERT(a_check_alone,
               check_en[port] |-> !(copy_go[port] || copy_rd_q[port]
               || (cmd_go && cmd_port == port_t'(port) && cmd_bank == !ver_i)))
    `CT_ASSERT(a_check_only_when_busy, check_busy[port] |-> check_busy_o[port])
  end

  `CT_ASSERT(a_check_when_idle, check_i |-> !check_active_q && !sync_q)
  `CT_ASSERT(a_refuse_pulse, refuse_o |=> !refuse_o && !check_active_q)
  `CT_ASSERT(a_refuse_while_busy, refuse_o |-> (check_busy_o != '0) && (refuse_ports_o != '0))
  `CT_ASSERT(a_no_sync_while_checked, sync_req_i |-> !check_active_q)
  `CT_COVER(
      c_read_under_check,
      (state_q == ST_ACCESS) && !init_q && !sync_q && check_busy_o[cmd_port] && cmd_bank == !ver_i)
  `CT_COVER(c_cancel_under_check, cancel_i && check_active_q)

  `CT_ASSERT(a_one_cmd, (req_valid_i && req_ready_o) |-> (state_q == ST_IDLE))
  `CT_ASSERT(a_rsp_pulse, rsp_valid_o |=> !rsp_valid_o)
  `CT_ASSERT(a_no_engine_read_in_init, init_q |-> (rd_en_i == '0))
  `CT_ASSERT(a_sync_not_during_init, sync_req_i |-> !init_q)
  `CT_ASSERT_KNOWN(a_ctrl_known, {req_valid_i, sync_req_i, rd_en_i})

endmodule
