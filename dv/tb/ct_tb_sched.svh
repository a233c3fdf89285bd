// one frame seen at an egress stream, stamped with cycles and block time
class ct_tb_tx_event;
  int unsigned     port;
  bit              stream;
  int unsigned     id;
  int unsigned     length;
  longint unsigned valid_cycle;
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  longint          valid_ns;
  longint          first_ns;
  longint          last_ns;
endclass

typedef struct {
  longint unsigned cycle;
  longint          ns;
  bit              value;
} hold_edge_t;

localparam int unsigned BLOCK_RING = 1 << 20;

ct_tb_tx_event tx_events[NUM_PORTS][$];
hold_edge_t hold_edges[NUM_PORTS][$];
bit hold_level[NUM_PORTS];
longint block_ring[BLOCK_RING];
longint unsigned block_cycle;
longint block_now;

// first cycle whose block time is at or after t, within the last BLOCK_RING cycles
function automatic longint unsigned cycle_at(longint t);
  longint unsigned at;
  at = block_cycle;
  while (at > 0 && block_cycle - at < BLOCK_RING - 1 && block_ring[(at-1)%BLOCK_RING] >= t) at--;
  return at;
endfunction

function automatic longint block_time_of(longint unsigned at);
  if (block_cycle - at >= BLOCK_RING) return -1;
  return block_ring[at%BLOCK_RING];
endfunction
