// Frames, pcap loading and latency statistics

class tb_packet;
  int index;
  byte unsigned data[$];
  bit [1:0] port;
  bit mac_error;
  bit [3:0] tuser;
  longint first_in_cycle = -1;
  longint last_in_cycle = -1;
  longint last_wire_cycle = -1;
  longint first_out_cycle = -1;
  longint last_out_cycle = -1;
  longint unsigned ingress_time_ns;

  function new(int index = 0);
    this.index = index;
  endfunction

  // FNV-1a over the frame bytes and length
  function int unsigned hash();
    int unsigned value = 32'h811c9dc5;
    foreach (data[i]) value = (value ^ 32'(data[i])) * 32'h01000193;
    return value ^ 32'(data.size());
  endfunction

  function bit same_bytes(tb_packet other);
    if (other.data.size() != data.size()) return 0;
    foreach (data[i]) if (data[i] != other.data[i]) return 0;
    return 1;
  endfunction

  function int unsigned beats();
    return (data.size() + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  function string describe();
    return $sformatf("frame %0d (%0d bytes, port %0d)", index, data.size(), port);
  endfunction
endclass

class tb_pcap;
  static function int unsigned read_le32(int fd, bit swap);
    int unsigned value = 0;
    for (int i = 0; i < 4; i++) begin
      int c = $fgetc(fd);
      if (c < 0) return 32'hffff_ffff;
      if (swap) value = (value << 8) | 32'(c);
      else value = value | (32'(c) << (8 * i));
    end
    return value;
  endfunction

  // Loads every record, then applies the ingress side file when one is given
  static function void load(string pcap_path, string side_path, ref tb_packet packets[$]);
    int fd;
    int unsigned magic;
    bit swap;
    fd = $fopen(pcap_path, "rb");
    if (fd == 0) $fatal(1, "cannot open pcap %s", pcap_path);
    magic = read_le32(fd, 0);
    if (magic == 32'ha1b2c3d4 || magic == 32'ha1b23c4d) swap = 0;
    else if (magic == 32'hd4c3b2a1 || magic == 32'h4d3cb2a1) swap = 1;
    else $fatal(1, "%s is not a pcap file (magic %08x)", pcap_path, magic);
    for (int i = 0; i < 4; i++) void'(read_le32(fd, swap));
    if (read_le32(fd, swap) != 1) $fatal(1, "%s does not hold Ethernet frames", pcap_path);

    forever begin
      int unsigned seconds, fraction, captured, original;
      tb_packet packet;
      seconds = read_le32(fd, swap);
      if ($feof(fd)) break;
      fraction = read_le32(fd, swap);
      captured = read_le32(fd, swap);
      original = read_le32(fd, swap);
      if (captured != original || captured > 65536)
        $fatal(
            1,
            "%s record %0d: %0d of %0d bytes captured",
            pcap_path,
            packets.size(),
            captured,
            original
        );
      packet = new(packets.size());
      for (int unsigned b = 0; b < captured; b++) begin
        int c = $fgetc(fd);
        if (c < 0) $fatal(1, "%s record %0d cut short", pcap_path, packet.index);
        packet.data.push_back(8'(c));
      end
      packets.push_back(packet);
    end
    $fclose(fd);
    if (side_path != "") apply_side_file(side_path, packets);
  endfunction

  static function void apply_side_file(string path, ref tb_packet packets[$]);
    int fd;
    int row = 0;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open ingress side file %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      int port, mac_error;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "%d %d", port, mac_error) != 2) $fatal(1, "%s: bad line '%s'", path, line);
      if (row >= packets.size()) $fatal(1, "%s has more rows than the pcap has frames", path);
      packets[row].port = 2'(port);
      packets[row].mac_error = mac_error != 0;
      row++;
    end
    $fclose(fd);
    if (row != packets.size())
      $fatal(1, "%s has %0d rows for %0d frames", path, row, packets.size());
  endfunction
endclass

class tb_stats;
  string  name;
  longint samples[$];

  function new(string name);
    this.name = name;
  endfunction

  function void add(longint value);
    samples.push_back(value);
  endfunction

  // Nearest-rank percentile
  function longint percentile(real fraction);
    longint sorted[$];
    int rank;
    if (samples.size() == 0) return -1;
    sorted = samples;
    sorted.sort();
    rank = int'($ceil(fraction * real'(sorted.size())));
    if (rank < 1) rank = 1;
    return sorted[rank-1];
  endfunction

  function longint maximum();
    return percentile(1.0);
  endfunction

  function void print();
    if (samples.size() == 0) begin
      $display("%s: no samples", name);
      return;
    end
    $display("%s: %0d samples, p50 %0d, p99 %0d, p99.9 %0d, max %0d cycles", name, samples.size(),
             percentile(0.5), percentile(0.99), percentile(0.999), maximum());
  endfunction
endclass
