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
    // tag and order fields are for other units, only the due bit, the wait hit and the free entry
    // of the view matter here, and the decision register is only checked
    input logic       i_decide_valid,
    input dec_t       i_decide_pre,
    input dec_class_t i_decide_class,
    input mshr_view_t i_mshr_view,
    input dec_t       i_dec,
    input logic       i_mcmd_valid,
    input mcmd_t      i_mcmd,
    /* verilator lint_on UNUSEDSIGNAL */

    // writeback entry taken at the decision, and the victim address register load a cycle ahead
    output logic    o_restore_load,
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
    SRC_MCMD,
    SRC_DEC
  } source_e;

  // queue
  cmd_t                        queue_r        [DQ_DEPTH];
  logic       [  PTR_BITS-1:0] head_r;
  logic       [  PTR_BITS-1:0] tail_r;
  logic       [  PTR_BITS-1:0] dec_ptr;
  logic       [COUNT_BITS-1:0] count_r;
  logic       [COUNT_BITS-1:0] count_nxt;
  logic                        queue_empty;
  logic                        pop;
  logic                        push_mcmd;
  logic                        push_dec;

  // command slots
  logic       [COUNT_BITS-1:0] free_r;
  logic       [COUNT_BITS-1:0] free_base;
  logic       [COUNT_BITS-1:0] free_nxt;
  logic       [           1:0] release_r;
  logic                        no_cmd;

  // decision being made
  dec_t                        early_dec;
  logic                        lookup;
  logic                        lookup_go;
  cmd_t                        early_cmd;
  logic                        nxt_read;

  // arrival registers
  cmd_t                        nxt_cmd;
  cmd_t                        mcmd_cmd;
  cmd_t                        dec_cmd_r;
  cmd_t                        mcmd_r;
  cmd_t                        dec_cmd;
  logic       [           2:0] wb_nxt;
  logic                        wb_consume_r;
  logic                        wb_alloc_r;
  logic                        wb_restore_r;

  // issue
  logic                        staged;
  cmd_t                        cand;
  source_e                     cand_source;
  logic                        cand_blocked;
  logic                        cand_go;
  logic                        nxt_blocked;
  logic                        nxt_go;
  logic                        issue_go;
  logic                        ex_write_slot;
  logic                        fi_write_slot;
  logic                        ex_write_entry;
  logic                        fi_write_entry;
  logic                        nxt_write_slot;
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
  logic                        co_busy;
  logic                        read_go;
  logic                        write_park;
  logic                        pend_drain;
  logic                        pend_supersede;
  line_data_t                  collect_line;
  line_data_t                  collect_r;
  line_data_t                  merged_line;

  // parked write
  logic                        pend_valid_r;
  slot_t                       pend_slot_r;
  line_data_t                  pend_data_r;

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

  // command of the early decision, with a lookup taken as a hit that is due and a new error as
  // one that is due
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cmd_t decode_early(input logic valid, input dec_t pre, input dec_class_t cls);
    /* verilator lint_on UNUSEDSIGNAL */
    dec_t d;
    d       = pre;
    d.valid = valid;
    if (cls.new_error) begin
      d.kind = DEC_ERR;
    end else if (cls.lookup_hit) begin
      d.kind = DEC_HIT;
    end else if (cls.lookup_miss) begin
      d.kind = DEC_NONE;
    end
    return decode(d, '0);
  endfunction

  // writeback entry taken by a decision: consume, allocate, restore
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [2:0] wb_use(input dec_t d);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [2:0] u;
    u = '0;
    if (d.valid) begin
      unique case (d.kind)
        DEC_FILL, DEC_WALK: begin
          u[0] = 1'b1;
          u[1] = d.victim_valid && d.victim_dirty;
          u[2] = d.victim_valid && d.victim_dirty;
        end
        DEC_FILL_BYPASS: begin
          u[0] = 1'b1;
          u[1] = d.victim_dirty || d.line_dirty;
        end
        DEC_FILL_RETRY: begin
          u[0] = 1'b1;
        end
        default: begin
          u = '0;
        end
      endcase
    end
    return u;
  endfunction

  // mshr command
  always_comb begin
    mcmd_cmd            = '0;
    mcmd_cmd.valid      = i_mcmd_valid;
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

  // Every field but the validity, the response, the fill buffer write and the entry of a lookup's
  // command comes from the early decision, so the MSHR view passes a few gates to the arrival and
  // execute registers and the release count, and never reaches the array command or the queue.
  assign lookup    = i_decide_class.new_error || i_decide_class.lookup_hit ||
      i_decide_class.lookup_miss;
  assign lookup_go = !(i_decide_class.new_fresh && i_mshr_view.wait_hit);
  assign early_cmd = decode_early(i_decide_valid, i_decide_pre, i_decide_class);

  always_comb begin
    early_dec       = i_decide_pre;
    early_dec.valid = i_decide_valid;
  end

  always_comb begin
    nxt_cmd = early_cmd;
    if (i_decide_class.new_error) begin
      nxt_cmd.valid = early_cmd.valid && i_mshr_view.due;
    end
    if (i_decide_class.lookup_hit) begin
      nxt_cmd.valid    = early_cmd.valid && lookup_go;
      nxt_cmd.rsp      = i_mshr_view.due;
      nxt_cmd.fb_write = !i_mshr_view.due && !i_decide_pre.req.is_write;
    end
    if (i_decide_class.is_new) begin
      nxt_cmd.entry = i_mshr_view.free_entry;
    end
  end

  // Commands that arrive are registered before they take part in the choice, so the choice and
  // the queue see only registers. The decision being made skips this when nothing is waiting.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_cmd_r    <= '0;
      mcmd_r       <= '0;
      wb_consume_r <= 1'b0;
      wb_alloc_r   <= 1'b0;
      wb_restore_r <= 1'b0;
    end else begin
      dec_cmd_r                                <= nxt_cmd;
      dec_cmd_r.valid                          <= nxt_cmd.valid && !nxt_go;
      mcmd_r                                   <= mcmd_cmd;
      {wb_restore_r, wb_alloc_r, wb_consume_r} <= wb_nxt;
    end
  end

  // a lookup's kind in the early decision is a placeholder
  assign wb_nxt         = lookup ? 3'b000 : wb_use(early_dec);
  assign o_restore_load = wb_nxt[2];
  assign o_wb_consume   = wb_consume_r;
  assign o_wb_alloc     = wb_alloc_r;
  assign o_wb_restore   = wb_restore_r;

  // the writeback entry of the registered decision
  always_comb begin
    dec_cmd        = dec_cmd_r;
    dec_cmd.wb_idx = i_wb_alloc_idx;
  end

  // candidates in age order: queue head, last cycle's MSHR command, last cycle's decision
  assign queue_empty = (count_r == '0);
  assign staged      = !queue_empty || mcmd_r.valid || dec_cmd_r.valid;

  always_comb begin
    if (!queue_empty) begin
      cand        = queue_r[head_r];
      cand_source = SRC_QUEUE;
    end else if (mcmd_r.valid) begin
      cand        = mcmd_r;
      cand_source = SRC_MCMD;
    end else begin
      cand        = dec_cmd;
      cand_source = SRC_DEC;
    end
  end

  // read-before-write hazards against the commands in flight
  assign co_write = co_r.valid && co_r.array_write;
  assign co_busy = co_write && pend_valid_r;
  assign ex_write_slot = ex_r.valid && ex_r.array_write && (ex_r.slot == cand.slot);
  assign fi_write_slot = fi_r.valid && fi_r.array_write && (fi_r.slot == cand.slot);
  assign ex_write_entry = ex_r.valid && ex_r.fb_write && (ex_r.entry == cand.entry);
  assign fi_write_entry = fi_r.valid && fi_r.fb_write && (fi_r.entry == cand.entry);
  assign any_fb_write = (ex_r.valid && ex_r.fb_write) || (fi_r.valid && fi_r.fb_write);

  assign cand_blocked = (cand.array_read && (co_busy || ex_write_slot || fi_write_slot ||
                                             (co_write && (co_r.slot == cand.slot)) ||
                                             (pend_valid_r && (pend_slot_r == cand.slot)))) ||
                        (cand.fb_read && (ex_write_entry || fi_write_entry));
  assign cand_go = cand.valid && !cand_blocked;

  // The decision being made issues only when nothing older waits, the MSHR command of this
  // cycle included. Fill buffer reads keep the stage flags, since only fills read the buffer
  // from a decision.
  assign nxt_write_slot = (ex_r.valid && ex_r.array_write && (ex_r.slot == early_cmd.slot)) ||
                          (fi_r.valid && fi_r.array_write && (fi_r.slot == early_cmd.slot)) ||
                          (co_write && (co_r.slot == early_cmd.slot)) ||
                          (pend_valid_r && (pend_slot_r == early_cmd.slot));
  assign nxt_blocked = (early_cmd.array_read && (co_busy || nxt_write_slot)) ||
                       (early_cmd.fb_read && any_fb_write);
  assign nxt_go = !staged && !i_mcmd_valid && nxt_cmd.valid && !nxt_blocked;
  assign issue_go = cand_go || nxt_go;

  // A lookup hit reads the array before the view tells whether it has a command, so the array
  // command does not wait for the view. A new hit that the view turns into a wait leaves an
  // unused read behind.
  assign nxt_read = !staged && !i_mcmd_valid && early_cmd.valid && early_cmd.array_read &&
      !nxt_blocked;

  // queue, the MSHR command ahead of the decision
  assign pop = cand_go && (cand_source == SRC_QUEUE);
  assign push_mcmd = mcmd_r.valid && !(cand_go && (cand_source == SRC_MCMD));
  assign push_dec = dec_cmd_r.valid && !(cand_go && (cand_source == SRC_DEC));
  assign dec_ptr = push_mcmd ? next_ptr(tail_r) : tail_r;
  assign count_nxt = count_r + COUNT_BITS'(push_mcmd) + COUNT_BITS'(push_dec) - COUNT_BITS'(pop);

  always_ff @(posedge i_clk) begin
    if (push_mcmd) begin
      queue_r[tail_r] <= mcmd_r;
    end
    if (push_dec) begin
      queue_r[dec_ptr] <= dec_cmd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (pop) begin
        head_r <= next_ptr(head_r);
      end
      if (push_dec) begin
        tail_r <= next_ptr(dec_ptr);
      end else if (push_mcmd) begin
        tail_r <= next_ptr(tail_r);
      end
      count_r <= count_nxt;
    end
  end

  // A slot is taken by an op's issue or an MSHR command and given back when the command issues
  // or the decision needs none. Returns are counted a cycle late, which only delays them, so
  // the inputs pass a single select before the register.
  assign no_cmd    = i_decide_valid && !nxt_cmd.valid;
  assign free_base = free_r + COUNT_BITS'(release_r);

  always_comb begin
    unique case ({
      i_issue, i_mcmd_valid
    })
      2'b00:   free_nxt = free_base;
      2'b11:   free_nxt = free_base - COUNT_BITS'(2);
      default: free_nxt = free_base - COUNT_BITS'(1);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r    <= COUNT_BITS'(DQ_DEPTH);
      release_r <= '0;
    end else begin
      free_r    <= free_nxt;
      release_r <= 2'(issue_go) + 2'(no_cmd);
    end
  end

  assign o_dq_free = free_r;

  // a decision that skipped the arrival register gets its writeback entry one stage later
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
      ex_r          <= staged ? cand : nxt_cmd;
      ex_r.valid    <= issue_go;
      fi_r          <= fi_nxt;
      co_r          <= fi_r;
      ex_from_nxt_r <= nxt_go;
    end
  end

  // A read that wants the array in the cycle of a write takes it, and the write is parked with
  // its line until the array is next idle. Reads of the parked slot wait for it to drain, and a
  // later write of that slot replaces it, so writes to one slot land in order.
  assign read_go = (cand_go && cand.array_read) || nxt_read;
  assign write_park = co_write && read_go;
  assign pend_drain = pend_valid_r && !co_write && !read_go;
  assign pend_supersede = pend_valid_r && co_write && (co_r.slot == pend_slot_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
    end else if (write_park) begin
      pend_valid_r <= 1'b1;
    end else if (pend_drain || pend_supersede) begin
      pend_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_park) begin
      pend_slot_r <= co_r.slot;
      pend_data_r <= merged_line;
    end
  end

  // execute: the array is addressed from its own input registers, the fill buffer from ex_r
  assign o_array_en = co_write || pend_valid_r || read_go;
  assign o_array_we = (co_write || pend_valid_r) && !read_go;
  assign o_array_addr = read_go ? (staged ? cand.slot : early_cmd.slot) :
      (co_write ? co_r.slot : pend_slot_r);
  assign o_array_wdata = co_write ? merged_line : pend_data_r;
  assign o_fb_re = ex_r.valid && ex_r.fb_read;
  assign o_fb_raddr = ex_r.entry;

  // collect
  assign collect_line = fi_r.from_fb ? i_fb_rdata : i_array_rdata;
  assign o_wb_we = fi_r.valid && fi_r.wb_write;
  assign o_wb_widx = fi_r.wb_idx;
  assign o_wb_wdata = collect_line;
  assign o_wdb_rd_valid = fi_r.valid && fi_r.wdb_read;
  assign o_wdb_rd_slot = fi_r.wdb_slot;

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
  // reservations whose decision is still to come, and the decision that issued on arrival
  logic [COUNT_BITS-1:0] rsv_r;
  logic                  nxt_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_r       <= '0;
      nxt_taken_r <= 1'b0;
    end else begin
      rsv_r       <= rsv_r + COUNT_BITS'(i_issue) - COUNT_BITS'(i_decide_valid);
      nxt_taken_r <= nxt_go;
    end
  end

  // a read-merge-write at the queue head, read by the cover points
  /* verilator lint_off UNUSEDSIGNAL */
  logic head_merge;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_merge = !queue_empty && cand.array_read && cand.merge;

  // the decision as the tag pipeline and the MSHR file form it
  dec_t                  final_dec;
  cmd_t                  final_cmd;
  logic [COUNT_BITS+1:0] free_wide;

  assign final_dec = dec_final(i_decide_valid, i_decide_pre, i_decide_class, i_mshr_view);
  assign final_cmd = decode(final_dec, '0);
  assign free_wide = (COUNT_BITS + 2)'(free_r) + (COUNT_BITS + 2)'(release_r) -
      (COUNT_BITS + 2)'(i_issue) - (COUNT_BITS + 2)'(i_mcmd_valid);

  a_free_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !free_wide[COUNT_BITS+1]);
  a_free_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_wide <= (COUNT_BITS + 2)'(DQ_DEPTH));
  a_decode_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (nxt_cmd.valid == final_cmd.valid) && (!final_cmd.valid || (nxt_cmd == final_cmd)));
  a_wb_use_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_nxt == wb_use(final_dec));
  a_retry_no_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (final_dec.valid && (final_dec.kind == DEC_FILL_RETRY)) |->
      (!nxt_cmd.valid && (wb_nxt == 3'b001)));
  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (COUNT_BITS + 2)'(DQ_DEPTH) - (COUNT_BITS + 2)'(free_r) == (COUNT_BITS + 2)'(rsv_r) +
      (COUNT_BITS + 2)'(count_r) + (COUNT_BITS + 2)'(mcmd_r.valid) +
      (COUNT_BITS + 2)'(dec_cmd_r.valid) + (COUNT_BITS + 2)'(release_r));
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((COUNT_BITS + 1)'(count_r) + (COUNT_BITS + 1)'(push_dec) + (COUNT_BITS + 1)'(push_mcmd))
      <= (COUNT_BITS + 1)'(DQ_DEPTH) + (COUNT_BITS + 1)'(pop));
  a_rsv_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_decide_valid |-> (rsv_r != '0));
  a_issue_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> (o_dq_free != '0));
  a_mcmd_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mcmd_valid |-> (o_dq_free != '0));
  a_dec_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_cmd_r.valid |-> (decode(
      i_dec, i_wb_alloc_idx
  ) == dec_cmd));
  a_dec_copy_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) nxt_taken_r |-> (ex_r.valid && (decode(
      i_dec, '0
  ) == ex_r)));
  a_wb_use_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    {o_wb_restore, o_wb_alloc, o_wb_consume} == wb_use(
      i_dec
  ));
  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cand_go && nxt_go));
  a_nxt_only_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    nxt_go |-> (queue_empty && !mcmd_r.valid && !dec_cmd_r.valid && !i_mcmd_valid));
  a_array_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(read_go && o_array_we));
  a_park_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_park |-> !pend_valid_r);
  a_park_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (co_write && !(o_array_we && (o_array_addr == co_r.slot))) |=> (pend_valid_r &&
      (pend_slot_r == $past(
      co_r.slot
  )) && (pend_data_r == $past(
      merged_line
  ))));
  a_park_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pend_valid_r && !(o_array_we && (o_array_addr == pend_slot_r)) &&
      !(co_write && (co_r.slot == pend_slot_r))) |=> (pend_valid_r && $stable(
      pend_slot_r
  ) && $stable(
      pend_data_r
  )));
  a_park_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pend_valid_r |-> !(read_go && (o_array_addr == pend_slot_r)));
  a_fb_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_fb_we && o_fb_re && (o_fb_waddr == o_fb_raddr)));
  a_write_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    co_write |-> !(ex_r.valid && ex_r.array_read && (ex_r.slot == co_r.slot)));
`endif

endmodule
