// List registers and TBL_GCL, banked like the port registers. They answer as unmapped and
// TST_BAD_OP until gcl_built is set, as in a release without the list engines.

static function bit is_sched_reg(logic [15:0] offset);
  return offset inside {REG_PORT_GCL_LEN, REG_PORT_CYCLE_TIME, REG_PORT_CYCLE_EXT,
                        REG_PORT_HOLD_ADV, REG_PORT_REL_ADV};
endfunction

static function logic [31:0] sched_reg_value(sched_cfg_t c, logic [15:0] offset);
  case (offset)
    REG_PORT_GCL_LEN: return 32'(c.gcl_len);
    REG_PORT_CYCLE_TIME: return c.cycle_time;
    REG_PORT_CYCLE_EXT: return c.cycle_ext;
    REG_PORT_HOLD_ADV: return 32'(c.hold_adv);
    default: return 32'(c.rel_adv);
  endcase
endfunction

function void sched_reg_write(int port, logic [15:0] offset, logic [31:0] v);
  case (offset)
    REG_PORT_GCL_LEN: admin.sched[port].gcl_len = v[GCL_LEN_W-1:0];
    REG_PORT_CYCLE_TIME: admin.sched[port].cycle_time = v;
    REG_PORT_CYCLE_EXT: admin.sched[port].cycle_ext = v;
    REG_PORT_HOLD_ADV: admin.sched[port].hold_adv = v[HOLD_ADV_W-1:0];
    default: admin.sched[port].rel_adv = v[HOLD_ADV_W-1:0];
  endcase
  if (offset inside {REG_PORT_GCL_LEN, REG_PORT_CYCLE_TIME, REG_PORT_CYCLE_EXT}) begin
    gcl_written[port] = 1'b1;
  end
endfunction

function tbl_status_e gcl_command(ct_model_cfg view_cfg, inout tbl_data_t data,
                                  inout tbl_data_t mask);
  int port;
  int index;
  if (!gcl_built) return TST_BAD_OP;
  if (pending.index >= NUM_PORTS * GCL_DEPTH) return TST_BAD_INDEX;
  port  = int'(pending.index / GCL_DEPTH);
  index = int'(pending.index % GCL_DEPTH);
  case (pending.op)
    TOP_WRITE: begin
      admin.gcl[port][index] = pending.data[$bits(gcl_entry_t)-1:0];
      gcl_written[port] = 1'b1;
    end
    TOP_READ: begin
      data[$bits(gcl_entry_t)-1:0] = view_cfg.gcl[port][index];
      mask[$bits(gcl_entry_t)-1:0] = '1;
    end
    default: return TST_BAD_OP;
  endcase
  return TST_OK;
endfunction

// the list of a port as configured in a view
function ct_gcl gcl_list(ct_model_cfg cfg, int port);
  ct_gcl list;
  int length;
  length = int'(cfg.sched[port].gcl_len);
  if (length > GCL_DEPTH) length = GCL_DEPTH;
  list = new(longint'(cfg.sched[port].cycle_time), longint'(cfg.sched[port].cycle_ext));
  for (int i = 0; i < length; i++) list.entry.push_back(cfg.gcl[port][i]);
  return list;
endfunction
