// Dispatcher types
package mgd_dispatch_pkg;

  import mgd_pkg::*;

  // SYN bit of the TCP flags
  localparam int unsigned TCP_FLAG_SYN = 1;

  localparam int unsigned LOAD_W = $clog2(SLICE_JOBS + 1);
  localparam int unsigned LIST_COUNT_W = CELL_W + 1;

  // Arrival order of packets, compared modulo 2^ARRIVAL_W. It is wider than
  // the packet ID, so two packets in the block never look equally old.
  localparam int unsigned ARRIVAL_W = CELL_W + 2;

  // Fate of a packet that is not scanned
  typedef struct packed {
    logic drop;
    drop_reason_e reason;
    unscanned_cause_e cause;
  } fate_t;

  // Packet in the ready list, or in a successor link
  typedef struct packed {
    logic [PKT_GEN_W-1:0] gen;
    logic [ARRIVAL_W-1:0] arrival;
    logic scan;
    logic tracked;
  } ready_entry_t;

  typedef struct packed {
    logic valid;
    logic [CELL_W-1:0] head;
    ready_entry_t entry;
  } successor_t;

  // Job fields of a packet, kept by head cell
  typedef struct packed {
    logic [PKT_LEN_W-1:0] payload_offset;
    logic [PKT_LEN_W-1:0] payload_len;
    logic [1:0] protocols;
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic [31:0] tcp_seq;
    flow_handle_t flow;
    logic carry_in_use;
    logic carry_out_en;
    logic scan;
    logic overload;
    logic overload_drop;
  } packet_entry_t;

  // Operations on the flow order tables
  typedef struct packed {
    pkt_id_t id;
    pkt_id_t pred;
    logic pred_valid;
    ready_entry_t entry;
  } order_link_t;

  typedef struct packed {
    pkt_id_t id;
    logic taken;
  } order_finish_t;

  // Job on its way to a slice, and its carry read. The slice is one-hot, so
  // that the job queue's head names its slice without a decoder.
  typedef struct packed {
    logic [SLICES-1:0] slice;
    logic needs_carry;
    scan_job_t job;
  } job_out_t;

  typedef struct packed {
    flow_handle_t flow;
    pkt_id_t id;
  } carry_request_t;

  typedef struct packed {
    pkt_id_t id;
    carry_t  carry;
  } carry_response_t;

endpackage
