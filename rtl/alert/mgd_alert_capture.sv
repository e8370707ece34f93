// Alert record assembly
//
// Every descriptor the dispatcher takes is written into a RAM indexed by the
// packet's head cell. A verdict of alert, drop or drop-flow reads that entry
// back two cycles later and leaves as one alert record. The head cannot be
// reallocated in between, because the packet is freed only after release
// has taken this verdict.
module mgd_alert_capture
  import mgd_pkg::*;
#(
    parameter int unsigned SOURCES = SLICES
) (
    input logic clk,
    input logic rst_n,

    // Descriptors at parse time
    input logic      desc_valid,
    input pkt_desc_t desc,

    // Verdicts, at most one source valid per cycle
    input logic     [SOURCES-1:0] verdict_valid,
    input verdict_t               verdict      [SOURCES],

    // Records
    output logic          record_valid,
    output alert_record_t record
);

  typedef struct packed {
    action_e action;
    logic [RECORD_COUNT_W-1:0] recorded;
    logic [EVENT_COUNT_W-1:0] occurrences;
    logic [EVENT_COUNT_W-1:0] qualifying;
    logic [SIG_ID_W-1:0] deciding_sig;
    logic [IMAGE_GEN_W-1:0] image_gen;
    event_t [RECORD_EVENTS-1:0] events;
  } verdict_fields_t;

  localparam int unsigned DESC_W = $bits(alert_desc_t);

  // Descriptor stage
  logic desc_valid_d1;
  logic [CELL_W-1:0] desc_head_d1;
  alert_desc_t desc_fields_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_d1 <= 1'b0;
    end else begin
      desc_valid_d1 <= desc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_valid) begin
      desc_head_d1 <= desc.id.head;
      desc_fields_d1.tuple <= desc.tuple;
      desc_fields_d1.port <= desc.port;
      desc_fields_d1.timestamp <= desc.timestamp;
      desc_fields_d1.tcp_seq <= desc.tcp_seq;
    end
  end

  // Verdict select
  verdict_t verdict_chosen;
  logic verdict_any;

  always_comb begin
    verdict_chosen = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (verdict_valid[source]) begin
        verdict_chosen = verdict_chosen | verdict[source];
      end
    end
  end

  assign verdict_any = |verdict_valid;

  // Verdict stages
  logic alert_v1;
  logic alert_v2;
  logic [CELL_W-1:0] head_v1;
  verdict_fields_t fields_v1;
  verdict_fields_t fields_v2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alert_v1 <= 1'b0;
      alert_v2 <= 1'b0;
    end else begin
      alert_v1 <= verdict_any && (verdict_chosen.action != ACTION_PASS);
      alert_v2 <= alert_v1;
    end
  end

  always_ff @(posedge clk) begin
    if (verdict_any) begin
      head_v1 <= verdict_chosen.id.head;
      fields_v1.action <= verdict_chosen.action;
      fields_v1.recorded <= verdict_chosen.recorded;
      fields_v1.occurrences <= verdict_chosen.occurrences;
      fields_v1.qualifying <= verdict_chosen.qualifying;
      fields_v1.deciding_sig <= verdict_chosen.deciding_sig;
      fields_v1.image_gen <= verdict_chosen.image_gen;
      fields_v1.events <= verdict_chosen.events;
    end
    if (alert_v1) begin
      fields_v2 <= fields_v1;
    end
  end

  // Descriptor RAM
  logic [DESC_W-1:0] desc_read_data;

  mgd_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(DESC_W)
  ) u_desc_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (alert_v1),
      .read_addr (head_v1),
      .read_data (desc_read_data),
      .write_en  (desc_valid_d1),
      .write_addr(desc_head_d1),
      .write_data(desc_fields_d1)
  );

  // Record
  alert_desc_t desc_read;
  assign desc_read = alert_desc_t'(desc_read_data);

  // Events past the recorded count are zero in the record, and so is the
  // sequence number of a UDP packet.
  always_comb begin
    record = '0;
    record.desc = desc_read;
    if (desc_read.tuple.protocol != 8'd6) begin
      record.desc.tcp_seq = '0;
    end
    record.action = fields_v2.action;
    record.recorded = fields_v2.recorded;
    record.occurrences = fields_v2.occurrences;
    record.qualifying = fields_v2.qualifying;
    record.deciding_sig = fields_v2.deciding_sig;
    record.image_gen = fields_v2.image_gen;
    for (int slot = 0; slot < RECORD_EVENTS; slot++) begin
      if (RECORD_COUNT_W'(slot) < fields_v2.recorded) begin
        record.events[slot] = fields_v2.events[slot];
      end
    end
  end

  assign record_valid = alert_v2;

  // Fields of the inputs that an alert record leaves out
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_fields = ^{
      desc.id.gen, desc.pkt_class, desc.pkt_len, desc.payload_offset, desc.payload_len,
      desc.tcp_flags, verdict_chosen.id.gen, verdict_chosen.matched, verdict_chosen.prio,
      verdict_chosen.stat_group, verdict_chosen.carry_mismatch, verdict_chosen.epoch
  };

endmodule
