// Flow key and index hashes. Every 32-bit word of the 5-tuple is hashed
// with its own seed in parallel and the results are folded by XOR, so the
// seed enters every word and the four stages each hold one add.
module mgd_flow_hash
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic      [31:0] flow_seed[3],
    input  logic             in_valid,
    output logic             in_ready,
    input  pkt_desc_t        in_desc,
    input  logic             in_scan,
    output logic             out_valid,
    input  logic             out_ready,
    output flow_op_t         out_op
);

  localparam int unsigned HASHES = 3 + DIGEST_WORDS;
  localparam logic [31:0] WORD_STEP = 32'h9E37_79B9;

  typedef logic [KEY_WORDS-1:0][31:0] word_set_t;
  typedef logic [HASHES-1:0][KEY_WORDS-1:0][31:0] hash_set_t;

  function automatic logic [31:0] word_seed(input logic [31:0] base, input int unsigned word);
    return base ^ (WORD_STEP * 32'(word + 1));
  endfunction

  logic advance;
  logic [3:0] stage_valid_q;
  pkt_desc_t stage_desc_q[4];
  logic [3:0] stage_scan_q;
  hash_set_t round1_q;
  hash_set_t round2_q;
  hash_set_t round3_q;
  logic [HASHES-1:0][31:0] folded_q;

  assign advance  = !out_valid || out_ready;
  assign in_ready = advance;

  // Key words and per-hash seeds
  word_set_t words;
  logic [HASHES-1:0][31:0] base_seed_q;

  // The per-hash seeds are registered, because they reach every word of
  // every hash. A new seed is in use from the cycle after it is set.
  always_ff @(posedge clk) begin
    base_seed_q[0] <= flow_seed[0];
    base_seed_q[1] <= flow_seed[1];
    base_seed_q[2] <= flow_seed[2];
    for (int digest = 0; digest < DIGEST_WORDS; digest++) begin
      base_seed_q[3+digest] <= flow_seed[2] + 32'(digest + 1);
    end
  end

  always_comb begin
    words[0] = in_desc.tuple.src_ip[31:0];
    words[1] = in_desc.tuple.src_ip[63:32];
    words[2] = in_desc.tuple.src_ip[95:64];
    words[3] = in_desc.tuple.src_ip[127:96];
    words[4] = in_desc.tuple.dst_ip[31:0];
    words[5] = in_desc.tuple.dst_ip[63:32];
    words[6] = in_desc.tuple.dst_ip[95:64];
    words[7] = in_desc.tuple.dst_ip[127:96];
    words[8] = {in_desc.tuple.src_port, in_desc.tuple.dst_port};
    words[9] = {23'd0, in_desc.tuple.protocol, in_desc.tuple.ipv6};
  end

  // Round 1: seed and first add
  hash_set_t round1;

  always_comb begin
    for (int hash = 0; hash < HASHES; hash++) begin
      for (int word = 0; word < KEY_WORDS; word++) begin
        logic [31:0] x;
        x = words[word] ^ word_seed(base_seed_q[hash], word);
        round1[hash][word] = x + (x << 10);
      end
    end
  end

  // Rounds 2 and 3
  hash_set_t round2;
  hash_set_t round3;

  always_comb begin
    for (int hash = 0; hash < HASHES; hash++) begin
      for (int word = 0; word < KEY_WORDS; word++) begin
        logic [31:0] x;
        x = round1_q[hash][word];
        x = x ^ (x >> 6);
        round2[hash][word] = x + (x << 3);
        x = round2_q[hash][word];
        x = x ^ (x >> 11);
        x = x + (x << 15);
        round3[hash][word] = x ^ (x >> 13);
      end
    end
  end

  // Fold: the digest hashes cover the address words only
  logic [HASHES-1:0][31:0] folded;

  always_comb begin
    for (int hash = 0; hash < HASHES; hash++) begin
      folded[hash] = '0;
      for (int word = 0; word < KEY_WORDS; word++) begin
        if (hash < 3 || word < 8) begin
          folded[hash] = folded[hash] ^ round3_q[hash][word];
        end
      end
    end
  end

  // Pipeline registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      stage_scan_q  <= '0;
    end else if (advance) begin
      stage_valid_q <= {stage_valid_q[2:0], in_valid};
      stage_scan_q  <= {stage_scan_q[2:0], in_scan};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage_desc_q[0] <= in_desc;
      for (int stage = 1; stage < 4; stage++) begin
        stage_desc_q[stage] <= stage_desc_q[stage-1];
      end
      round1_q <= round1;
      round2_q <= round2;
      round3_q <= round3;
      folded_q <= folded;
    end
  end

  // Key and op
  pkt_desc_t last_desc;
  logic tracked;

  assign last_desc = stage_desc_q[3];
  assign tracked   = (last_desc.pkt_class == CLASS_TCP) || (last_desc.pkt_class == CLASS_UDP);
  assign out_valid = stage_valid_q[3];

  always_comb begin
    out_op = '0;
    out_op.desc = last_desc;
    out_op.scan = stage_scan_q[3];
    out_op.tracked = tracked;
    if (last_desc.tuple.ipv6) begin
      out_op.key.addresses = {folded_q[6], folded_q[5], folded_q[4], folded_q[3]};
    end else begin
      out_op.key.addresses = {64'd0, last_desc.tuple.dst_ip[31:0], last_desc.tuple.src_ip[31:0]};
    end
    out_op.key.src_port = last_desc.tuple.src_port;
    out_op.key.dst_port = last_desc.tuple.dst_port;
    out_op.key.ipv6 = last_desc.tuple.ipv6;
    out_op.key.udp = last_desc.pkt_class == CLASS_UDP;
    out_op.left_row = folded_q[0][31-:FLOW_ROW_W];
    out_op.right_row = folded_q[1][31-:FLOW_ROW_W];
    out_op.fingerprint = folded_q[2][31-:FLOW_FINGERPRINT_W];
  end

endmodule
