// Fixed delay line with a reset valid bit beside the data.
//
// Short or narrow lines are flop chains. A line of more than 4,096 data bits
// is a ring in a two-port RAM whose pointers step with the valid entries. An
// entry is read a cycle before it leaves, DEPTH cycles after it came in.
module mgd_engine_delay #(
    parameter int unsigned DEPTH = 1,
    parameter int unsigned WIDTH = 8
) (
    /* verilator lint_off UNUSEDSIGNAL */  // a line of no stages is a wire
    input  logic             clk,
    input  logic             rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    output logic [WIDTH-1:0] out_data
);

  localparam bit USE_RAM = (DEPTH >= 2) && (DEPTH * WIDTH > 4096);

  if (DEPTH == 0) begin : g_wire
    assign out_valid = in_valid;
    assign out_data  = in_data;

  end else begin : g_line
    logic valid_q[DEPTH];

    // Valid chain
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[0] <= 1'b0;
      end else begin
        valid_q[0] <= in_valid;
      end
    end

    for (genvar i = 1; i < DEPTH; i++) begin : g_valid
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[i] <= 1'b0;
        end else begin
          valid_q[i] <= valid_q[i-1];
        end
      end
    end

    assign out_valid = valid_q[DEPTH-1];

    if (!USE_RAM) begin : g_flops
      logic [WIDTH-1:0] data_q[DEPTH];

      always_ff @(posedge clk) begin
        if (in_valid) begin
          data_q[0] <= in_data;
        end
      end

      for (genvar i = 1; i < DEPTH; i++) begin : g_stage
        always_ff @(posedge clk) begin
          if (valid_q[i-1]) begin
            data_q[i] <= data_q[i-1];
          end
        end
      end

      assign out_data = data_q[DEPTH-1];

    end else begin : g_ring
      localparam int unsigned RING = 1 << $clog2(DEPTH);
      localparam int unsigned RING_W = $clog2(RING);

      // Free-running pointers were equal in every slice and merged by synthesis
      logic [RING_W-1:0] write_ptr_q;
      logic [RING_W-1:0] read_ptr_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_ptr_q <= '0;
          read_ptr_q  <= '0;
        end else begin
          if (in_valid) begin
            write_ptr_q <= write_ptr_q + 1'b1;
          end
          if (valid_q[DEPTH-2]) begin
            read_ptr_q <= read_ptr_q + 1'b1;
          end
        end
      end

      mgd_ram_1r1w #(
          .DEPTH(RING),
          .WIDTH(WIDTH)
      ) u_ring (
          .clk       (clk),
          .rst_n     (rst_n),
          .read_en   (1'b1),
          .read_addr (read_ptr_q),
          .read_data (out_data),
          .write_en  (1'b1),
          .write_addr(write_ptr_q),
          .write_data(in_data)
      );
    end
  end

endmodule
