// Types and helpers shared by the verdict unit's stages
package mgd_verdict_pkg;

  import mgd_pkg::*;

  localparam int unsigned GROUP_EVENTS = 8;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_EVENTS + 1);

  // Strongest qualifying event seen so far
  typedef struct packed {
    logic valid;
    logic [PRIORITY_W-1:0] prio;
    action_e action;
    logic [SIG_ID_W-1:0] sig;
    logic [STAT_GROUP_W-1:0] stat_group;
  } candidate_t;

  // Qualifying events in scan order, zero past count
  typedef struct packed {
    event_t [RECORD_EVENTS-1:0] events;
    logic [RECORD_COUNT_W-1:0]  count;
  } event_list_t;

  // The later candidate wins only when strictly stronger, so ties keep scan order
  function automatic candidate_t stronger(input candidate_t earlier, input candidate_t later);
    if (later.valid && (!earlier.valid || {later.prio, later.action} > {earlier.prio, earlier.action}))
    begin
      return later;
    end
    return earlier;
  endfunction

  // Appends the later list behind the earlier one, keeping the first entries
  function automatic event_list_t append(input event_list_t earlier, input event_list_t later);
    event_list_t joined;
    event_t [RECORD_EVENTS-1:0] shifted;
    logic [RECORD_COUNT_W:0] total;

    // Shift the later list up by the earlier count, one bit at a time
    shifted = later.events;
    for (int b = 0; b < RECORD_COUNT_W; b++) begin
      if (earlier.count[b]) begin
        shifted = shifted << ($bits(event_t) * (1 << b));
      end
    end

    total = earlier.count + later.count;
    joined.events = earlier.events | shifted;
    joined.count = (total > (RECORD_COUNT_W + 1)'(RECORD_EVENTS)) ? RECORD_COUNT_W'(RECORD_EVENTS) : total[RECORD_COUNT_W-1:0];
    return joined;
  endfunction

endpackage
