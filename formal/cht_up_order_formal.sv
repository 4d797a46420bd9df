module cht_up_order_formal
  import cht_pkg::*;
#(
    localparam int unsigned PARTS = DOMAINS + 1,
    localparam int unsigned PART_BITS = $clog2(PARTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // channel request
    input logic                    i_request,
    input axi_id_t                 i_request_id,
    input logic    [PART_BITS-1:0] i_request_part,

    // pushes
    input logic        i_pipe_done_valid,
    input order_slot_t i_pipe_done_slot,
    input logic        i_mshr_done_valid,
    input order_slot_t i_mshr_done_slot
);

  logic                          started_r = 1'b0;

  logic                          joined;
  order_slot_t                   joined_slot;
  logic        [            1:0] free_valid;
  order_slot_t [            1:0] free_slot;
  logic        [      PARTS-1:0] part_free;
  order_slot_t [      PARTS-1:0] part_slot;

  logic        [ORDER_SLOTS-1:0] freed_r;
  logic                          admit;
  logic                          admit_valid_r;
  logic                          admit_alloc_r;
  axi_id_t                       admit_id_r;
  order_slot_t                   admit_slot_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // every trace starts in reset
  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // Ids are compared only for equality, so eight ids are enough to fill a partition and still
  // bring a new id to it.
  m_request_id :
  assume property (@(posedge i_clk) i_request_id[ID_BITS-1:3] == '0);
  m_request_part :
  assume property (@(posedge i_clk) 32'(i_request_part) < PARTS);

  // Admission as the port does it, a cycle after the lookup, either joining the entry of the id
  // or taking the free entry that the partition offers.
  assign admit = i_request && (joined || part_free[i_request_part]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admit_valid_r <= 1'b0;
    end else begin
      admit_valid_r <= admit;
    end
  end

  always_ff @(posedge i_clk) begin
    admit_alloc_r <= !joined;
    admit_id_r    <= i_request_id;
    admit_slot_r  <= joined ? joined_slot : part_slot[i_request_part];
  end

  cht_up_order u_order (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_lookup_id      (i_request_id),
      .o_lookup_join    (joined),
      .o_lookup_slot    (joined_slot),
      .i_issue_valid    (admit),
      .i_issue_slot     (joined ? joined_slot : part_slot[i_request_part]),
      .i_admit_valid    (admit_valid_r),
      .i_admit_alloc    (admit_alloc_r),
      .i_admit_id       (admit_id_r),
      .i_admit_slot     (admit_slot_r),
      .i_pipe_done_valid(i_pipe_done_valid),
      .i_pipe_done_slot (i_pipe_done_slot),
      .i_mshr_done_valid(i_mshr_done_valid),
      .i_mshr_done_slot (i_mshr_done_slot),
      .o_free_valid     (free_valid),
      .o_free_slot      (free_slot),
      .o_part_free      (part_free),
      .o_part_slot      (part_slot)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freed_r <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (free_valid[k]) begin
          freed_r[free_slot[k]] <= 1'b1;
        end
      end
    end
  end

  // sequences the runs must reach
  c_join :
  cover property (@(posedge i_clk) i_rst_n && admit_valid_r && !admit_alloc_r);
  c_partition_full :
  cover property (@(posedge i_clk) i_rst_n && !part_free[0]);
  c_reuse :
  cover property (@(posedge i_clk) i_rst_n && admit_valid_r && admit_alloc_r &&
      freed_r[admit_slot_r]);
  c_reuse_at_push :
  cover property (@(posedge i_clk) i_rst_n && admit && !joined && free_valid[0] &&
      (free_slot[0] == part_slot[i_request_part]));

endmodule
