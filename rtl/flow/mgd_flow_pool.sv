// Record pool of the flow index. The head register holds the next record
// for a new flow, so I1 never waits on the list behind it. Records that the
// cache stage did not install come back first, then the records freed by the
// table sweep, and after reset the records never used come from a counter.
module mgd_flow_pool
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    // Head record, taken by a new flow in I1
    input  logic                     take,
    output logic                     head_valid_q,
    output logic [FLOW_RECORD_W-1:0] head_q,
    // Record of a new flow that the cache stage held or shed
    input  logic                     give_back,
    input  logic [FLOW_RECORD_W-1:0] give_back_record,
    // Records freed by the table sweep
    input  logic                     push,
    output logic                     push_room,
    input  logic [FLOW_RECORD_W-1:0] push_record
);

  logic pool_load;
  logic [FLOW_RECORD_W:0] pool_next_q;
  logic list_valid;
  logic list_pop;
  logic [FLOW_RECORD_W-1:0] list_record;
  /* verilator lint_off UNUSEDSIGNAL */  // room is read from in_ready
  logic [$clog2(FREE_LIST+1)-1:0] list_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pool_load = take || !head_valid_q;

  // Records handed to new flows that the cache stage then held or shed come
  // back here and go out first. At most the two ops of I2 hold a record
  // that has left the head, so two places never overflow.
  logic [1:0] spare_valid_q;
  logic [1:0][FLOW_RECORD_W-1:0] spare_q;
  logic spare_pop;

  assign spare_pop = pool_load && spare_valid_q[0];
  assign list_pop  = pool_load && !spare_valid_q[0] && list_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid_q <= '0;
    end else begin
      case ({
        give_back, spare_pop
      })
        2'b10:   spare_valid_q <= {spare_valid_q[0], 1'b1};
        2'b01:   spare_valid_q <= {1'b0, spare_valid_q[1]};
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case ({
      give_back, spare_pop
    })
      2'b10: begin
        if (spare_valid_q[0]) begin
          spare_q[1] <= give_back_record;
        end else begin
          spare_q[0] <= give_back_record;
        end
      end
      2'b01:   spare_q[0] <= spare_q[1];
      2'b11: begin
        if (spare_valid_q[1]) begin
          spare_q[0] <= spare_q[1];
          spare_q[1] <= give_back_record;
        end else begin
          spare_q[0] <= give_back_record;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_next_q <= '0;
      head_valid_q <= 1'b0;
    end else if (pool_load) begin
      head_valid_q <= spare_valid_q[0] || list_valid || !pool_next_q[FLOW_RECORD_W];
      if (!spare_valid_q[0] && !list_valid && !pool_next_q[FLOW_RECORD_W]) begin
        pool_next_q <= pool_next_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pool_load) begin
      head_q <= spare_valid_q[0] ? spare_q[0] :
          list_valid ? list_record : pool_next_q[FLOW_RECORD_W-1:0];
    end
  end

  mgd_fifo #(
      .DEPTH(FREE_LIST),
      .WIDTH(FLOW_RECORD_W)
  ) u_free_list (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (push_room),
      .in_data  (push_record),
      .out_valid(list_valid),
      .out_ready(list_pop),
      .out_data (list_record),
      .count    (list_count)
  );

endmodule
