// slave errors, writes that must change nothing, commit locking and the table busy window
task automatic test_apb_errors();
  logic [APB_DW-1:0] value;
  bit error;
  logic [TBL_INDEX_W-1:0] slot;
  tbl_data_t response;
  logic [TIME_W-1:0] when;
  logic [APB_AW-1:0] unmapped[4];
  // an arm settles within 400 ns
  localparam int unsigned ARM_SETTLE_CYCLES = 128;

  // first access right after reset release, while the sweep runs
  reset_dut();
  u_apb.read(REG_ID, value, error);
  expect_access("ID after reset", error, 1'b0);
  if (value != CT_ID_VALUE) tb_error($sformatf("ID reads %08x", value));

  // a table command during the sweep is held busy, so its data words are locked
  u_apb.write_ok(REG_TBL_INDEX, 32'd7);
  u_apb.write_ok(REG_TBL_CMD, {1'b1, 23'h0, 1'b0, TOP_READ, TBL_VLAN});
  u_apb.read_ok(REG_TBL_STATUS, value);
  if (!ready && value[0]) begin
    u_apb.write(REG_TBL_DATA, 32'h1234, error);
    expect_access("TBL_DATA0 while busy", error, 1'b1);
    u_apb.write(REG_TBL_CMD, {1'b1, 23'h0, 1'b0, TOP_READ, TBL_VLAN}, error);
    expect_access("TBL_CMD while busy", error, 1'b1);
  end
  wait_ready();
  flush_ports();
  do u_apb.read_ok(REG_TBL_STATUS, value); while (value[0]);

  // decode errors
  unmapped = '{16'h001c, 16'h0300, 16'h3000, 16'hfffc};
  foreach (unmapped[i]) begin
    u_apb.read(unmapped[i], value, error);
    expect_access($sformatf("read of %04x", unmapped[i]), error, 1'b1);
    u_apb.write(unmapped[i], 32'hffff_ffff, error);
    expect_access($sformatf("write of %04x", unmapped[i]), error, 1'b1);
  end
  u_apb.read(REG_IRQ_ENABLE + 16'h2, value, error);
  expect_access("misaligned read", error, 1'b1);
  u_apb.write(REG_IRQ_ENABLE + 16'h1, 32'hf, error);
  expect_access("misaligned write", error, 1'b1);

  // partial strobes and read-only targets change nothing
  u_apb.write(REG_IRQ_ENABLE, 32'hf, error, 4'h3);
  expect_access("partial strobe", error, 1'b1);
  u_apb.read_ok(REG_IRQ_ENABLE, value);
  if (value != 0) tb_error($sformatf("IRQ_ENABLE changed by a refused write: %08x", value));
  u_apb.write(REG_ID, 32'h0, error);
  expect_access("write to ID", error, 1'b1);
  u_apb.write(REG_FREE_CELLS, 32'h0, error);
  expect_access("write to FREE_CELLS", error, 1'b1);
  u_apb.write(REG_MAX_FRAME_LEN + REG_OPER_OFFSET, 32'd100, error);
  expect_access("write to an operational copy", error, 1'b1);
  u_apb.write(REG_CNT_BASE + 16'h4, 32'd5, error);
  expect_access("write to a counter", error, 1'b1);
  u_apb.write(REG_PORT_BASE + REG_OPER_OFFSET, 32'd5, error);
  expect_access("write to an operational port register", error, 1'b1);
  u_apb.write(REG_COMMIT_STATUS, 32'hf, error);
  expect_access("write to COMMIT_STATUS", error, 1'b1);
  u_apb.read(REG_COMMIT_CTRL, value, error);
  expect_access("read of COMMIT_CTRL", error, 1'b0);
  if (value != 0) tb_error($sformatf("COMMIT_CTRL reads %08x", value));

  // table interrupt, and its W1C clear
  u_apb.write_ok(REG_IRQ_STATUS, 32'hf);
  u_apb.write_ok(REG_IRQ_ENABLE, 32'h8);
  table_expect(TBL_VLAN, TOP_READ, 1'b0, 1, '0, TST_OK, slot, response);
  wait_cycles(2);
  if (!irq) tb_error("irq_o low after a table command with its enable set");
  u_apb.write_ok(REG_IRQ_STATUS, 32'h8);
  wait_cycles(2);
  if (irq) tb_error("irq_o high after IRQ_STATUS was cleared");
  table_expect(TBL_VLAN, TOP_READ, 1'b0, NUM_VLANS, '0, TST_BAD_INDEX, slot, response);
  table_expect(TBL_NONE, TOP_READ, 1'b0, 0, '0, TST_BAD_OP, slot, response);
  table_expect(TBL_STREAM_CNT, TOP_WRITE, 1'b0, 0, '0, TST_BAD_OP, slot, response);
  table_expect(TBL_VLAN, TOP_INSERT, 1'b0, 5, '0, TST_BAD_OP, slot, response);

  // arm in the past without a cycle fails and arms nothing
  u_apb.write_ok(REG_COMMIT_TIME_LO, 32'd10);
  u_apb.write_ok(REG_COMMIT_TIME_HI, 32'd0);
  u_apb.write_ok(REG_COMMIT_CYCLE, 32'd0);
  u_apb.write_ok(REG_COMMIT_CTRL, 32'h1);
  wait_cycles(ARM_SETTLE_CYCLES);
  u_apb.read_ok(REG_COMMIT_STATUS, value);
  if (value[0] || !value[3]) tb_error($sformatf("past arm: COMMIT_STATUS %08x", value));
  u_apb.read_ok(REG_IRQ_STATUS, value);
  if (!value[1]) tb_error($sformatf("past arm: IRQ_STATUS %08x", value));
  u_apb.write_ok(REG_IRQ_STATUS, 32'hf);

  // while armed: admin writes, a second arm and table changes are refused; cancel disarms
  when = ptp_now + 64'd1_000_000;
  u_apb.write_ok(REG_COMMIT_TIME_LO, when[31:0]);
  u_apb.write_ok(REG_COMMIT_TIME_HI, when[63:32]);
  u_apb.write_ok(REG_COMMIT_CTRL, 32'h1);
  wait_cycles(ARM_SETTLE_CYCLES);
  u_apb.read_ok(REG_COMMIT_STATUS, value);
  if (!value[0]) tb_error($sformatf("arm: COMMIT_STATUS %08x", value));
  u_apb.write(REG_COMMIT_CTRL, 32'h1, error);
  expect_access("second ARM", error, 1'b1);
  u_apb.write(REG_MAX_FRAME_LEN, 32'd900, error);
  expect_access("admin write while armed", error, 1'b1);
  u_apb.write(REG_PORT_BASE + REG_PORT_PREEMPT, 32'h1, error);
  expect_access("port write while armed", error, 1'b1);
  table_expect(TBL_VLAN, TOP_WRITE, 1'b0, 9, tbl_data_t'(16'h0303), TST_LOCKED, slot, response);
  table_expect(TBL_VLAN, TOP_READ, 1'b0, 9, '0, TST_OK, slot, response);
  if (response[15:0] != 0) tb_error("locked VLAN write changed the entry");
  u_apb.write_ok(REG_COMMIT_CTRL, 32'h2);
  u_apb.read_ok(REG_COMMIT_STATUS, value);
  if (value[1:0] != 0) tb_error($sformatf("cancel: COMMIT_STATUS %08x", value));
  u_apb.read_ok(REG_COMMIT_COUNT, value);
  if (value != 0) tb_error($sformatf("cancel: COMMIT_COUNT %0d", value));
  u_apb.read_ok(REG_MAX_FRAME_LEN, value);
  if (value != 1522) tb_error($sformatf("MAX_FRAME_LEN %0d after a refused write", value));

  // a normal commit afterwards works
  u_apb.write_ok(REG_MAX_FRAME_LEN, 32'd1400);
  commit();
  u_apb.read_ok(REG_MAX_FRAME_LEN + REG_OPER_OFFSET, value);
  if (value != 1400) tb_error($sformatf("operational MAX_FRAME_LEN %0d after commit", value));
  u_apb.read_ok(REG_COMMIT_COUNT, value);
  if (value != 1) tb_error($sformatf("COMMIT_COUNT %0d after one commit", value));
  drain_and_check();
endtask

function automatic void expect_access(string what, bit error, bit expected);
  if (error != expected) begin
    tb_error($sformatf("%s: pslverr %0d, expected %0d", what, error, expected));
  end
endfunction
