// Records kept by the reassembler testbench.
package tb_reasm_pkg;
  import chb_pkg::*;

  typedef enum int {
    PktPending,
    PktExpected,
    PktDiscarded,
    PktDelivered
  } pkt_status_e;

  class pkt_c;
    int id;
    int flow;
    int key;  // source, class and port: the order we check
    int port;
    int len;
    bit bad_start;
    bit bad_late;
    byte unsigned data[];
    int cells[$];
    int last_cell;
    pkt_status_e status;
    longint unsigned done_cycle;
  endclass

  class cell_c;
    int id;
    int flow;
    int index;  // position in the flow, the sequence number before wrap
    int plane;
    bit no_evidence;
    int first_offset;
    int fill;
    bit cont_bad;
    int unsigned credit_cum;
    byte unsigned payload[PayloadBytes];
    int cont_bytes;
    int cont_pkt;
    int starts[$];
    int piece_bytes[$];  // continuing piece first
    int need;
    bit lost;
    bit late;
    int copies;  // instances put on links
    int dropped;  // instances the writer dropped
    bit stored;
    int handle;
    bit released;
    bit dead;
  endclass

  class key_c;
    int pkts[$];
  endclass

endpackage
