// stream gate schedules on the block time line, after IEEE 802.1Q, 8.6.5.2 stream gates, with the
// cycle-time extension rule of the enhancements for scheduled traffic

// TBL_GATE entry (89 bits) and TBL_GATE_LIST pool entry (37 bits)
typedef struct packed {
  logic [31:0] cycle_ext;
  logic [31:0] cycle_time;
  logic [9:0]  count;
  logic [9:0]  start;
  logic        open;
  logic        ipv_valid;
  pcp_t        ipv;
} gate_row_t;

typedef struct packed {
  logic [31:0] interval;
  logic        open;
  logic        ipv_valid;
  pcp_t        ipv;
} gate_pool_t;

typedef struct {
  bit     open;
  bit     ipv_valid;
  pcp_t   ipv;
  longint interval_ns;
} gate_step_t;

typedef struct {
  bit     open;
  bit     ipv_valid;
  pcp_t   ipv;
} gate_result_t;

class ct_gate_list;
  gate_step_t entries[$];
  longint cycle_ns;
  longint extension_ns;
  gate_result_t fixed;

  function ct_gate_list copy();
    ct_gate_list c;
    c = new();
    c.entries = entries;
    c.cycle_ns = cycle_ns;
    c.extension_ns = extension_ns;
    c.fixed = fixed;
    return c;
  endfunction

  // a gate's list as the engine reads it from the pool
  static function ct_gate_list from_table(gate_row_t row, const ref gate_pool_t pool[GATE_POOL]);
    ct_gate_list c;
    c = new();
    c.cycle_ns = longint'(row.cycle_time);
    c.extension_ns = longint'(row.cycle_ext);
    c.fixed = '{open: row.open, ipv_valid: row.ipv_valid, ipv: row.ipv};
    if (row.count != 0 && row.cycle_time != 0) begin
      for (int i = 0; i < int'(row.count); i++) begin
        gate_pool_t entry;
        entry = pool[(int'(row.start) + i) % GATE_POOL];
        c.entries.push_back('{open: entry.open, ipv_valid: entry.ipv_valid, ipv: entry.ipv,
                              interval_ns: longint'(entry.interval)});
      end
    end
    return c;
  endfunction

  function bit running();
    return entries.size() != 0 && cycle_ns != 0;
  endfunction

  // state at an offset into a cycle; past the last entry the last state holds
  function gate_result_t at_offset(longint offset);
    gate_result_t r;
    longint start;
    r = '{open: 1, ipv_valid: 0, ipv: '0};
    start = 0;
    foreach (entries[i]) begin
      r = '{open: entries[i].open, ipv_valid: entries[i].ipv_valid, ipv: entries[i].ipv};
      if (offset < start + entries[i].interval_ns) break;
      start += entries[i].interval_ns;
    end
    return r;
  endfunction
endclass

// one stretch of the time line: a list run from its anchor, or a fixed state
typedef struct {
  longint       from_ns;
  longint       anchor_ns;
  int           list_index;
  bit           fixed;
  gate_result_t state;
} gate_piece_t;

class ct_stream_gate_timeline;
  ct_gate_list lists[$];
  gate_piece_t pieces[$];
  gate_result_t idle_state;

  function new();
    idle_state = '{open: 0, ipv_valid: 0, ipv: '0};
  endfunction

  function gate_result_t state_at(longint t);
    gate_piece_t piece;
    longint cycle;
    int found;
    found = -1;
    foreach (pieces[i]) if (pieces[i].from_ns <= t) found = i;
    if (found < 0) return idle_state;
    piece = pieces[found];
    if (piece.fixed) return piece.state;
    cycle = lists[piece.list_index].cycle_ns;
    return lists[piece.list_index].at_offset((t - piece.anchor_ns) % cycle);
  endfunction

  // latest entry boundary, cycle start or piece start at or before t
  function longint last_boundary(longint t);
    gate_piece_t piece;
    ct_gate_list list;
    longint cycle_start;
    longint boundary;
    longint offset;
    int found;
    found = -1;
    foreach (pieces[i]) if (pieces[i].from_ns <= t) found = i;
    if (found < 0) return 0;
    piece = pieces[found];
    if (piece.fixed) return piece.from_ns;
    list = lists[piece.list_index];
    cycle_start = t - (t - piece.anchor_ns) % list.cycle_ns;
    boundary = cycle_start;
    offset = 0;
    foreach (list.entries[i]) begin
      if (cycle_start + offset > t || offset >= list.cycle_ns) break;
      boundary = cycle_start + offset;
      offset += list.entries[i].interval_ns;
    end
    return (boundary > piece.from_ns) ? boundary : piece.from_ns;
  endfunction

  // first cycle start of a running list at or after t, or -1 without a running list at t
  function longint next_cycle_start(longint t);
    gate_piece_t piece;
    longint cycle;
    int found;
    found = -1;
    foreach (pieces[i]) if (pieces[i].from_ns <= t) found = i;
    if (found < 0 || pieces[found].fixed) return -1;
    piece = pieces[found];
    cycle = lists[piece.list_index].cycle_ns;
    return piece.anchor_ns + ((t - piece.anchor_ns + cycle - 1) / cycle) * cycle;
  endfunction

  // A new list starts its first cycle at the effective time. The first old cycle that starts
  // with the effective time known and within its cycle time plus extension ends there, so
  // when it would have ended earlier its last state holds until the effective time. Any
  // later cycle is cut at the effective time.
  function void commit(ct_gate_list list, longint effective_ns, longint known_ns);
    gate_piece_t piece;
    gate_piece_t current;
    longint cycle;
    longint earliest;
    longint start;
    ct_gate_list old;
    if (pieces.size() != 0 && !pieces[pieces.size()-1].fixed) begin
      current  = pieces[pieces.size()-1];
      old      = lists[current.list_index];
      cycle    = old.cycle_ns;
      earliest = effective_ns - cycle - old.extension_ns;
      if (known_ns > earliest) earliest = known_ns;
      if (current.from_ns > earliest) earliest = current.from_ns;
      start = current.anchor_ns + ((earliest - current.anchor_ns + cycle - 1) / cycle) * cycle;
      if (start + cycle < effective_ns) begin
        piece = '{from_ns: start + cycle, anchor_ns: 0, list_index: -1, fixed: 1,
                  state: old.at_offset(cycle - 1)};
        pieces.push_back(piece);
      end
    end
    lists.push_back(list.copy());
    piece = '{from_ns: effective_ns, anchor_ns: effective_ns, list_index: lists.size() - 1,
              fixed: !list.running(), state: list.fixed};
    pieces.push_back(piece);
  endfunction
endclass
