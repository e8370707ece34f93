// Slice of every carry write, seen at the flow tracker's ports

module tb_flow_probe
  import mgd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flow_desc_valid,
    input logic flow_desc_ready,
    input flow_desc_t flow_desc,
    input logic [SLICES-1:0] carry_write_valid,
    input pkt_id_t carry_write_id[SLICES]
);
  typedef logic [$bits(pkt_id_t)-1:0] id_bits_t;

  flow_handle_t flow_of[id_bits_t];
  bit continued[id_bits_t];
  int last_slice[int];
  int last_flow_of_slice[int];

  always @(posedge clk) begin
    if (!rst_n) begin
      flow_of.delete();
      continued.delete();
      last_slice.delete();
      last_flow_of_slice.delete();
    end else begin
      if (flow_desc_valid && flow_desc_ready && flow_desc.tracked && flow_desc.carry_out_en) begin
        flow_of[flow_desc.desc.id] = flow_desc.flow;
        continued[flow_desc.desc.id] = flow_desc.carry_in_use;
      end
      for (int slice = 0; slice < int'(SLICES); slice++) begin
        if (carry_write_valid[slice]) begin
          automatic id_bits_t id = carry_write_id[slice];
          mgd_tb_pkg::probe_slice_writes[slice]++;
          if (!flow_of.exists(id)) begin
            mgd_tb_pkg::probe_unknown_writes++;
          end else begin
            automatic int flow = int'(flow_of[id]);
            if (continued[id]) begin
              mgd_tb_pkg::probe_continued++;
              if (last_slice.exists(flow) && last_slice[flow] != slice)
                mgd_tb_pkg::probe_handovers++;
              else if (last_slice.exists(flow) && last_flow_of_slice[slice] == flow)
                mgd_tb_pkg::probe_follows++;
              else if (last_slice.exists(flow))
                mgd_tb_pkg::probe_returns++;
            end
            last_slice[flow] = slice;
            last_flow_of_slice[slice] = flow;
            flow_of.delete(id);
            continued.delete(id);
          end
        end
      end
    end
  end
endmodule

bind mgd_flow_tracker tb_flow_probe u_tb_flow_probe (
    .clk(clk),
    .rst_n(rst_n),
    .flow_desc_valid(flow_desc_valid),
    .flow_desc_ready(flow_desc_ready),
    .flow_desc(flow_desc),
    .carry_write_valid(carry_write_valid),
    .carry_write_id(carry_write_id)
);
