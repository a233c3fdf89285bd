// stream gate schedules on the block time line, after IEEE 802.1Q, 8.6.5.2 stream gates, with the
// cycle-time extension rule of the enhancements for scheduled traffic

typedef struct {
  bit     open;
  bit     ipv_valid;
  pcp_t   ipv;
  longint interval_ns;
} gate_entry_t;

typedef struct {
  bit     open;
  bit     ipv_valid;
  pcp_t   ipv;
} gate_result_t;

class ct_gate_list;
  gate_entry_t entries[$];
  longint cycle_ns;
  longint extension_ns;

  function ct_gate_list copy();
    ct_gate_list c;
    c = new();
    c.entries = entries;
    c.cycle_ns = cycle_ns;
    c.extension_ns = extension_ns;
    return c;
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
  longint decision_lead_ns;

  function new();
    idle_state = '{open: 1, ipv_valid: 0, ipv: '0};
    decision_lead_ns = 0;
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
    if (cycle <= 0) return lists[piece.list_index].at_offset(t - piece.anchor_ns);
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
  // holds the effective time is stretched to it when that takes at most one extension, unless
  // its decision point had passed when the commit was armed. Otherwise the old cycle is cut.
  function void commit(ct_gate_list list, longint effective_ns, longint armed_ns);
    gate_piece_t piece;
    longint start;
    longint cycle;
    ct_gate_list old;
    if (pieces.size() != 0 && !pieces[pieces.size()-1].fixed) begin
      old   = lists[pieces[pieces.size()-1].list_index];
      cycle = old.cycle_ns;
      start = (cycle > 0) ? cycle_start(effective_ns) : effective_ns;
      if (start != effective_ns && effective_ns - start <= old.extension_ns &&
          armed_ns <= start - cycle - decision_lead_ns && start - cycle >= pieces[pieces.size()-1].from_ns) begin
        piece = '{from_ns: start, anchor_ns: 0, list_index: -1, fixed: 1,
                  state: old.at_offset(cycle - 1)};
        pieces.push_back(piece);
      end
    end
    lists.push_back(list.copy());
    piece = '{from_ns: effective_ns, anchor_ns: effective_ns, list_index: lists.size() - 1,
              fixed: 0, state: idle_state};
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
