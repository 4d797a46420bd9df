module cht_dp_cmdq
  import cht_pkg::*;
  import cht_dp_pkg::*;
#(
    localparam int unsigned COUNT_BITS = $clog2(DQ_DEPTH + 1),
    localparam int unsigned PTR_BITS   = $clog2(DQ_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // reservations
    input  logic                  i_issue,
    output logic [COUNT_BITS-1:0] o_dq_free,

    // commands
    /* verilator lint_off UNUSEDSIGNAL */
    // tag and order fields of the decision are for other units
    input dec_t  i_dec_nxt,
    input dec_t  i_dec,
    input logic  i_mcmd_valid,
    input mcmd_t i_mcmd,
    /* verilator lint_on UNUSEDSIGNAL */

    // writeback entry taken at the decision
    output logic    o_wb_consume,
    output logic    o_wb_alloc,
    output logic    o_wb_restore,
    input  wb_idx_t i_wb_alloc_idx,

    // data array command for the next cycle, read data two cycles after it
    output logic       o_array_en,
    output logic       o_array_we,
    output slot_t      o_array_addr,
    output line_data_t o_array_wdata,
    input  line_data_t i_array_rdata,

    // fill buffer
    output logic       o_fb_re,
    output mshr_idx_t  o_fb_raddr,
    input  line_data_t i_fb_rdata,
    output logic       o_fb_we,
    output mshr_idx_t  o_fb_waddr,
    output line_data_t o_fb_wdata,
    output logic       o_fb_release_valid,
    output mshr_idx_t  o_fb_release_entry,

    // write data buffer
    output logic       o_wdb_rd_valid,
    output wdb_idx_t   o_wdb_rd_slot,
    input  line_data_t i_wdb_rd_data,
    input  line_strb_t i_wdb_rd_strb,
    output logic       o_wdb_free_valid,
    output wdb_idx_t   o_wdb_free_slot,

    // writeback line data
    output logic       o_wb_we,
    output wb_idx_t    o_wb_widx,
    output line_data_t o_wb_wdata,

    // responses from the collection register
    output logic o_rsp_valid,
    output rsp_t o_rsp
);

  typedef enum logic [1:0] {
    SRC_QUEUE,
    SRC_DEC,
    SRC_MCMD,
    SRC_DEC_NXT
  } source_e;

  // queue
  cmd_t                        queue_r         [DQ_DEPTH];
  logic       [  PTR_BITS-1:0] head_r;
  logic       [  PTR_BITS-1:0] tail_r;
  logic       [  PTR_BITS-1:0] mcmd_ptr;
  logic       [COUNT_BITS-1:0] count_r;
  logic       [COUNT_BITS-1:0] count_nxt;
  logic       [COUNT_BITS-1:0] rsv_r;
  logic       [COUNT_BITS-1:0] rsv_nxt;
  logic       [COUNT_BITS-1:0] free_r;
  logic                        queue_empty;
  logic                        pop;
  logic                        push_dec;
  logic                        push_mcmd;

  // commands
  cmd_t                        dec_cmd;
  cmd_t                        dec_nxt_cmd;
  cmd_t                        mcmd_cmd;
  logic                        dec_pending;
  logic                        dec_taken_r;

  // issue
  cmd_t                        cand;
  source_e                     cand_source;
  logic                        cand_blocked;
  logic                        issue_go;
  logic                        ex_write_slot;
  logic                        fi_write_slot;
  logic                        ex_write_entry;
  logic                        fi_write_entry;
  logic                        any_array_write;
  logic                        any_fb_write;

  // execute, collect and complete stages
  cmd_t                        ex_r;
  logic                        ex_from_nxt_r;
  cmd_t                        fi_r;
  cmd_t                        fi_nxt;
  /* verilator lint_off UNUSEDSIGNAL */
  // the read flags are spent before the last stage
  cmd_t                        co_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        co_write;
  line_data_t                  collect_line;
  line_data_t                  collect_r;
  line_data_t                  merged_line;

  function automatic logic [PTR_BITS-1:0] next_ptr(input logic [PTR_BITS-1:0] ptr);
    return (ptr == PTR_BITS'(DQ_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // command of a pipeline decision; the writeback entry is filled in at the decision register
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cmd_t decode(input dec_t d, input wb_idx_t wb_idx);
    /* verilator lint_on UNUSEDSIGNAL */
    cmd_t c;
    logic victim_dirty;
    logic bypass_dirty;
    victim_dirty = d.victim_valid && d.victim_dirty;
    bypass_dirty = d.victim_dirty || d.line_dirty;
    c            = '0;
    c.slot       = slot_of(d.bank, d.set, d.way);
    c.entry      = d.entry;
    c.wb_idx     = wb_idx;
    c.id         = d.req.id;
    c.len        = d.req.len;
    c.first_half = d.req.first_half;
    c.wdb_slot   = d.req.wdb_slot;
    if (d.valid) begin
      unique case (d.kind)
        DEC_HIT, DEC_HIT_HOLD: begin
          c.valid      = 1'b1;
          c.array_read = 1'b1;
          c.rsp        = (d.kind == DEC_HIT);
          c.rsp_b      = d.req.is_write;
          if (d.req.is_write) begin
            c.wdb_read    = 1'b1;
            c.merge       = 1'b1;
            c.array_write = 1'b1;
            c.wdb_free    = 1'b1;
          end else begin
            c.fb_write = (d.kind == DEC_HIT_HOLD);
          end
        end
        DEC_ERR: begin
          c.valid = 1'b1;
          c.rsp   = 1'b1;
          c.rsp_b = d.req.is_write;
          c.error = 1'b1;
        end
        DEC_PROBE_HIT: begin
          c.valid      = 1'b1;
          c.array_read = 1'b1;
          c.fb_write   = 1'b1;
        end
        DEC_FILL: begin
          c.valid       = 1'b1;
          c.fb_read     = 1'b1;
          c.install     = 1'b1;
          c.array_write = 1'b1;
          c.fb_release  = 1'b1;
          c.array_read  = victim_dirty;
          c.wb_write    = victim_dirty;
        end
        DEC_FILL_BYPASS: begin
          c.valid      = 1'b1;
          c.fb_release = 1'b1;
          c.fb_read    = bypass_dirty;
          c.from_fb    = bypass_dirty;
          c.wb_write   = bypass_dirty;
        end
        DEC_WALK: begin
          c.valid      = victim_dirty;
          c.array_read = victim_dirty;
          c.wb_write   = victim_dirty;
        end
        default: begin
          c.valid = 1'b0;
        end
      endcase
    end
    return c;
  endfunction

  // pipeline decisions
  assign dec_cmd     = decode(i_dec, i_wb_alloc_idx);
  assign dec_nxt_cmd = decode(i_dec_nxt, '0);

  // writeback entry of the registered decision
  always_comb begin
    o_wb_consume = 1'b0;
    o_wb_alloc   = 1'b0;
    o_wb_restore = 1'b0;
    if (i_dec.valid) begin
      unique case (i_dec.kind)
        DEC_FILL, DEC_WALK: begin
          o_wb_consume = 1'b1;
          o_wb_alloc   = i_dec.victim_valid && i_dec.victim_dirty;
          o_wb_restore = i_dec.victim_valid && i_dec.victim_dirty;
        end
        DEC_FILL_BYPASS: begin
          o_wb_consume = 1'b1;
          o_wb_alloc   = i_dec.victim_dirty || i_dec.line_dirty;
        end
        default: begin
          o_wb_consume = 1'b0;
        end
      endcase
    end
  end

  // mshr command
  always_comb begin
    mcmd_cmd            = '0;
    mcmd_cmd.valid      = 1'b1;
    mcmd_cmd.entry      = i_mcmd.entry;
    mcmd_cmd.id         = i_mcmd.req.id;
    mcmd_cmd.len        = i_mcmd.req.len;
    mcmd_cmd.first_half = i_mcmd.req.first_half;
    mcmd_cmd.wdb_slot   = i_mcmd.req.wdb_slot;
    mcmd_cmd.rsp        = 1'b1;
    mcmd_cmd.error      = i_mcmd.error;
    mcmd_cmd.fb_release = i_mcmd.last;
    unique case (i_mcmd.kind)
      MCMD_SERVE_READ: begin
        mcmd_cmd.fb_read = !i_mcmd.error;
        mcmd_cmd.from_fb = 1'b1;
      end
      MCMD_SERVE_WRITE: begin
        mcmd_cmd.rsp_b    = 1'b1;
        mcmd_cmd.wdb_free = 1'b1;
        mcmd_cmd.fb_read  = !i_mcmd.error;
        mcmd_cmd.wdb_read = !i_mcmd.error;
        mcmd_cmd.from_fb  = 1'b1;
        mcmd_cmd.merge    = !i_mcmd.error;
        mcmd_cmd.fb_write = !i_mcmd.error;
      end
      MCMD_PUSH_B: begin
        mcmd_cmd.rsp_b = 1'b1;
        mcmd_cmd.error = 1'b0;
      end
      MCMD_PUSH_ERR: begin
        mcmd_cmd.rsp_b = i_mcmd.req.is_write;
        mcmd_cmd.error = 1'b1;
      end
      default: begin
        mcmd_cmd.rsp = 1'b0;
      end
    endcase
  end

  // candidates in age order: queue head, last cycle's decision, this cycle's MSHR command, this
  // cycle's decision
  assign queue_empty = (count_r == '0);
  assign dec_pending = dec_cmd.valid && !dec_taken_r;

  always_comb begin
    if (!queue_empty) begin
      cand        = queue_r[head_r];
      cand_source = SRC_QUEUE;
    end else if (dec_pending) begin
      cand        = dec_cmd;
      cand_source = SRC_DEC;
    end else if (i_mcmd_valid) begin
      cand        = mcmd_cmd;
      cand_source = SRC_MCMD;
    end else begin
      cand        = dec_nxt_cmd;
      cand_source = SRC_DEC_NXT;
    end
  end

  // read-before-write hazards against the commands in flight
  assign co_write = co_r.valid && co_r.array_write;
  assign ex_write_slot = ex_r.valid && ex_r.array_write && (ex_r.slot == cand.slot);
  assign fi_write_slot = fi_r.valid && fi_r.array_write && (fi_r.slot == cand.slot);
  assign ex_write_entry = ex_r.valid && ex_r.fb_write && (ex_r.entry == cand.entry);
  assign fi_write_entry = fi_r.valid && fi_r.fb_write && (fi_r.entry == cand.entry);
  assign any_array_write = co_write || (ex_r.valid && ex_r.array_write) ||
                           (fi_r.valid && fi_r.array_write);
  assign any_fb_write = (ex_r.valid && ex_r.fb_write) || (fi_r.valid && fi_r.fb_write);

  // commands that arrive in this cycle are checked against registered flags only, to keep their
  // paths short
  always_comb begin
    if ((cand_source == SRC_MCMD) || (cand_source == SRC_DEC_NXT)) begin
      cand_blocked = (cand.array_read && any_array_write) || (cand.fb_read && any_fb_write);
    end else begin
      cand_blocked = (cand.array_read && (co_write || ex_write_slot || fi_write_slot)) ||
                     (cand.fb_read && (ex_write_entry || fi_write_entry));
    end
  end

  assign issue_go  = cand.valid && !cand_blocked;
  assign pop       = issue_go && (cand_source == SRC_QUEUE);
  assign push_dec  = dec_pending && !(issue_go && (cand_source == SRC_DEC));
  assign push_mcmd = i_mcmd_valid && !(issue_go && (cand_source == SRC_MCMD));
  assign mcmd_ptr  = push_dec ? next_ptr(tail_r) : tail_r;

  // queue storage
  always_ff @(posedge i_clk) begin
    if (push_dec) begin
      queue_r[tail_r] <= dec_cmd;
    end
    if (push_mcmd) begin
      queue_r[mcmd_ptr] <= mcmd_cmd;
    end
  end

  // pointers, counts and reservations
  assign count_nxt = count_r + COUNT_BITS'(push_dec) + COUNT_BITS'(push_mcmd) - COUNT_BITS'(pop);
  assign rsv_nxt   = rsv_r + COUNT_BITS'(i_issue) - COUNT_BITS'(i_dec.valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r      <= '0;
      tail_r      <= '0;
      count_r     <= '0;
      rsv_r       <= '0;
      free_r      <= COUNT_BITS'(DQ_DEPTH);
      dec_taken_r <= 1'b0;
    end else begin
      if (pop) begin
        head_r <= next_ptr(head_r);
      end
      if (push_mcmd) begin
        tail_r <= next_ptr(mcmd_ptr);
      end else if (push_dec) begin
        tail_r <= next_ptr(tail_r);
      end
      count_r     <= count_nxt;
      rsv_r       <= rsv_nxt;
      free_r      <= COUNT_BITS'(DQ_DEPTH) - count_nxt - rsv_nxt;
      dec_taken_r <= issue_go && (cand_source == SRC_DEC_NXT);
    end
  end

  assign o_dq_free = free_r;

  // a decision that bypassed the queue gets its writeback entry one stage later
  always_comb begin
    fi_nxt = ex_r;
    if (ex_from_nxt_r) begin
      fi_nxt.wb_idx = i_wb_alloc_idx;
    end
  end

  // execute, collect and complete stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ex_r          <= '0;
      fi_r          <= '0;
      co_r          <= '0;
      ex_from_nxt_r <= 1'b0;
    end else begin
      ex_r          <= cand;
      ex_r.valid    <= issue_go;
      fi_r          <= fi_nxt;
      co_r          <= fi_r;
      ex_from_nxt_r <= issue_go && (cand_source == SRC_DEC_NXT);
    end
  end

  // execute: the array is addressed from its own input registers, the fill buffer from ex_r
  assign o_array_en     = co_write || (issue_go && cand.array_read);
  assign o_array_we     = co_write;
  assign o_array_addr   = co_write ? co_r.slot : cand.slot;
  assign o_fb_re        = ex_r.valid && ex_r.fb_read;
  assign o_fb_raddr     = ex_r.entry;

  // collect
  assign collect_line   = fi_r.from_fb ? i_fb_rdata : i_array_rdata;
  assign o_wb_we        = fi_r.valid && fi_r.wb_write;
  assign o_wb_widx      = fi_r.wb_idx;
  assign o_wb_wdata     = collect_line;
  assign o_wdb_rd_valid = fi_r.valid && fi_r.wdb_read;
  assign o_wdb_rd_slot  = fi_r.wdb_slot;

  always_ff @(posedge i_clk) begin
    if (fi_r.valid) begin
      collect_r <= fi_r.install ? i_fb_rdata : collect_line;
    end
  end

  // complete: merge, writes, response
  always_comb begin
    for (int b = 0; b < LINE_STRB_BITS; b++) begin
      merged_line[b*8+:8] = (co_r.merge && i_wdb_rd_strb[b]) ? i_wdb_rd_data[b*8+:8] :
          collect_r[b*8+:8];
    end
  end

  assign o_array_wdata      = merged_line;
  assign o_fb_we            = co_r.valid && co_r.fb_write;
  assign o_fb_waddr         = co_r.entry;
  assign o_fb_wdata         = merged_line;
  assign o_fb_release_valid = co_r.valid && co_r.fb_release;
  assign o_fb_release_entry = co_r.entry;
  assign o_wdb_free_valid   = co_r.valid && co_r.wdb_free;
  assign o_wdb_free_slot    = co_r.wdb_slot;

  always_comb begin
    o_rsp_valid      = co_r.valid && co_r.rsp;
    o_rsp.is_b       = co_r.rsp_b;
    o_rsp.id         = co_r.id;
    o_rsp.resp       = co_r.error ? RESP_SLVERR : RESP_OKAY;
    o_rsp.len        = co_r.len;
    o_rsp.first_half = co_r.first_half;
    o_rsp.data       = (co_r.rsp_b || co_r.error) ? '0 : collect_r;
  end

`ifndef SYNTHESIS
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((COUNT_BITS + 1)'(count_r) + (COUNT_BITS + 1)'(rsv_r)) <= (COUNT_BITS + 1)'(DQ_DEPTH));
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((COUNT_BITS + 1)'(count_r) + (COUNT_BITS + 1)'(push_dec) + (COUNT_BITS + 1)'(push_mcmd))
      <= (COUNT_BITS + 1)'(DQ_DEPTH) + (COUNT_BITS + 1)'(pop));
  a_rsv_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec.valid |-> (rsv_r != '0));
  a_issue_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> (o_dq_free != '0));
  a_mcmd_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mcmd_valid |-> (o_dq_free >= COUNT_BITS'(2)));
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dq_free == COUNT_BITS'(DQ_DEPTH) - count_r - rsv_r);
  a_array_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(co_write && issue_go && cand.array_read));
  a_fb_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_fb_we && o_fb_re && (o_fb_waddr == o_fb_raddr)));
  a_dec_follows_nxt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec_taken_r |-> (dec_cmd.valid && (dec_cmd.slot == ex_r.slot)));
  a_bypass_only_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue_go && (cand_source != SRC_QUEUE) |-> queue_empty);
  a_write_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    co_write |-> !(ex_r.valid && ex_r.array_read && (ex_r.slot == co_r.slot)));
`endif

endmodule
