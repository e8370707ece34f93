// Alert interrupt coalescing
//
// Published records count as unsignalled until the alert interrupt bit is
// raised, which happens when their number reaches the count threshold or
// when the oldest of them has waited the set time. The deadline is the time
// of the oldest publication plus the wait, added over two cycles and then
// compared one half per cycle, so the time path is three short stages.
module mgd_alert_coalesce
  import mgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [63:0] time_ns,
    input logic        published,
    input logic [15:0] coalesce_count,
    input logic [31:0] coalesce_time,

    output logic irq_written
);

  logic [63:0] time_q;
  logic [15:0] unsignalled_q;
  logic count_hit;
  logic time_hit;
  logic fire;
  logic arm;

  // Time and register samples
  logic [15:0] count_limit_q;
  logic [31:0] wait_time_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= '0;
      count_limit_q <= '0;
      wait_time_q <= '0;
    end else begin
      time_q <= time_ns;
      count_limit_q <= coalesce_count;
      wait_time_q <= coalesce_time;
    end
  end

  // Count threshold
  logic [16:0] unsignalled_plus;
  assign unsignalled_plus = {1'b0, unsignalled_q} + 17'd1;
  assign count_hit = published && (count_limit_q != '0)
      && (unsignalled_plus >= {1'b0, count_limit_q});

  assign fire = count_hit || time_hit;
  assign arm = published && (unsignalled_q == '0) && !fire && (wait_time_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsignalled_q <= '0;
    end else if (fire) begin
      unsignalled_q <= '0;
    end else if (published && (unsignalled_q != '1)) begin
      unsignalled_q <= unsignalled_q + 1'b1;
    end
  end

  // Deadline, low half then high half
  logic arm_s1_q;
  logic deadline_valid_q;
  logic compare_valid_q;
  logic carry_s1_q;
  logic [31:0] low_s1_q;
  logic [31:0] high_base_s1_q;
  logic [63:0] deadline_q;
  logic high_greater_q;
  logic high_equal_q;
  logic low_reached_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_s1_q <= 1'b0;
      deadline_valid_q <= 1'b0;
      compare_valid_q <= 1'b0;
    end else if (fire) begin
      arm_s1_q <= 1'b0;
      deadline_valid_q <= 1'b0;
      compare_valid_q <= 1'b0;
    end else begin
      arm_s1_q <= arm;
      if (arm_s1_q) begin
        deadline_valid_q <= 1'b1;
      end
      compare_valid_q <= deadline_valid_q && (wait_time_q != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (arm) begin
      {carry_s1_q, low_s1_q} <= {1'b0, time_q[31:0]} + {1'b0, wait_time_q};
      high_base_s1_q <= time_q[63:32];
    end
    if (arm_s1_q) begin
      deadline_q <= {high_base_s1_q + 32'(carry_s1_q), low_s1_q};
    end
    high_greater_q <= time_q[63:32] > deadline_q[63:32];
    high_equal_q   <= time_q[63:32] == deadline_q[63:32];
    low_reached_q  <= time_q[31:0] >= deadline_q[31:0];
  end

  assign time_hit = compare_valid_q && (high_greater_q || (high_equal_q && low_reached_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_written <= 1'b0;
    end else begin
      irq_written <= fire;
    end
  end

endmodule
