module tb_salt_mgr;
  import cht_pkg::*;

  localparam int unsigned HASH_VECTORS = 4000;
  localparam int unsigned TIMEOUT = 400000;

  logic                          clk;
  logic                          rst_n;
  logic                          trng_valid;
  logic                          trng_ready;
  logic   [TRNG_BITS-1:0]        trng_data;
  salt_t  [          1:0][R-1:0] salt;
  logic                          salts_valid;
  logic                          epoch;
  logic                          walking;
  logic   [         31:0]        lfsr_seed;
  logic                          lfsr_load;
  logic                          rekey_start;
  logic                          rekey_busy;
  logic                          rekey_done;
  logic                          hold;
  logic                          tag_idle;
  logic                          restore_idle;
  logic                          walk_valid;
  bank_t                         walk_bank;
  index_t                        walk_set;
  logic                          walk_issue;
  dec_t                          dec5;

  cht_salt_mgr u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_trng_valid  (trng_valid),
      .o_trng_ready  (trng_ready),
      .i_trng_data   (trng_data),
      .o_salt        (salt),
      .o_salts_valid (salts_valid),
      .o_epoch       (epoch),
      .o_walking     (walking),
      .o_lfsr_seed   (lfsr_seed),
      .o_lfsr_load   (lfsr_load),
      .i_rekey_start (rekey_start),
      .o_rekey_busy  (rekey_busy),
      .o_rekey_done  (rekey_done),
      .o_hold        (hold),
      .i_tag_idle    (tag_idle),
      .i_restore_idle(restore_idle),
      .o_walk_valid  (walk_valid),
      .o_walk_bank   (walk_bank),
      .o_walk_set    (walk_set),
      .i_walk_issue  (walk_issue),
      .i_dec        (dec5)
  );

  tag_t       hash_tag;
  keystream_t hash_ks;
  index_t     hash_out;

  cht_hash u_hash (
      .i_tag (hash_tag),
      .i_ks  (hash_ks),
      .o_hash(hash_out)
  );

  int unsigned errors;

  task automatic fail(input string what);
    $display("ERROR %0t: %s", $time, what);
    errors++;
  endtask

  // reference lfsr, one bit a step, taps taken from x^64 + x^63 + x^61 + x^60 + 1
  function automatic logic [63:0] ref_step(input logic [63:0] s);
    return {s[62:0], s[63] ^ s[62] ^ s[60] ^ s[59]};
  endfunction

  // hash as the xor of the matrix columns selected by the tag bits
  function automatic index_t ref_hash(input tag_t tag, input logic [63:0] salt_left);
    logic [63:0] s;
    index_t h;
    s = salt_left;
    h = '0;
    for (int j = 0; j < TAG_BITS; j++) begin
      if (tag[j]) h ^= s[INDEX_BITS-1:0];
      s = ref_step(s);
    end
    return h;
  endfunction

  function automatic keystream_t ref_ks(input logic [63:0] salt_left);
    logic [63:0] s;
    keystream_t ks;
    s = salt_left;
    for (int m = 0; m < INDEX_BITS; m++) ks[INDEX_BITS-1-m] = salt_left[m];
    for (int k = 1; k < TAG_BITS; k++) begin
      s = ref_step(s);
      ks[INDEX_BITS-1+k] = s[0];
    end
    return ks;
  endfunction

  function automatic tag_t random_tag();
    return tag_t'({$urandom, $urandom});
  endfunction

  // trng source
  logic        [TRNG_BITS-1:0] words [$];
  int unsigned                 taken;

  always @(posedge clk) begin
    if (trng_valid && trng_ready) begin
      void'(words.pop_front());
      taken++;
    end
  end

  initial begin
    trng_valid = 1'b0;
    trng_data  = '0;
    forever begin
      @(negedge clk);
      if (!trng_valid && words.size() > 0 && $urandom_range(3) != 0) begin
        trng_valid = 1'b1;
      end else if (trng_valid && words.size() == 0) begin
        trng_valid = 1'b0;
      end
      if (words.size() > 0) trng_data = words[0];
    end
  end

  // salts as drawn, with discarded zero words interleaved
  logic        [63:0] exp_left  [R];
  index_t             exp_right [R];
  logic        [31:0] exp_seed;
  int unsigned        exp_words;

  task automatic queue_salts();
    exp_words = 0;
    for (int i = 0; i < R; i++) begin
      logic [31:0] right;
      while ($urandom_range(
          3
      ) == 0) begin
        words.push_back('0);
        words.push_back('0);
        exp_words += 2;
      end
      exp_left[i] = {$urandom, $urandom};
      if ($urandom_range(4) == 0) exp_left[i][31:0] = '0;
      else if ($urandom_range(4) == 0) exp_left[i][63:32] = '0;
      right = $urandom;
      exp_right[i] = right[INDEX_BITS-1:0];
      words.push_back(exp_left[i][31:0]);
      words.push_back(exp_left[i][63:32]);
      words.push_back(right);
      exp_words += 3;
    end
    while ($urandom_range(
        2
    ) == 0) begin
      words.push_back('0);
      exp_words++;
    end
    exp_seed = $urandom;
    if (exp_seed == 0) exp_seed = 1;
    words.push_back(exp_seed);
    exp_words++;
  endtask

  task automatic check_slot(input int slot, input string what);
    salt_t [R-1:0] snapshot;
    snapshot = salt[slot];
    for (int i = 0; i < R; i++) begin
      if (snapshot[i].salt_right !== exp_right[i])
        fail($sformatf("%s: salt_right[%0d][%0d]", what, slot, i));
      if (snapshot[i].ks !== ref_ks(exp_left[i]))
        fail($sformatf("%s: key stream[%0d][%0d]", what, slot, i));
      for (int n = 0; n < 50; n++) begin
        hash_tag = random_tag();
        hash_ks  = snapshot[i].ks;
        #1;
        if (hash_out !== ref_hash(hash_tag, exp_left[i])) begin
          fail($sformatf("%s: hash with bank %0d salts", what, i));
          break;
        end
      end
    end
  endtask

  // tag pipeline: idle signals, walk issue and walk decisions
  int unsigned walk_ops;
  int unsigned walk_repeats;
  int          exp_bank;
  int          exp_set;
  bit          walk_finished;
  int          restore_pending;

  initial begin
    walk_issue      = 1'b0;
    dec5            = '0;
    restore_pending = 0;
    tag_idle        = 1'b0;
    restore_idle    = 1'b0;
    forever begin
      @(negedge clk);
      tag_idle     = $urandom_range(4) == 0;
      restore_idle = $urandom_range(3) == 0 && restore_pending == 0;
      if (restore_pending > 0) restore_pending--;
      dec5       = '0;
      walk_issue = 1'b0;
      if ($urandom_range(1) == 0) begin
        dec5.valid = 1'b1;
        dec5.kind  = DEC_HIT;
        dec5.op    = OP_NEW;
        dec5.bank  = bank_t'($urandom_range(R - 1));
        dec5.set   = index_t'($urandom);
      end
      if (walk_valid && $urandom_range(2) == 0) begin
        bank_t  bank;
        index_t set;
        bank = walk_bank;
        set  = walk_set;
        if (walk_finished || int'(bank) != exp_bank || int'(set) != exp_set) begin
          fail($sformatf(
               "walk offered bank %0d set %0d, expected bank %0d set %0d",
               bank,
               set,
               exp_bank,
               exp_set
               ));
        end
        walk_issue = 1'b1;
        @(negedge clk);
        walk_issue = 1'b0;
        dec5       = '0;
        repeat ($urandom_range(
            5, 2
        )) begin
          if (walk_valid) fail("walk offered with one in flight");
          @(negedge clk);
        end
        dec5            = '0;
        dec5.valid      = 1'b1;
        dec5.kind       = DEC_WALK;
        dec5.op         = OP_WALK;
        dec5.bank       = bank;
        dec5.set        = set;
        dec5.walk_clean = $urandom_range(3) != 0;
        walk_ops++;
        if (dec5.walk_clean) begin
          exp_set++;
          if (exp_set == SETS) begin
            exp_set = 0;
            exp_bank++;
            if (exp_bank == R) begin
              // the last writeback still restoring its address
              walk_finished   = 1;
              restore_pending = 20;
            end
          end
        end else begin
          walk_repeats++;
        end
      end
    end
  end

  // monitors
  int unsigned        loads;
  int unsigned        dones;
  logic        [31:0] loaded_seed;
  logic               hold_q;
  logic               tag_idle_q;
  logic               restore_idle_q;
  logic               walking_q;
  logic               epoch_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (trng_ready) fail("trng ready in reset");
    end else begin
      if (lfsr_load) begin
        loads++;
        loaded_seed = lfsr_seed;
      end
      if (rekey_done) dones++;
      if (hold && trng_ready) fail("hold while drawing salts");
      if (epoch !== epoch_q && !(hold_q && tag_idle_q))
        fail("epoch flipped without an idle pipeline under hold");
      if (walking_q && !walking && !(hold_q && tag_idle_q && restore_idle_q))
        fail("walk ended while not idle");
    end
    restore_idle_q <= restore_idle;
    walking_q      <= walking;
    hold_q         <= hold;
    tag_idle_q     <= tag_idle;
    epoch_q        <= epoch;
  end

  task automatic wait_for(input string what, ref logic flag);
    int unsigned n;
    n = 0;
    while (flag !== 1'b1) begin
      @(negedge clk);
      n++;
      if (n > TIMEOUT) begin
        fail($sformatf("timeout waiting for %s", what));
        $finish;
      end
    end
  endtask

  // one re-key, the trng stalled for a while after the start
  task automatic rekey(input int number);
    logic        [63:0] old_left     [R];
    index_t             old_right    [R];
    int                 old_epoch;
    int unsigned        loads_before;
    for (int i = 0; i < R; i++) begin
      old_left[i]  = exp_left[i];
      old_right[i] = exp_right[i];
    end
    old_epoch     = int'(epoch);
    loads_before  = loads;
    exp_bank      = 0;
    exp_set       = 0;
    walk_finished = 0;
    walk_ops      = 0;
    walk_repeats  = 0;

    @(negedge clk);
    rekey_start = 1'b1;
    @(negedge clk);
    rekey_start = 1'b0;
    if (!rekey_busy) fail("busy after the start");
    repeat (60) begin
      @(negedge clk);
      if (hold || int'(epoch) != old_epoch || !trng_ready) fail("re-key went on without salts");
    end
    taken = 0;
    queue_salts();

    while (int'(epoch) == old_epoch) begin
      @(negedge clk);
      if (!rekey_busy) fail("busy dropped before the flip");
    end
    if (taken != exp_words || trng_ready)
      fail($sformatf("took %0d words, expected %0d", taken, exp_words));
    check_slot(int'(epoch), $sformatf("re-key %0d new slot", number));
    for (int i = 0; i < R; i++) begin
      if (salt[old_epoch][i].ks !== ref_ks(
              old_left[i]
          ) || salt[old_epoch][i].salt_right !== old_right[i]) begin
        fail("previous salts changed at the flip");
      end
    end
    if (hold || !walking) fail("hold or walking wrong after the flip");
    @(negedge clk);
    if (loads != loads_before + 1 || loaded_seed !== exp_seed) fail("seed not loaded at the flip");

    wait_for("re-key done", rekey_done);
    if (!walk_finished) fail("done before the last set");
    if (walking || hold || rekey_busy) fail("walk state after done");
    for (int i = 0; i < R; i++) if (salt[old_epoch][i] !== '0) fail("previous salts not cleared");
    check_slot(int'(epoch), $sformatf("re-key %0d after the walk", number));
    if (walk_ops != R * SETS + walk_repeats)
      fail($sformatf("%0d walk ops for %0d repeats", walk_ops, walk_repeats));
    $display("re-key %0d: %0d walk ops, %0d repeated sets", number, walk_ops, walk_repeats);
  endtask

  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n       = 1'b0;
    rekey_start = 1'b0;
    hash_tag    = '0;
    hash_ks     = '0;

    // hasher against the column definition
    for (int n = 0; n < HASH_VECTORS; n++) begin
      logic [63:0] left;
      left     = {$urandom, $urandom};
      hash_tag = (n < 64) ? tag_t'(1) << (n % TAG_BITS) : random_tag();
      hash_ks  = ref_ks(left);
      #1;
      if (hash_out !== ref_hash(hash_tag, left)) begin
        fail($sformatf(
             "hash of tag %h with salt %h: %h expected %h",
             hash_tag,
             left,
             hash_out,
             ref_hash(
                 hash_tag, left
             )
             ));
      end
    end

    // initial draw, some words waiting already in reset
    queue_salts();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    wait_for("salts valid", salts_valid);
    if (taken != exp_words || trng_ready)
      fail($sformatf("took %0d words, expected %0d", taken, exp_words));
    if (loads != 1 || loaded_seed !== exp_seed) fail("seed not loaded once before salts valid");
    if (epoch || walking || hold || rekey_busy) fail("state after initialization");
    check_slot(0, "initial");
    for (int i = 0; i < R; i++)
    if (salt[1][i] !== '0) fail("slot 1 not empty after initialization");

    rekey(1);
    repeat (20) @(negedge clk);
    rekey(2);
    if (epoch !== 1'b0) fail("epoch after two re-keys");
    if (dones != 2) fail("done pulses");

    if (errors == 0) $display("PASS tb_salt_mgr");
    else $display("FAIL tb_salt_mgr: %0d errors", errors);
    $finish;
  end

endmodule
