// Routed table manager from unknown register state through reset
module tb_gate_table_manager;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;
  localparam int unsigned SEED_SLOTS = EPOCHS * HASHED_DETECTORS * MAX_LEVELS;
  localparam int unsigned RANGE_SLOTS = EPOCHS * PORT_RANGES;
  localparam int unsigned RANGE_W = $bits(port_range_t);
  localparam int unsigned FLAGS_W = 8 + 4 + EPOCHS + IMAGE_GEN_W + SLICES;
  localparam int unsigned CONTROL_W = FLAGS_W + (SLICES + 1) * EPOCHS * IMAGE_GEN_W + SEED_SLOTS * SEED_W +
      RANGE_SLOTS * RANGE_W;

  logic clk;
  logic rst_n;
  logic [HOST_ADDR_W-1:0] table_addr;
  logic [31:0] table_len;
  logic table_start;
  logic load_busy;
  logic [3:0] load_result;
  logic load_done_pulse;
  logic load_error_pulse;
  logic active_epoch;
  logic image_valid;
  logic [EPOCHS-1:0] epoch_image_valid;
  logic [IMAGE_GEN_W-1:0] image_gen;
  logic [EPOCHS*IMAGE_GEN_W-1:0] epoch_image_gen;
  logic [SLICES*EPOCHS-1:0] slice_epoch_busy;
  logic [SLICES-1:0] slice_active_epoch;
  logic [SLICES*EPOCHS*IMAGE_GEN_W-1:0] slice_epoch_image_gen;
  table_write_t table_write;
  logic [SEED_SLOTS*SEED_W-1:0] seeds;
  logic [RANGE_SLOTS*RANGE_W-1:0] port_ranges;
  logic [HOST_ID_W-1:0] host_arid;
  logic [HOST_ADDR_W-1:0] host_araddr;
  logic [7:0] host_arlen;
  logic [2:0] host_arsize;
  logic [1:0] host_arburst;
  logic host_arvalid;
  logic host_arready;
  logic [HOST_ID_W-1:0] host_rid;
  logic [HOST_DATA_W-1:0] host_rdata;
  logic [1:0] host_rresp;
  logic host_rlast;
  logic host_rvalid;
  logic host_rready;
  int errors;

  // The epoch generations, the busy flags of the slices, the seeds and the
  // port ranges are unpacked arrays in the RTL. The netlist flattens each
  // into one port in the order of a concatenation, so element [0] (or
  // [0][0][0]) takes the top bits and the last element bit 0.
  mgd_table_manager dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .table_addr       (table_addr),
      .table_len        (table_len),
      .table_start      (table_start),
      .load_busy        (load_busy),
      .load_result      (load_result),
      .load_done_pulse  (load_done_pulse),
      .load_error_pulse (load_error_pulse),
      .active_epoch     (active_epoch),
      .image_valid      (image_valid),
      .epoch_image_valid(epoch_image_valid),
      .image_gen        (image_gen),
      .epoch_image_gen  (epoch_image_gen),
      .slice_epoch_busy (slice_epoch_busy),
      .slice_active_epoch(slice_active_epoch),
      .slice_epoch_image_gen(slice_epoch_image_gen),
      .table_write      (table_write),
      .seeds            (seeds),
      .port_ranges      (port_ranges),
      .host_arid        (host_arid),
      .host_araddr      (host_araddr),
      .host_arlen       (host_arlen),
      .host_arsize      (host_arsize),
      .host_arburst     (host_arburst),
      .host_arvalid     (host_arvalid),
      .host_arready     (host_arready),
      .host_rid         (host_rid),
      .host_rdata       (host_rdata),
      .host_rresp       (host_rresp),
      .host_rlast       (host_rlast),
      .host_rvalid      (host_rvalid),
      .host_rready      (host_rready)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Elements of the flattened arrays
  function automatic logic [IMAGE_GEN_W-1:0] epoch_gen(int unsigned epoch);
    return epoch_image_gen[(EPOCHS-1-epoch)*IMAGE_GEN_W+:IMAGE_GEN_W];
  endfunction

  function automatic logic [SEED_W-1:0] seed(int unsigned epoch, int unsigned detector,
                                             int unsigned level);
    int unsigned slot;
    slot = (epoch * HASHED_DETECTORS + detector) * MAX_LEVELS + level;
    return seeds[(SEED_SLOTS-1-slot)*SEED_W+:SEED_W];
  endfunction

  function automatic port_range_t port_range(int unsigned epoch, int unsigned index);
    int unsigned slot;
    slot = epoch * PORT_RANGES + index;
    return port_ranges[(RANGE_SLOTS-1-slot)*RANGE_W+:RANGE_W];
  endfunction

  // Control outputs: the load status and pulses, the epoch state, the table
  // write strobe, the read handshakes, and every seed and port range, which
  // the slices read whenever they scan. The table write payload and the read
  // address and length are read only with their valids, and the other
  // address channel fields are constants.
  function automatic logic [CONTROL_W-1:0] control_outputs();
    logic [CONTROL_W-1:0] outputs;
    int unsigned bit_index;
    outputs[FLAGS_W-1:0] = {
      load_busy,
      load_result,
      load_done_pulse,
      load_error_pulse,
      active_epoch,
      slice_active_epoch,
      image_valid,
      epoch_image_valid,
      image_gen,
      table_write.valid,
      host_arvalid,
      host_rready
    };
    bit_index = FLAGS_W;
    for (int unsigned epoch = 0; epoch < EPOCHS; epoch++) begin
      outputs[bit_index+:IMAGE_GEN_W] = epoch_gen(epoch);
      bit_index += IMAGE_GEN_W;
    end
    outputs[bit_index+:SLICES*EPOCHS*IMAGE_GEN_W] = slice_epoch_image_gen;
    bit_index += SLICES * EPOCHS * IMAGE_GEN_W;
    for (int unsigned epoch = 0; epoch < EPOCHS; epoch++) begin
      for (int unsigned detector = 0; detector < HASHED_DETECTORS; detector++) begin
        for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
          outputs[bit_index+:SEED_W] = seed(epoch, detector, level);
          bit_index += SEED_W;
        end
      end
      for (int unsigned index = 0; index < PORT_RANGES; index++) begin
        outputs[bit_index+:RANGE_W] = port_range(epoch, index);
        bit_index += RANGE_W;
      end
    end
    return outputs;
  endfunction

  // Name each array element still unknown in the first cycle after reset
  initial begin
    @(posedge rst_n);
    @(negedge clk);
    for (int unsigned epoch = 0; epoch < EPOCHS; epoch++) begin
      if ($isunknown(epoch_gen(epoch))) begin
        $display("ERROR: epoch_image_gen[%0d] unknown after reset", epoch);
      end
      for (int unsigned detector = 0; detector < HASHED_DETECTORS; detector++) begin
        for (int unsigned level = 0; level < MAX_LEVELS; level++) begin
          if ($isunknown(seed(epoch, detector, level))) begin
            $display("ERROR: seeds[%0d][%0d][%0d] unknown after reset", epoch, detector, level);
          end
        end
      end
      for (int unsigned index = 0; index < PORT_RANGES; index++) begin
        if ($isunknown(port_range(epoch, index))) begin
          $display("ERROR: port_ranges[%0d][%0d] unknown after reset", epoch, index);
        end
      end
    end
  end

  // No load is started, no slice holds an epoch and no read data arrives,
  // and the image address, length and every read response field are left
  // unknown
  initial begin
    errors = 0;
    rst_n = 1'b0;
    table_addr = 'x;
    table_len = 'x;
    table_start = 1'b0;
    slice_epoch_busy = '0;
    host_arready = 1'b1;
    host_rid = 'x;
    host_rdata = 'x;
    host_rresp = 'x;
    host_rlast = 'x;
    host_rvalid = 1'b0;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
