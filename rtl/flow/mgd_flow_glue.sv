// Tracker glue: the pick of the index skid's input and the counter register
module mgd_flow_glue
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    // Hash stage and return slots into the index skid
    input  logic                     hash_valid,
    input  flow_op_t                 hash_op,
    input  logic                     admit_credit,
    input  logic    [    SLOT_W-1:0] admit_slot,
    input  logic                     reentry_valid,
    input  flow_op_t                 reentry_op,
    input  logic                     skid_in_ready,
    output logic                     skid_in_valid,
    output flow_op_t                 skid_in_op,
    output flow_op_t                 admit_op,
    output logic                     admit,
    output logic                     reentry_take,
    // Counter pulses of the tracker's units
    input  logic    [  COUNTERS-1:0] cache_count,
    input  logic    [  COUNTERS-1:0] side_count,
    input  logic                     write_error,
    input  logic                     sweep_freed,
    input  logic                     fill_take,
    input  logic                     fill_stale,
    output logic    [  COUNTERS-1:0] count_pulse
);

  // A descriptor offered to the skid stays offered until taken, even when a
  // lookup comes back from its slot meanwhile
  logic hash_offered_q;
  logic take_reentry;
  logic hash_offer;

  assign take_reentry = reentry_valid && !hash_offered_q;
  assign hash_offer   = hash_valid && admit_credit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_offered_q <= 1'b0;
    end else begin
      hash_offered_q <= hash_offer && !take_reentry && !skid_in_ready;
    end
  end

  always_comb begin
    admit_op = hash_op;
    admit_op.slot = admit_slot;
  end

  assign skid_in_valid = take_reentry || hash_offer;
  assign skid_in_op = take_reentry ? reentry_op : admit_op;
  assign reentry_take = skid_in_ready && take_reentry;
  assign admit = skid_in_ready && !take_reentry && hash_offer;

  // Counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_pulse <= '0;
    end else begin
      count_pulse <= cache_count | side_count;
      count_pulse[CNT_FLOW_WRITE_ERRORS] <= write_error;
      count_pulse[CNT_FLOW_SWEEP_FREED] <= sweep_freed;
      // A stale record is filled as a read error and counted apart
      count_pulse[CNT_FLOW_READ_ERRORS] <= cache_count[CNT_FLOW_READ_ERRORS] && !fill_stale;
      count_pulse[CNT_FLOW_STALE_RESTART] <= fill_take && fill_stale;
    end
  end

endmodule
