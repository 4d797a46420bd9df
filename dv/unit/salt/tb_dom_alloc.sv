module tb_dom_alloc;
  import cht_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 20000;

  logic                                   clk;
  logic                                   rst_n;
  logic                                   fill_valid;
  owner_t                                 domain;
  bank_t                                  bank_draw;
  tag_entry_t [      R-1:0][    WAYS-1:0] tags;
  tag_meta_t  [      R-1:0][    WAYS-1:0] meta;
  state_row_t [      R-1:0]               states;
  way_mask_t  [DOMAINS-1:0]               way_mask;
  logic       [DOMAINS-1:0][OCC_BITS-1:0] occ_cap;
  logic                                   alloc;
  bank_t                                  bank;
  way_t                                   way;
  logic                                   victim_valid;
  logic                                   victim_dirty;
  logic                                   inc_valid;
  owner_t                                 inc_owner;
  way_mask_t  [DOMAINS-1:0]               leave;
  logic       [DOMAINS-1:0][  WAY_BITS:0] dec_count;
  logic       [DOMAINS-1:0][OCC_BITS-1:0] occupancy;

  cht_dom_alloc u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_fill_valid  (fill_valid),
      .i_domain      (domain),
      .i_bank_draw   (bank_draw),
      .i_meta        (meta),
      .i_states      (states),
      .i_way_mask    (way_mask),
      .i_occ_cap     (occ_cap),
      .o_alloc       (alloc),
      .o_bank        (bank),
      .o_way         (way),
      .o_victim_valid(victim_valid),
      .o_victim_dirty(victim_dirty),
      .i_inc_valid   (inc_valid),
      .i_inc_owner   (inc_owner),
      .i_dec_count   (dec_count),
      .o_occupancy   (occupancy)
  );

  always_comb begin
    for (int b = 0; b < R; b++) begin
      for (int w = 0; w < WAYS; w++) meta[b][w] = '{epoch: tags[b][w].epoch, owner: tags[b][w].owner};
    end
  end

  int unsigned model_occ[DOMAINS];
  int unsigned cap_seen[DOMAINS];
  int unsigned model_shown[DOMAINS];
  int unsigned errors;
  int unsigned checks;
  int unsigned seen[7];

  // reference victim walk: descend the heap, take the half the node points at unless it has no candidate
  function automatic int ref_plru(input logic [WAYS-2:0] plru, input logic [WAYS-1:0] cand);
    int lo;
    int hi;
    int node;
    lo   = 0;
    hi   = WAYS;
    node = 0;
    while (hi - lo > 1) begin
      int mid;
      bit left_any;
      bit right_any;
      bit right;
      mid       = (lo + hi) / 2;
      left_any  = 0;
      right_any = 0;
      for (int w = lo; w < mid; w++) left_any |= cand[w];
      for (int w = mid; w < hi; w++) right_any |= cand[w];
      right = plru[node] ? right_any : !left_any;
      node  = 2 * node + (right ? 2 : 1);
      if (right) lo = mid;
      else hi = mid;
    end
    return lo;
  endfunction

  typedef struct {
    bit alloc;
    int bank;
    int way;
    int kind;
  } expect_t;

  // the cap check counts the changes presented in this cycle as well
  function automatic int occupancy_seen(input int d);
    return int'(model_occ[d]) + ((inc_valid && int'(inc_owner) == d) ? 1 : 0) - $countones(leave[d]);
  endfunction

  // rules of the allocator, kind: 0 free way, 1 plru, 2 own in drawn bank, 3 own rotated, 4 empty mask, 5 no own line
  function automatic expect_t ref_alloc();
    expect_t e;
    logic [WAYS-1:0] mask;
    int d;
    d       = int'(domain);
    mask    = way_mask[d];
    e.alloc = 0;
    e.bank  = 0;
    e.way   = 0;
    e.kind  = 6;
    if (!fill_valid) return e;
    if (mask == 0) begin
      e.kind = 4;
      return e;
    end
    if (occupancy_seen(d) < int'(cap_seen[d])) begin
      logic [WAYS-1:0] free;
      e.alloc = 1;
      e.bank  = int'(bank_draw);
      free    = mask & ~states[e.bank].valid;
      if (free != 0) begin
        e.kind = 0;
        for (int w = WAYS - 1; w >= 0; w--) if (free[w]) e.way = w;
      end else begin
        e.kind = 1;
        e.way  = ref_plru(states[e.bank].plru, mask);
      end
      return e;
    end
    e.kind = 5;
    for (int k = 0; k < R; k++) begin
      int b;
      logic [WAYS-1:0] own;
      b = (int'(bank_draw) + k) % R;
      for (int w = 0; w < WAYS; w++) begin
        own[w] = mask[w] && states[b].valid[w] && int'(tags[b][w].owner) == d;
      end
      if (own != 0) begin
        e.alloc = 1;
        e.bank  = b;
        e.way   = ref_plru(states[b].plru, own);
        e.kind  = (k == 0) ? 2 : 3;
        return e;
      end
    end
    return e;
  endfunction

  task automatic check(input string what);
    expect_t e;
    #1;
    e = ref_alloc();
    checks++;
    seen[e.kind]++;
    if (alloc !== e.alloc) begin
      $display("ERROR %s: alloc %0b expected %0b (kind %0d)", what, alloc, e.alloc, e.kind);
      errors++;
    end else if (e.alloc) begin
      logic exp_valid;
      logic exp_dirty;
      exp_valid = states[e.bank].valid[e.way];
      exp_dirty = exp_valid && states[e.bank].dirty[e.way];
      if (int'(bank) != e.bank || int'(way) != e.way || victim_valid !== exp_valid ||
          victim_dirty !== exp_dirty) begin
        $display(
            "ERROR %s: bank %0d way %0d victim %0b/%0b, expected bank %0d way %0d victim %0b/%0b (kind %0d)",
            what, bank, way, victim_valid, victim_dirty, e.bank, e.way, exp_valid, exp_dirty,
            e.kind);
        errors++;
      end
    end
    for (int d = 0; d < DOMAINS; d++) begin
      if (int'(occupancy[d]) != model_shown[d]) begin
        $display("ERROR %s: occupancy[%0d] %0d expected %0d", what, d, occupancy[d],
                 model_shown[d]);
        errors++;
      end
    end
  endtask

  // inputs change and outputs are checked at the falling edge, the model counts at the rising edge
  // the cap sees every change presented so far, the occupancy output one cycle less
  // a cap applies from the rising edge after it is set
  always @(posedge clk) begin
    for (int d = 0; d < DOMAINS; d++) cap_seen[d] = int'(occ_cap[d]);
    if (rst_n) begin
      model_shown = model_occ;
      if (inc_valid) model_occ[int'(inc_owner)]++;
      for (int d = 0; d < DOMAINS; d++) model_occ[d] -= $countones(leave[d]);
    end
  end

  always_comb begin
    for (int d = 0; d < DOMAINS; d++) dec_count[d] = (WAY_BITS + 1)'($countones(leave[d]));
  end

  // leaving ways, each way with at most one owner
  task automatic random_leave(input int counts[DOMAINS]);
    int order[WAYS];
    int next;
    for (int w = 0; w < WAYS; w++) order[w] = w;
    order.shuffle();
    leave = '0;
    next  = 0;
    for (int d = 0; d < DOMAINS; d++) begin
      for (int k = 0; k < counts[d] && next < WAYS; k++) begin
        leave[d][order[next]] = 1'b1;
        next++;
      end
    end
  endtask

  task automatic tick();
    @(negedge clk);
  endtask

  task automatic clear_rows();
    for (int b = 0; b < R; b++) begin
      states[b] = '0;
      for (int w = 0; w < WAYS; w++) tags[b][w] = '0;
    end
  endtask

  task automatic randomize_rows(input int own_percent, input int valid_percent);
    for (int b = 0; b < R; b++) begin
      for (int w = 0; w < WAYS; w++) begin
        tags[b][w].tag = tag_t'({$urandom, $urandom});
        tags[b][w].epoch = 1'($urandom);
        tags[b][w].owner = ($urandom_range(99) < own_percent) ? domain :
            owner_t'($urandom_range(DOMAINS - 1));
        states[b].valid[w] = $urandom_range(99) < valid_percent;
        states[b].dirty[w] = 1'($urandom);
      end
      states[b].plru = (PLRU_BITS)'({$urandom, $urandom});
    end
  endtask

  // directed rows
  task automatic directed();
    int d;
    d          = 3 % DOMAINS;
    domain     = owner_t'(d);
    fill_valid = 1'b1;
    clear_rows();

    // empty rows: lowest eligible way of the drawn bank
    way_mask[d] = '0;
    way_mask[d][WAYS-1] = 1'b1;
    way_mask[d][2] = 1'b1;
    bank_draw = bank_t'(R - 1);
    check("free way");

    tick();
    // full rows below the cap: plru among eligible ways
    for (int b = 0; b < R; b++) begin
      states[b].valid = '1;
      states[b].plru  = '1;
    end
    check("plru below cap");

    tick();
    // empty mask
    way_mask[d] = '0;
    check("empty mask");

    occ_cap[d] = OCC_BITS'(model_occ[d]);
    tick();
    // at the cap with the own line in the bank after the draw
    way_mask[d] = '1;
    for (int b = 0; b < R; b++)
      for (int w = 0; w < WAYS; w++) tags[b][w].owner = owner_t'((d + 1) % DOMAINS);
    tags[(int'(bank_draw)+1)%R][5].owner   = owner_t'(d);
    states[(int'(bank_draw)+1)%R].dirty[5] = 1'b1;
    check("own line rotated");

    tick();
    // own line also in the drawn bank
    tags[int'(bank_draw)][WAYS-2].owner = owner_t'(d);
    tags[int'(bank_draw)][1].owner = owner_t'(d);
    check("own line in drawn bank");

    tick();
    // own lines present but not eligible
    way_mask[d] = '0;
    way_mask[d][0] = 1'b1;
    check("no own eligible line");

    tick();
    // own line invalid
    way_mask[d] = '1;
    for (int b = 0; b < R; b++) states[b].valid = '0;
    check("own lines invalid");

    occ_cap[d] = OCC_BITS'(model_occ[d] + 2);
    tick();
    // counters around the cap
    inc_valid  = 1'b1;
    inc_owner  = owner_t'(d);
    check("two below cap");
    tick();
    check("one below cap, one install pending");
    tick();
    inc_valid = 1'b0;
    check("at cap after two installs");
    leave[d][WAYS/2] = 1'b1;
    tick();
    leave[d] = '0;
    check("below cap after eviction");
    tick();
    check("below cap, counted");

    // far over the cap, beyond the range of the pending change
    inc_valid = 1'b1;
    inc_owner = owner_t'(d);
    for (int n = 0; n < 4 * WAYS - 1; n++) tick();
    occ_cap[d] = '0;
    tick();
    inc_valid = 1'b0;
    check("far over cap, install pending");
    tick();
    leave[d] = '1;
    check("far over cap");
    occ_cap[d] = OCC_BITS'(model_occ[d] + WAYS);
    tick();
    leave[d] = '0;
    check("far below cap");
    tick();
  endtask

  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n      = 1'b0;
    fill_valid = 1'b0;
    domain     = '0;
    bank_draw  = '0;
    inc_valid  = 1'b0;
    inc_owner  = '0;
    leave      = '0;
    way_mask   = '1;
    for (int d = 0; d < DOMAINS; d++) begin
      occ_cap[d] = OCC_BITS'(LINES);
      model_occ[d] = 0;
      model_shown[d] = 0;
    end
    clear_rows();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    check("after reset");

    directed();

    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      int d;
      int counts[DOMAINS];
      fill_valid = 1'b1;
      d          = $urandom_range(DOMAINS - 1);
      domain     = owner_t'(d);
      bank_draw  = bank_t'($urandom_range(R - 1));
      randomize_rows($urandom_range(40), 50 + $urandom_range(50));
      for (int e = 0; e < DOMAINS; e++) begin
        int choice;
        choice = $urandom_range(9);
        way_mask[e] = (choice == 0) ? '0 : (choice < 4) ? '1 : way_mask_t'($urandom);
        occ_cap[e] = OCC_BITS'(model_occ[e] + $urandom_range(2));
        if ($urandom_range(2) == 0 && model_occ[e] > 0) occ_cap[e] = OCC_BITS'(model_occ[e] - 1);
        if ($urandom_range(15) == 0) occ_cap[e] = '0;
        // caps far below the count, around the largest pending eviction
        if ($urandom_range(7) == 0 && model_occ[e] > WAYS + 2)
          occ_cap[e] = OCC_BITS'(model_occ[e] - WAYS + 1 - $urandom_range(3));
      end
      inc_valid = 1'($urandom);
      inc_owner = owner_t'($urandom_range(DOMAINS - 1));
      for (int e = 0; e < DOMAINS; e++) begin
        int room;
        room = model_occ[e] + ((inc_valid && int'(inc_owner) == e) ? 1 : 0);
        counts[e] = $urandom_range((room < 2) ? room : 2);
        if ($urandom_range(15) == 0) counts[e] = $urandom_range((room < WAYS) ? room : WAYS);
        if ($urandom_range(3) != 0) counts[e] = 0;
      end
      random_leave(counts);
      check("random");
      tick();
    end

    for (int k = 0; k < 6; k++) begin
      $display("case %0d checked %0d times", k, seen[k]);
      if (seen[k] < 5 && !(k == 3 && R == 1)) begin
        $display("ERROR case %0d not exercised", k);
        errors++;
      end
    end
    if (errors == 0 && checks > RANDOM_CYCLES) $display("PASS tb_dom_alloc: %0d checks", checks);
    else $display("FAIL tb_dom_alloc: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
