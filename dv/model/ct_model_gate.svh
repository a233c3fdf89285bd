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

  // offsets into the cycle where the state may change
  function void edges(ref longint offsets[$]);
    longint start;
    offsets.delete();
    start = 0;
    foreach (entries[i]) begin
      offsets.push_back(start);
      start += entries[i].interval_ns;
      if (start >= cycle_ns) break;
    end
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

class ct_gate_timeline;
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

  // start of the cycle of the current list that holds t
  function longint cycle_start(longint t);
    gate_piece_t piece;
    longint cycle;
    piece = pieces[pieces.size()-1];
    cycle = lists[piece.list_index].cycle_ns;
    return piece.anchor_ns + ((t - piece.anchor_ns) / cycle) * cycle;
  endfunction

  // A new list starts its first cycle at the effective time. The old cycle before the one that
  // holds the effective time is stretched to it when that takes at most one extension, and the
  // effective time was known at that cycle's start. Otherwise the old cycle is cut.
  function void commit(ct_gate_list list, longint effective_ns, longint known_ns);
    gate_piece_t piece;
    longint start;
    longint cycle;
    ct_gate_list old;
    if (pieces.size() != 0 && !pieces[pieces.size()-1].fixed) begin
      old   = lists[pieces[pieces.size()-1].list_index];
      cycle = old.cycle_ns;
      start = (cycle > 0) ? cycle_start(effective_ns) : effective_ns;
      if (start != effective_ns && effective_ns - start <= old.extension_ns &&
          known_ns <= start - cycle && start - cycle >= pieces[pieces.size()-1].from_ns) begin
        piece = '{from_ns: start, anchor_ns: 0, list_index: -1, fixed: 1,
                  state: old.at_offset(cycle - 1)};
        pieces.push_back(piece);
      end
    end
    lists.push_back(list.copy());
    piece = '{from_ns: effective_ns, anchor_ns: effective_ns, list_index: lists.size() - 1,
              fixed: !list.running(), state: list.fixed};
    pieces.push_back(piece);
  endfunction

  // distance from t to the nearest time the state may change, for placing frames
  function longint edge_distance(longint t);
    longint best;
    longint offsets[$];
    gate_piece_t piece;
    longint cycle;
    longint base;
    best = 64'h7fff_ffff_ffff_ffff;
    foreach (pieces[i]) begin
      longint d;
      d = (t > pieces[i].from_ns) ? t - pieces[i].from_ns : pieces[i].from_ns - t;
      if (d < best) best = d;
    end
    if (pieces.size() == 0) return best;
    foreach (pieces[i]) if (pieces[i].from_ns <= t) piece = pieces[i];
    if (piece.fixed || piece.list_index < 0) return best;
    cycle = lists[piece.list_index].cycle_ns;
    lists[piece.list_index].edges(offsets);
    base = piece.anchor_ns + ((t - piece.anchor_ns) / cycle) * cycle;
    for (longint b = base - cycle; b <= base + cycle; b += cycle) begin
      foreach (offsets[i]) begin
        longint d;
        d = (t > b + offsets[i]) ? t - (b + offsets[i]) : b + offsets[i] - t;
        if (d < best) best = d;
      end
    end
    return best;
  endfunction
endclass
