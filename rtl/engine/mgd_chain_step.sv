// Chain state register of one lane and its one-cycle step.
//
// The continuation RAM of each epoch is addressed by the next state, so the
// RAM's own address register holds the state and its row (next chunk and
// child) is ready at the start of the step. The root has no number and no
// row, so it is kept as a clear valid bit beside the state. In the step we compare the row's
// chunk with the lane's chunk, compare the state with up to 16 ranges of the
// pair entry, and pick the child, the first range hit or the default. The
// ranges and the default arrive one cycle ahead and are registered here, so
// the only loop is RAM data, compare, select and RAM address. The state after
// the last step of a packet with keep set is saved in a register for a later
// packet of the flow, which preloads it no earlier than the cycle after.
module mgd_chain_step #(
    parameter  int unsigned STATES  = mgd_pkg::STATES,
    parameter  int unsigned STATE_W = mgd_pkg::STATE_W,
    parameter  int unsigned CHUNK_W = 32,
    parameter  int unsigned RANGES  = mgd_pkg::RANGES_PER_KEY,
    parameter  int unsigned EPOCHS  = mgd_pkg::EPOCHS,
    localparam int unsigned ROW_W   = 1 + CHUNK_W + STATE_W,
    localparam int unsigned ADDR_W  = $clog2(STATES),
    localparam int unsigned EPOCH_W = (EPOCHS > 1) ? $clog2(EPOCHS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Step inputs, one cycle ahead of the step
    input logic step_valid,
    input logic step_take,
    input logic step_last,
    input logic step_keep,
    input logic [EPOCH_W-1:0] step_epoch,
    input logic [CHUNK_W-1:0] step_chunk,
    input logic [RANGES-1:0] step_range_valid,
    input logic [RANGES-1:0][STATE_W-1:0] step_range_lo,
    input logic [RANGES-1:0][STATE_W-1:0] step_range_hi,
    input logic [RANGES-1:0][STATE_W-1:0] step_range_target,
    input logic step_default_valid,
    input logic [STATE_W-1:0] step_default,

    // Start state of the next packet, taken in place of this cycle's result
    input logic preload,
    input logic preload_valid,
    input logic [STATE_W-1:0] preload_state,

    // Step results, one cycle after the step
    output logic result_valid,
    output logic result_take,
    output logic result_old_valid,
    output logic [STATE_W-1:0] result_old,
    output logic result_new_valid,
    output logic [STATE_W-1:0] result_new,
    output logic result_continued,
    // New state for the carry-out, zero at the root, from a register of its own
    output logic [STATE_W-1:0] carry_state,

    // Saved state for a continued flow
    output logic saved_valid,
    output logic [STATE_W-1:0] saved_state,

    // Continuation table writes into an idle epoch
    input logic write_valid,
    input logic [EPOCH_W-1:0] write_epoch,
    input logic [ADDR_W-1:0] write_addr,
    input logic [ROW_W-1:0] write_row
);

  typedef struct packed {
    logic [STATE_W-1:0] child;
    logic [CHUNK_W-1:0] chunk;
    logic valid;
  } row_t;

  // A state with its valid bit clear is the root
  typedef struct packed {
    logic valid;
    logic [STATE_W-1:0] number;
  } state_t;

  // Step stage registers
  logic valid_q;
  logic take_q;
  logic save_q;
  logic [EPOCH_W-1:0] epoch_q;
  logic [CHUNK_W-1:0] chunk_q;
  logic [RANGES-1:0] range_valid_q;
  logic [RANGES-1:0][STATE_W-1:0] range_lo_q;
  logic [RANGES-1:0][STATE_W-1:0] range_hi_q;
  logic [RANGES-1:0][STATE_W-1:0] range_target_q;
  logic default_valid_q;
  logic [STATE_W-1:0] default_number_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      take_q  <= 1'b0;
      save_q  <= 1'b0;
    end else begin
      valid_q <= step_valid;
      take_q  <= step_valid && step_take;
      save_q  <= step_valid && step_last && step_keep;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_valid_q   <= '0;
      default_valid_q <= 1'b0;
    end else if (step_valid) begin
      range_valid_q   <= step_range_valid;
      default_valid_q <= step_default_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid) begin
      epoch_q <= step_epoch;
      chunk_q <= step_chunk;
      range_lo_q <= step_range_lo;
      range_hi_q <= step_range_hi;
      range_target_q <= step_range_target;
      default_number_q <= step_default;
    end
  end

  // Continuation RAMs
  state_t state_q;
  state_t state_next;
  row_t row[EPOCHS];
  row_t row_active;

  for (genvar e = 0; e < EPOCHS; e++) begin : g_epoch
    logic write_here;
    logic [ROW_W-1:0] read_row;

    assign write_here = write_valid && (write_epoch == EPOCH_W'(e));

    mgd_ram_sp #(
        .DEPTH(STATES),
        .WIDTH(ROW_W)
    ) u_continuation (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (1'b1),
        .we   (write_here),
        .addr (write_here ? write_addr : ADDR_W'(state_next.number)),
        .wdata(write_row),
        .rdata(read_row)
    );

    assign row[e] = row_t'(read_row);
  end

  assign row_active = row[epoch_q];

  // Ranges, innermost first
  logic [RANGES-1:0] range_hit;
  logic [RANGES-1:0] range_first;
  logic [STATE_W-1:0] range_state;
  state_t fallback;

  always_comb begin
    for (int r = 0; r < RANGES; r++) begin
      range_hit[r] = state_q.valid && range_valid_q[r] && (range_lo_q[r] <= state_q.number) &&
          (state_q.number <= range_hi_q[r]);
    end
    range_first = range_hit & ~(range_hit - RANGES'(1));
    range_state = '0;
    for (int r = 0; r < RANGES; r++) begin
      range_state |= range_first[r] ? range_target_q[r] : '0;
    end
    fallback = (range_hit != '0) ? {1'b1, range_state} : {default_valid_q, default_number_q};
  end

  // Select
  logic   continued;
  state_t state_step;

  assign continued  = state_q.valid && row_active.valid && (row_active.chunk == chunk_q);
  assign state_step = continued ? {1'b1, row_active.child} : fallback;

  always_comb begin
    if (preload) begin
      state_next = {preload_valid, preload_state};
    end else if (take_q) begin
      state_next = state_step;
    end else begin
      state_next = state_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
    end else if (preload || take_q) begin
      state_q <= state_next;
    end
  end

  // Saved state. It is read only from the register: the resolver rotates it
  // into another lane's preload, and a bypass here would tie this lane's RAM
  // to that lane's step.
  state_t state_final;
  logic saved_valid_q;
  logic [STATE_W-1:0] saved_number_q;

  assign state_final = take_q ? state_step : state_q;
  assign saved_valid = saved_valid_q;
  assign saved_state = saved_number_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saved_valid_q <= 1'b0;
    end else if (save_q) begin
      saved_valid_q <= state_final.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (save_q) begin
      saved_number_q <= state_final.number;
    end
  end

  // Results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result_take  <= 1'b0;
    end else begin
      result_valid <= valid_q;
      result_take  <= take_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_old_valid <= 1'b0;
      result_new_valid <= 1'b0;
      result_continued <= 1'b0;
    end else if (valid_q) begin
      result_old_valid <= state_q.valid;
      result_new_valid <= state_final.valid;
      result_continued <= take_q && continued;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q) begin
      result_old <= state_q.number;
      result_new <= state_final.number;
      carry_state <= state_final.valid ? state_final.number : '0;
    end
  end

endmodule
