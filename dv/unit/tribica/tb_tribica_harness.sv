// One TriBiCa lookup under test with its image loads and lookup checks
module tb_tribica_harness
  import mgd_pkg::*;
#(
    parameter int unsigned ADDR_W = 9,
    parameter int unsigned KEY_BITS = 32,
    parameter int unsigned ITEM_W = 300,
    parameter table_id_e TABLE_ID = TABLE_PAIR,
    parameter string PREFIX = "dv/unit/tribica/data/a9"
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int unsigned IMAGES = 3;
  localparam int unsigned LEVELS = tribica_levels(ADDR_W);
  localparam int unsigned LEVEL_WORDS = 1 << (ADDR_W - 4);
  localparam int unsigned LOW_WORDS = 1 << (ADDR_W - 2);
  localparam int unsigned ITEM_WORDS = (ITEM_W + TABLE_WORD_W - 1) / TABLE_WORD_W;
  localparam int unsigned ITEM_SECTION_WORDS = (1 << ADDR_W) * ITEM_WORDS;

  typedef struct {
    logic [KEY_BITS-1:0] key;
    logic hit;
    logic [ADDR_W-1:0] addr;
    logic [ITEM_W-1:0] item;
  } probe_t;

  typedef struct {
    logic   epoch;
    probe_t probe;
  } expect_t;

  // nonzero words by {section, word}
  logic [TABLE_WORD_W-1:0] image_words[IMAGES][logic [23:0]];
  probe_t image_probes[IMAGES][$];
  logic [SEED_W-1:0] image_seeds[IMAGES][MAX_LEVELS];
  expect_t expected[$];

  logic lookup_valid;
  logic lookup_epoch;
  logic [KEY_BITS-1:0] lookup_key;
  logic result_valid;
  logic result_hit;
  logic [ADDR_W-1:0] result_addr;
  logic [ITEM_W-1:0] result_item;
  table_write_t table_write;
  logic [SEED_W-1:0] seeds[EPOCHS][MAX_LEVELS];

  expect_t lookup_expect;
  logic local_reset;
  logic dut_rst_n;
  int resets;
  int lookups_issued;
  int results_checked;
  int hits_checked;

  mgd_tribica_lookup #(
      .ADDR_W  (ADDR_W),
      .KEY_BITS(KEY_BITS),
      .ITEM_W  (ITEM_W),
      .TABLE_ID(TABLE_ID)
  ) u_dut (
      .clk         (clk),
      .rst_n       (dut_rst_n),
      .lookup_valid(lookup_valid),
      .lookup_epoch(lookup_epoch),
      .lookup_key  (lookup_key),
      .result_valid(result_valid),
      .result_hit  (result_hit),
      .result_addr (result_addr),
      .result_item (result_item),
      .table_write (table_write),
      .seeds       (seeds)
  );

  // Input files
  task automatic read_files();
    int fd;
    string line;
    string name;
    for (int i = 0; i < IMAGES; i++) begin
      name = $sformatf("%s_image%0d.writes", PREFIX, i);
      fd   = $fopen(name, "r");
      if (fd == 0) $fatal(1, "cannot open %s", name);
      while ($fgets(
          line, fd
      ) > 0) begin
        logic [3:0] section;
        logic [TABLE_WORD_ADDR_W-1:0] word;
        logic [TABLE_WORD_W-1:0] data;
        if (line.len() == 0 || line[0] == "#") continue;
        if ($sscanf(line, "%h %h %h", section, word, data) != 3)
          $fatal(1, "bad line in %s: %s", name, line);
        image_words[i][{section, word}] = data;
      end
      $fclose(fd);

      name = $sformatf("%s_image%0d.lookups", PREFIX, i);
      fd   = $fopen(name, "r");
      if (fd == 0) $fatal(1, "cannot open %s", name);
      while ($fgets(
          line, fd
      ) > 0) begin
        probe_t p;
        if (line.len() == 0 || line[0] == "#") continue;
        if ($sscanf(line, "%h %h %h %h", p.key, p.hit, p.addr, p.item) != 4)
          $fatal(1, "bad line in %s: %s", name, line);
        image_probes[i].push_back(p);
      end
      $fclose(fd);

      name = $sformatf("%s_image%0d.seeds", PREFIX, i);
      fd   = $fopen(name, "r");
      if (fd == 0) $fatal(1, "cannot open %s", name);
      for (int l = 0; l < MAX_LEVELS; l++) image_seeds[i][l] = '0;
      begin
        int l = 0;
        while ($fgets(
            line, fd
        ) > 0) begin
          if (line.len() == 0 || line[0] == "#") continue;
          if ($sscanf(line, "%h", image_seeds[i][l]) != 1) $fatal(1, "bad seed in %s", name);
          l++;
        end
        if (l != LEVELS + 1) $fatal(1, "%s holds %0d seeds, expected %0d", name, l, LEVELS + 1);
      end
      $fclose(fd);
      if (image_words[i].num() == 0 || image_probes[i].size() == 0)
        $fatal(1, "empty input for image %0d", i);
    end
  endtask

  // Load an image into one epoch, every word of every section in order, with
  // idle cycles and other detectors' words in between
  task automatic send_word(logic epoch, logic [3:0] section, int word,
                           logic [TABLE_WORD_W-1:0] data);
    while ($urandom_range(
        7
    ) == 0) begin
      @(posedge clk);
      table_write <= '0;
    end
    if ($urandom_range(5) == 0) begin
      table_write_t other;
      other.valid = 1'b1;
      other.epoch = epoch;
      other.table_id = (TABLE_ID == TABLE_CHUNK) ? TABLE_SUFFIX2 : TABLE_CHUNK;
      other.section = ($urandom_range(1) == 1) ? TABLE_SECTION_ITEMS : 4'(LEVELS - 1);
      other.word = '0;
      other.data = {4{$urandom()}};
      @(posedge clk);
      table_write <= other;
    end
    @(posedge clk);
    table_write.valid <= 1'b1;
    table_write.epoch <= epoch;
    table_write.table_id <= TABLE_ID;
    table_write.section <= section;
    table_write.word <= TABLE_WORD_ADDR_W'(word);
    table_write.data <= data;
  endtask

  function automatic logic [TABLE_WORD_W-1:0] word_data(int image, logic [3:0] section, int word);
    logic [23:0] index = {section, TABLE_WORD_ADDR_W'(word)};
    return image_words[image].exists(index) ? image_words[image][index] : '0;
  endfunction

  task automatic load_image(int image, logic epoch);
    for (int l = 0; l < MAX_LEVELS; l++) seeds[epoch][l] = image_seeds[image][l];
    for (int l = 0; l < LEVELS; l++) begin
      for (int w = 0; w < LEVEL_WORDS; w++) send_word(epoch, 4'(l), w, word_data(image, 4'(l), w));
    end
    for (int w = 0; w < LOW_WORDS; w++) begin
      send_word(epoch, TABLE_SECTION_LOW, w, word_data(image, TABLE_SECTION_LOW, w));
    end
    for (int w = 0; w < ITEM_SECTION_WORDS; w++) begin
      send_word(epoch, TABLE_SECTION_ITEMS, w, word_data(image, TABLE_SECTION_ITEMS, w));
    end
    @(posedge clk);
    table_write <= '0;
    // loader and RAM write pipeline
    repeat (4) @(posedge clk);
  endtask

  // Lookups, each from one of two images with its epoch, back to back
  task automatic run_lookups(int image_a, logic epoch_a, int image_b, logic epoch_b, int count,
                             bit gaps);
    for (int n = 0; n < count; n++) begin
      bit pick_b;
      int image;
      logic epoch;
      probe_t p;
      pick_b = (image_b >= 0) && ($urandom_range(1) == 1);
      image = pick_b ? image_b : image_a;
      epoch = pick_b ? epoch_b : epoch_a;
      p = image_probes[image][$urandom_range(image_probes[image].size()-1)];
      if (gaps && $urandom_range(9) == 0) begin
        @(posedge clk);
        lookup_valid <= 1'b0;
        lookup_key   <= KEY_BITS'($urandom());
      end
      @(posedge clk);
      lookup_valid <= 1'b1;
      lookup_epoch <= epoch;
      lookup_key <= p.key;
      lookup_expect <= '{epoch: epoch, probe: p};
    end
    @(posedge clk);
    lookup_valid <= 1'b0;
  endtask

  // Reset of this lookup alone, in the middle of its traffic
  assign dut_rst_n = rst_n && !local_reset;

  task automatic pulse_reset();
    @(posedge clk);
    local_reset <= 1'b1;
    repeat (3) @(posedge clk);
    local_reset <= 1'b0;
    resets++;
  endtask

  // Lookups taken and results checked, on the values the lookup samples
  always @(posedge clk) begin
    if (!dut_rst_n) begin
      expected.delete();
    end else if (lookup_valid) begin
      expected.push_back(lookup_expect);
      lookups_issued++;
    end
    if (dut_rst_n && result_valid) begin
      if (expected.size() == 0) begin
        $error("%s: result with no lookup outstanding", PREFIX);
        errors++;
      end else begin
        expect_t e;
        e = expected.pop_front();
        results_checked++;
        if (result_hit !== e.probe.hit) begin
          $error("%s: key %h epoch %0d hit %0d, expected %0d", PREFIX, e.probe.key, e.epoch,
                 result_hit, e.probe.hit);
          errors++;
        end else if (e.probe.hit) begin
          hits_checked++;
          if (result_addr !== e.probe.addr || result_item !== e.probe.item) begin
            $error("%s: key %h epoch %0d address %h item %h, expected %h %h", PREFIX, e.probe.key,
                   e.epoch, result_addr, result_item, e.probe.addr, e.probe.item);
            errors++;
          end
        end
      end
    end
  end

  initial begin
    done = 1'b0;
    errors = 0;
    lookups_issued = 0;
    resets = 0;
    local_reset = 1'b0;
    results_checked = 0;
    hits_checked = 0;
    lookup_valid = 1'b0;
    lookup_epoch = 1'b0;
    lookup_key = '0;
    table_write = '0;
    for (int e = 0; e < EPOCHS; e++) for (int l = 0; l < MAX_LEVELS; l++) seeds[e][l] = '0;
    read_files();
    wait (rst_n);
    repeat (3) @(posedge clk);

    // image 0 into epoch 0
    load_image(0, 1'b0);

    // image 1 into epoch 1 while epoch 0 is looked up
    fork
      load_image(1, 1'b1);
      run_lookups(0, 1'b0, -1, 1'b0, 3000, 1'b0);
    join

    // both epochs interleaved, with a reset in the middle; the tables stay
    fork
      run_lookups(0, 1'b0, 1, 1'b1, 3000, 1'b1);
      begin
        repeat (1000) @(posedge clk);
        pulse_reset();
      end
    join

    // image 2 replaces image 0 once no epoch 0 lookup is in flight
    repeat (LEVELS + 10) @(posedge clk);
    fork
      load_image(2, 1'b0);
      run_lookups(1, 1'b1, -1, 1'b0, 3000, 1'b1);
    join
    run_lookups(2, 1'b0, 1, 1'b1, 3000, 1'b0);

    repeat (LEVELS + 12) @(posedge clk);
    if (expected.size() != 0) begin
      $error("%s: %0d lookups got no result", PREFIX, expected.size());
      errors++;
    end
    if (resets != 1) begin
      $error("%s: reset not applied", PREFIX);
      errors++;
    end
    $display("%s: %0d lookups, %0d results checked, %0d hits checked, %0d errors", PREFIX,
             lookups_issued, results_checked, hits_checked, errors);
    done = 1'b1;
  end

endmodule
