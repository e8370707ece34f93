// Unit testbench of mgd_parser: every frame of every test pcap against the
// reference model's descriptors
module tb_parser;

  import mgd_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned LINE_RATE_FRAMES = 2000;
  localparam int unsigned TIME_STEP_NS = 5;

  class frame_c;
    byte unsigned data[];
    int unsigned port;
    bit mac_error;
    pkt_desc_t expected;
    string name;
  endclass

  logic clk;
  logic rst_n;
  logic ingress_beat_valid;
  logic [DATA_W-1:0] ingress_data;
  logic [BEAT_BYTES-1:0] ingress_keep;
  logic ingress_last;
  ingress_user_t ingress_user;
  pkt_id_t ingress_id;
  logic [63:0] time_ns;
  logic desc_valid;
  logic desc_ready;
  pkt_desc_t desc;
  logic parser_ready;

  frame_c frames[$];
  pkt_desc_t expected[$];
  string expected_name[$];
  int unsigned gap_percent;
  int unsigned ready_percent;
  int unsigned cycles;
  int unsigned checked;
  int unsigned class_count[CLASSES];
  int unsigned errors;
  int unsigned next_head;
  string root_dir;

  mgd_parser dut (
      .clk(clk),
      .rst_n(rst_n),
      .ingress_beat_valid(ingress_beat_valid),
      .ingress_data(ingress_data),
      .ingress_keep(ingress_keep),
      .ingress_last(ingress_last),
      .ingress_user(ingress_user),
      .ingress_id(ingress_id),
      .time_ns(time_ns),
      .desc_valid(desc_valid),
      .desc_ready(desc_ready),
      .desc(desc),
      .parser_ready(parser_ready)
  );

  // Clock, time and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    time_ns <= time_ns + 64'(TIME_STEP_NS);
    cycles  <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

  // Test inputs
  function automatic void read_case(input string base, input string expect_path);
    int fd;
    int side_fd;
    int expect_fd;
    int value;
    int unsigned length;
    byte unsigned header[16];
    string line;
    int port;
    int mac;
    int fields;
    logic [3:0] pkt_class;
    logic [15:0] pkt_len;
    logic [127:0] src_ip;
    logic [127:0] dst_ip;
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic [7:0] protocol;
    logic [3:0] ipv6;
    logic [15:0] payload_offset;
    logic [15:0] payload_len;
    logic [31:0] tcp_seq;
    logic [7:0] tcp_flags;
    frame_c frame;
    int unsigned count;
    string name;

    name = base;
    fd = $fopen({root_dir, base, ".pcap"}, "rb");
    side_fd = $fopen({root_dir, base, ".ingress.txt"}, "r");
    expect_fd = $fopen({root_dir, expect_path}, "r");
    if (fd == 0 || side_fd == 0 || expect_fd == 0) begin
      $fatal(1, "cannot open the files of case %s", base);
    end

    // Global pcap header
    for (int i = 0; i < 24; i++) begin
      value = $fgetc(fd);
    end
    if (value < 0) begin
      $fatal(1, "%s.pcap: short header", name);
    end

    count = 0;
    forever begin
      value = $fgetc(fd);
      if (value < 0) begin
        break;
      end
      header[0] = 8'(value);
      for (int i = 1; i < 16; i++) begin
        header[i] = 8'($fgetc(fd));
      end
      length = {header[11], header[10], header[9], header[8]};
      frame = new();
      frame.name = $sformatf("%s frame %0d", name, count);
      frame.data = new[length];
      for (int unsigned i = 0; i < length; i++) begin
        frame.data[i] = 8'($fgetc(fd));
      end

      // Side file: port and MAC error
      do begin
        if ($fgets(line, side_fd) == 0) begin
          $fatal(1, "%s.ingress.txt: fewer rows than frames", name);
        end
      end while (line.len() < 2 || line[0] == "#");
      fields = $sscanf(line, "%d %d", port, mac);
      if (fields != 2) begin
        $fatal(1, "%s.ingress.txt: unparsed row '%s'", name, line);
      end
      frame.port = port;
      frame.mac_error = mac[0];

      // Expected descriptor
      do begin
        if ($fgets(line, expect_fd) == 0) begin
          $fatal(1, "%s.expect.txt: fewer rows than frames", name);
        end
      end while (line.len() < 2 || line[0] == "#");
      fields = $sscanf(
          line,
          "%h %h %h %h %h %h %h %h %h %h %h %h",
          pkt_class,
          pkt_len,
          src_ip,
          dst_ip,
          src_port,
          dst_port,
          protocol,
          ipv6,
          payload_offset,
          payload_len,
          tcp_seq,
          tcp_flags
      );
      if (fields != 12) begin
        $fatal(1, "%s.expect.txt: unparsed row '%s'", name, line);
      end
      frame.expected = '0;
      frame.expected.pkt_class = pkt_class_e'(pkt_class);
      frame.expected.pkt_len = PKT_LEN_W'(pkt_len);
      frame.expected.tuple.src_ip = src_ip;
      frame.expected.tuple.dst_ip = dst_ip;
      frame.expected.tuple.src_port = src_port;
      frame.expected.tuple.dst_port = dst_port;
      frame.expected.tuple.protocol = protocol;
      frame.expected.tuple.ipv6 = ipv6[0];
      frame.expected.payload_offset = PKT_LEN_W'(payload_offset);
      frame.expected.payload_len = PKT_LEN_W'(payload_len);
      frame.expected.tcp_seq = tcp_seq;
      frame.expected.tcp_flags = tcp_flags;
      frame.expected.port = PORT_W'(port);
      frames.push_back(frame);
      count++;
    end
    $fclose(fd);
    $fclose(side_fd);
    $fclose(expect_fd);
    $display("case %s: %0d frames", name, count);
  endfunction

  // Ingress driver, acting as the top: a frame starts only while parser_ready
  task automatic send_frame(input frame_c frame, output bit aborted);
    int unsigned beats;
    int unsigned beat;
    int unsigned length;
    pkt_desc_t   record;
    length = frame.data.size();
    beats = (length + BEAT_BYTES - 1) / BEAT_BYTES;
    beat = 0;
    aborted = 1'b0;
    while (beat < beats) begin
      @(negedge clk);
      if (!rst_n) begin
        ingress_beat_valid = 1'b0;
        aborted = 1'b1;
        return;
      end
      ingress_beat_valid = 1'b0;
      if (($urandom % 100) < gap_percent || (beat == 0 && !parser_ready)) begin
        continue;
      end
      ingress_data = DATA_W'($urandom);
      for (int i = 0; i < DATA_W / 32; i++) begin
        ingress_data[32*i+:32] = $urandom;
      end
      ingress_keep = '0;
      for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
        if (beat * BEAT_BYTES + i < length) begin
          ingress_data[8*i+:8] = frame.data[beat*BEAT_BYTES+i];
          ingress_keep[i] = 1'b1;
        end
      end
      ingress_last = (beat == beats - 1);
      ingress_user.port = PORT_W'(frame.port);
      ingress_user.mac_error = ingress_last ? frame.mac_error : 1'($urandom);
      ingress_beat_valid = 1'b1;
      if (beat == 0) begin
        ingress_id.head = CELL_W'(next_head);
        ingress_id.gen = PKT_GEN_W'($urandom);
        next_head = next_head + 1;
        record = frame.expected;
        record.id = ingress_id;
        record.timestamp = time_ns;
        expected.push_back(record);
        expected_name.push_back(frame.name);
      end else begin
        ingress_id = pkt_id_t'($urandom);
      end
      beat++;
    end
  endtask

  task automatic stop_sending();
    @(negedge clk);
    ingress_beat_valid = 1'b0;
  endtask

  // Descriptor sink and checker
  always @(negedge clk) begin
    desc_ready <= ($urandom % 100) < ready_percent;
  end

  always @(posedge clk) begin
    if (rst_n && desc_valid && desc_ready) begin
      if (expected.size() == 0) begin
        $error("descriptor with no frame outstanding: %p", desc);
        errors++;
      end else begin
        if (desc !== expected[0]) begin
          $error("%s: descriptor mismatch\n  got      %p\n  expected %p", expected_name[0], desc,
                 expected[0]);
          errors++;
        end
        class_count[desc.pkt_class]++;
        checked++;
        void'(expected.pop_front());
        void'(expected_name.pop_front());
      end
    end
  end

  // Closed in reset
  always @(posedge clk) begin
    if (!rst_n && (parser_ready || desc_valid)) begin
      $error("parser_ready or desc_valid high in reset");
      errors++;
    end
  end

  task automatic wait_drained();
    int unsigned limit;
    limit = 0;
    while (expected.size() != 0) begin
      @(posedge clk);
      limit++;
      if (limit > 10_000) begin
        $fatal(1, "%0d descriptors never came out", expected.size());
      end
    end
  endtask

  task automatic apply_reset(input int unsigned length);
    @(negedge clk);
    rst_n = 1'b0;
    ingress_beat_valid = 1'b0;
    repeat (length) @(negedge clk);
    expected.delete();
    expected_name.delete();
    rst_n = 1'b1;
  endtask

  initial begin
    string bases[$];
    string expects[$];
    string line;
    string base;
    string expect_path;
    int fd;
    int unsigned first_cycle;
    int unsigned line_rate_frames;
    int unsigned reset_after;
    int unsigned sent;
    int unsigned phase_start;
    bit aborted;
    real rate;

    // Paths in the case list are relative to the repository root
    if (!$value$plusargs("root=%s", root_dir)) begin
      root_dir = "";
    end
    fd = $fopen({root_dir, "dv/unit/parser/expected/cases.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open dv/unit/parser/expected/cases.txt under '%s'", root_dir);
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() > 1 && line[0] != "#") begin
        if ($sscanf(line, "%s %s", base, expect_path) != 2) begin
          $fatal(1, "cases.txt: unparsed row '%s'", line);
        end
        bases.push_back(base);
        expects.push_back(expect_path);
      end
    end
    $fclose(fd);
    if (bases.size() == 0) begin
      $fatal(1, "no cases listed");
    end
    foreach (bases[i]) begin
      read_case(bases[i], expects[i]);
    end

    rst_n = 1'b0;
    time_ns = 64'd1_000_000;
    cycles = 0;
    ingress_beat_valid = 1'b0;
    ingress_data = '0;
    ingress_keep = '0;
    ingress_last = 1'b0;
    ingress_user = '0;
    ingress_id = '0;
    gap_percent = 0;
    ready_percent = 100;
    next_head = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Every frame, with random gaps and descriptor backpressure
    foreach (frames[i]) begin
      if (i % 500 == 0) begin
        gap_percent   = $urandom % 40;
        ready_percent = (i % 1000 == 0) ? 10 + $urandom % 30 : 50 + $urandom % 51;
      end
      send_frame(frames[i], aborted);
    end
    stop_sending();
    wait_drained();
    $display("all frames: %0d descriptors checked", checked);
    if (checked != frames.size()) begin
      $fatal(1, "%0d frames sent, %0d descriptors checked", frames.size(), checked);
    end

    // Line rate: back-to-back frames with no gaps and no backpressure
    gap_percent = 0;
    ready_percent = 100;
    line_rate_frames = 0;
    @(negedge clk);
    first_cycle = cycles;
    foreach (frames[i]) begin
      if (frames[i].data.size() <= BEAT_BYTES && line_rate_frames < LINE_RATE_FRAMES) begin
        send_frame(frames[i], aborted);
        line_rate_frames++;
      end
    end
    stop_sending();
    rate = real'(line_rate_frames) / real'(cycles - first_cycle - 1);
    wait_drained();
    $display("one-beat frames at line rate: %0d frames in %0d cycles, %0.3f frames per cycle",
             line_rate_frames, cycles - first_cycle, rate);
    if (rate < 0.5) begin
      $fatal(1, "parser takes fewer than one frame every two cycles");
    end

    // Reset in mid-traffic, then traffic from the first cycle after it
    for (int round = 0; round < 4; round++) begin
      gap_percent = 10;
      ready_percent = 60;
      reset_after = 20 + $urandom % 200;
      phase_start = cycles;
      sent = 0;
      fork
        begin
          foreach (frames[i]) begin
            if (i % 7 == round) begin
              send_frame(frames[i], aborted);
              if (aborted) begin
                break;
              end
              sent++;
            end
          end
        end
        begin
          wait (cycles - phase_start >= reset_after);
          apply_reset(1 + $urandom % 5);
        end
      join
      for (int i = round; i < 300; i += 4) begin
        send_frame(frames[i], aborted);
      end
      stop_sending();
      wait_drained();
    end

    foreach (class_count[k]) begin
      $display("class %0d: %0d descriptors", k, class_count[k]);
      if (class_count[k] == 0) begin
        $fatal(1, "class %0d never seen", k);
      end
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("%0d descriptors checked in %0d cycles", checked, cycles);
    $display("TEST PASSED");
    $finish;
  end

endmodule
