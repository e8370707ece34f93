// Dispatcher types
package mgd_dispatch_pkg;

  import mgd_pkg::*;

  // Packets outstanding in one slice, from job to verdict
  localparam int unsigned LOAD_W = 6;
  localparam int unsigned LIST_COUNT_W = CELL_W + 1;

  // Job fields kept in the ready list, indexed by head cell
  typedef struct packed {
    logic [PKT_GEN_W-1:0] gen;
    logic [PKT_LEN_W-1:0] payload_offset;
    logic [PKT_LEN_W-1:0] payload_len;
    logic [1:0] protocols;
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic [31:0] tcp_seq;
  } ready_entry_t;

  // A decided packet waiting for its link to be taken
  typedef struct packed {
    release_link_t link;
    logic scan;
    release_verdict_t direct;
    ready_entry_t entry;
  } pending_t;

endpackage
