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
