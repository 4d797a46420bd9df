module tb_up_admit;
  import cht_pkg::*;

  localparam int unsigned PARTS = DOMAINS + 1;
  localparam int unsigned PART_BITS = $clog2(PARTS);
  localparam int unsigned ISSUES = 600;
  localparam int unsigned BLOCKED = 2;
  localparam int unsigned LIMITED = DOMAINS - 1;
  localparam int unsigned LIMITED_QUOTA = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic   [  DOMAINS-1:0][ QUOTA_BITS-1:0] quota;
  logic   [  DOMAINS-1:0][WEIGHT_BITS-1:0] weight;
  logic   [  DOMAINS-1:0][ QUOTA_BITS-1:0] in_use;
  logic                                    valid;
  logic   [PART_BITS-1:0]                  part;
  logic                                    is_write;
  logic                                    issue = 0;
  dec_t                                    dec5 = '0;
  logic                                    release_valid = 0;
  owner_t                                  release_domain = '0;

  cht_up_admit u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_rd_head       ('1),
      .i_wr_head       ('1),
      .i_r_free        (($clog2(RQ_LINES + 1))'(1)),
      .i_b_free        (($clog2(BQ_DEPTH + 1))'(1)),
      .i_quota         (quota),
      .i_weight        (weight),
      .o_in_use        (in_use),
      .o_valid         (valid),
      .o_part          (part),
      .o_is_write      (is_write),
      .o_grant         (),
      .o_pick_write    (),
      .i_issue         (issue),
      .i_dec          (dec5),
      .i_release_valid (release_valid),
      .i_release_error (1'b0),
      .i_release_domain(release_domain)
  );

  // second arbiter: domain 0 reads with weight 3, domain 1 writes with weight 1, R space comes and goes
  localparam int unsigned SHARED_GRANTS = 2000;
  localparam int unsigned READER = 0;
  localparam int unsigned WRITER = 1;

  logic   [  DOMAINS-1:0][ QUOTA_BITS-1:0] quota2;
  logic   [  DOMAINS-1:0][WEIGHT_BITS-1:0] weight2;
  logic   [  DOMAINS-1:0][ QUOTA_BITS-1:0] in_use2;
  logic                                    valid2;
  logic   [PART_BITS-1:0]                  part2;
  logic                                    is_write2;
  logic                                    issue2 = 0;
  logic                                    release2 = 0;
  owner_t                                  release2_domain = '0;
  logic   [    PARTS-1:0]                  rd_head2;
  logic   [    PARTS-1:0]                  wr_head2;
  logic   [$clog2(RQ_LINES+1)-1:0]         r_free2 = '0;

  assign rd_head2 = PARTS'(1) << READER;
  assign wr_head2 = PARTS'(1) << WRITER;

  cht_up_admit u_shared (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_rd_head       (rd_head2),
      .i_wr_head       (wr_head2),
      .i_r_free        (r_free2),
      .i_b_free        (($clog2(BQ_DEPTH + 1))'(1)),
      .i_quota         (quota2),
      .i_weight        (weight2),
      .o_in_use        (in_use2),
      .o_valid         (valid2),
      .o_part          (part2),
      .o_is_write      (is_write2),
      .o_grant         (),
      .o_pick_write    (),
      .i_issue         (issue2),
      .i_dec           ('0),
      .i_release_valid (release2),
      .i_release_error (1'b0),
      .i_release_domain(release2_domain)
  );

  int expected[$];
  int errors = 0;
  int shared_grants = 0;
  int reader_run = 0;
  int reader_grants = 0;
  int writer_turns = 0;
  int writer_borrowed = 0;
  int writer_debt = 0;
  bit shared_done = 0;
  int granted2 = -1;
  int last_dir[PARTS];

  function automatic int weight_of(int p);
    if (p == DOMAINS) return 1;
    return (weight[p] == 0) ? 1 : int'(weight[p]);
  endfunction

  // grant order from the rules: each participant in index order for its weight, a blocked domain never, the limited
  // domain only until its quota is used in the first round
  initial begin
    for (int d = 0; d < DOMAINS; d++) begin
      quota[d]  = QUOTA_BITS'(MSHRS / DOMAINS);
      weight[d] = WEIGHT_BITS'((d * 3) % 5);
    end
    for (int d = 0; d < DOMAINS; d++) begin
      quota2[d]  = '0;
      weight2[d] = '0;
    end
    quota2[READER]  = QUOTA_BITS'(MSHRS / 2);
    quota2[WRITER]  = QUOTA_BITS'(MSHRS / 2);
    weight2[READER] = WEIGHT_BITS'(3);
    weight2[WRITER] = WEIGHT_BITS'(1);
    quota[BLOCKED]  = '0;
    quota[LIMITED]  = QUOTA_BITS'(LIMITED_QUOTA);
    weight[LIMITED] = WEIGHT_BITS'(3);
    for (int round = 0; expected.size() < ISSUES; round++) begin
      for (int p = 0; p < PARTS; p++) begin
        int n;
        n = weight_of(p);
        if (p == BLOCKED) n = 0;
        if (p == LIMITED) n = (round == 0) ? LIMITED_QUOTA : 0;
        repeat (n) expected.push_back(p);
      end
    end
    for (int p = 0; p < PARTS; p++) last_dir[p] = -1;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  end

  // the tag arbiter takes every request; tokens come back the next cycle except the limited domain's
  int returning = -1;

  always @(negedge clk) begin
    issue <= rst_n && valid;
    dec5 <= '0;
    release_valid <= 1'b0;
    if (returning == DOMAINS) begin
      dec5.valid <= 1'b1;
      dec5.op <= OP_NEW;
      dec5.kind <= DEC_ERR;
      dec5.req.is_error <= 1'b1;
    end else if (returning >= 0 && returning != LIMITED) begin
      release_valid  <= 1'b1;
      release_domain <= owner_t'(returning);
    end
    returning = -1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (!valid && expected.size() != 0) begin
        errors++;
        $display("ERROR: no request offered with ready heads");
      end
      if (issue) begin
        int want;
        want = expected.pop_front();
        if (int'(part) != want) begin
          errors++;
          if (errors < 10)
            $display("ERROR: grant %0d, expected %0d (%0d left)", part, want, expected.size());
        end
        if (last_dir[part] == int'(is_write)) begin
          errors++;
          $display("ERROR: participant %0d repeated direction", part);
        end
        last_dir[part] = int'(is_write);
        returning = int'(part);
        if (expected.size() == 0) begin
          if (int'(in_use[LIMITED]) != LIMITED_QUOTA) begin
            errors++;
            $display("ERROR: limited domain holds %0d", in_use[LIMITED]);
          end
          wait (shared_done);
          if (writer_borrowed == 0 || writer_turns == 0) begin
            errors++;
            $display("ERROR: R space never held the reader back while it had its turn");
          end
          $display("shared: reader %0d grants, writer %0d turns and %0d slots while R space was out",
                   reader_grants, writer_turns, writer_borrowed);
          if (errors == 0) $display("PASS %0d grants, %0d grants with R space coming and going", ISSUES,
                                    SHARED_GRANTS);
          else $display("FAIL %0d errors", errors);
          $finish;
        end
      end
    end
  end

  // R space is out for one or two cycles of every five; tokens come back the next cycle
  always @(negedge clk) begin
    issue2 <= rst_n && valid2;
    r_free2 <= ($urandom_range(0, 4) < 2) ? '0 : ($clog2(RQ_LINES + 1))'(1);
    release2 <= granted2 >= 0;
    release2_domain <= owner_t'(granted2);
    granted2 = -1;
  end

  // The reader keeps its turn through cycles without R space: the writer then gets the slot, and
  // gets a turn of its own only after three reader grants. Each borrowed slot counts in the
  // writer's next turn (up to the largest weight), so a writer that borrowed has that turn skipped
  // and the reader starts another.
  always @(posedge clk) begin
    if (rst_n && issue2) granted2 = int'(part2);
    if (rst_n && !shared_done) begin
      if (!valid2) begin
        errors++;
        $display("ERROR: shared arbiter idle with the writer ready");
      end
      if (issue2) begin
        if (int'(part2) == READER) begin
          if (r_free2 == '0) begin
            errors++;
            $display("ERROR: reader granted without R space");
          end
          reader_grants++;
          if (reader_run < 3) begin
            reader_run++;
          end else if (writer_debt > 0) begin
            writer_debt--;
            reader_run = 1;
          end else begin
            errors++;
            $display("ERROR: reader granted %0d times in one turn", reader_run + 1);
          end
        end else if (int'(part2) == WRITER) begin
          if (reader_run == 3 && writer_debt == 0) begin
            writer_turns++;
            reader_run = 0;
          end else if (r_free2 == '0) begin
            // a skipped writer turn pays one slot and the borrowed one adds it back
            if (reader_run == 3) reader_run = 0;
            else if (writer_debt < (1 << WEIGHT_BITS) - 1) writer_debt++;
            writer_borrowed++;
          end else begin
            errors++;
            if (errors < 10) $display("ERROR: writer took a turn after %0d reader grants", reader_run);
          end
        end else begin
          errors++;
          $display("ERROR: shared arbiter granted participant %0d", part2);
        end
        shared_grants++;
        if (shared_grants == SHARED_GRANTS) shared_done = 1;
      end
    end
  end

endmodule
