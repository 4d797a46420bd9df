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
    input dec_t  i_dec,
    input logic  i_mcmd_valid,
    input mcmd_t i_mcmd,
    /* verilator lint_on UNUSEDSIGNAL */

    // writeback entry taken at the decision
    output logic    o_wb_consume,
    output logic    o_wb_alloc,
    output logic    o_wb_restore,
    input  wb_idx_t i_wb_alloc_idx,

    // data array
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

    // responses
    output logic o_rsp_valid,
    output rsp_t o_rsp
);

  cmd_t                        queue_r        [DQ_DEPTH];
  logic       [  PTR_BITS-1:0] head_r;
  logic       [  PTR_BITS-1:0] tail_r;
  logic       [  PTR_BITS-1:0] mcmd_ptr;
  logic       [COUNT_BITS-1:0] count_r;
  logic       [COUNT_BITS-1:0] count_nxt;
  logic       [COUNT_BITS-1:0] rsv_r;
  logic       [COUNT_BITS-1:0] rsv_nxt;
  logic       [COUNT_BITS-1:0] free_r;

  cmd_t                        dec_cmd;
  logic                        dec_needs;
  logic                        victim_dirty;
  logic                        bypass_dirty;
  cmd_t                        mcmd_cmd;

  cmd_t                        head;
  logic                        head_valid;
  logic                        queue_empty;
  logic                        stall;
  logic                        go;
  logic                        bypass;
  logic                        pop;
  logic                        push_dec;
  logic                        push_mcmd;

  /* verilator lint_off UNUSEDSIGNAL */
  // the read flags are spent in the first cycle
  cmd_t                        finish_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        finish_valid_r;
  line_data_t                  base_line;
  line_data_t                  merged_line;

  function automatic logic [PTR_BITS-1:0] next_ptr(input logic [PTR_BITS-1:0] ptr);
    return (ptr == PTR_BITS'(DQ_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // pipeline decision
  assign victim_dirty = i_dec.victim_valid && i_dec.victim_dirty;
  assign bypass_dirty = i_dec.victim_dirty || i_dec.line_dirty;

  always_comb begin
    dec_cmd            = '0;
    dec_cmd.slot       = slot_of(i_dec.bank, i_dec.set, i_dec.way);
    dec_cmd.entry      = i_dec.entry;
    dec_cmd.wb_idx     = i_wb_alloc_idx;
    dec_cmd.id         = i_dec.req.id;
    dec_cmd.len        = i_dec.req.len;
    dec_cmd.first_half = i_dec.req.first_half;
    dec_cmd.wdb_slot   = i_dec.req.wdb_slot;
    dec_needs          = 1'b0;
    o_wb_consume       = 1'b0;
    o_wb_alloc         = 1'b0;
    o_wb_restore       = 1'b0;
    if (i_dec.valid) begin
      unique case (i_dec.kind)
        DEC_HIT, DEC_HIT_HOLD: begin
          dec_needs          = 1'b1;
          dec_cmd.array_read = 1'b1;
          dec_cmd.rsp        = (i_dec.kind == DEC_HIT);
          dec_cmd.rsp_b      = i_dec.req.is_write;
          if (i_dec.req.is_write) begin
            dec_cmd.wdb_read    = 1'b1;
            dec_cmd.merge       = 1'b1;
            dec_cmd.array_write = 1'b1;
            dec_cmd.wdb_free    = 1'b1;
          end else begin
            dec_cmd.fb_write = (i_dec.kind == DEC_HIT_HOLD);
          end
        end
        DEC_ERR: begin
          dec_needs     = 1'b1;
          dec_cmd.rsp   = 1'b1;
          dec_cmd.rsp_b = i_dec.req.is_write;
          dec_cmd.error = 1'b1;
        end
        DEC_PROBE_HIT: begin
          dec_needs          = 1'b1;
          dec_cmd.array_read = 1'b1;
          dec_cmd.fb_write   = 1'b1;
        end
        DEC_FILL: begin
          dec_needs           = 1'b1;
          dec_cmd.fb_read     = 1'b1;
          dec_cmd.install     = 1'b1;
          dec_cmd.array_write = 1'b1;
          dec_cmd.fb_release  = 1'b1;
          dec_cmd.array_read  = victim_dirty;
          dec_cmd.wb_write    = victim_dirty;
          o_wb_consume        = 1'b1;
          o_wb_alloc          = victim_dirty;
          o_wb_restore        = victim_dirty;
        end
        DEC_FILL_BYPASS: begin
          dec_needs          = 1'b1;
          dec_cmd.fb_release = 1'b1;
          dec_cmd.fb_read    = bypass_dirty;
          dec_cmd.from_fb    = bypass_dirty;
          dec_cmd.wb_write   = bypass_dirty;
          o_wb_consume       = 1'b1;
          o_wb_alloc         = bypass_dirty;
        end
        DEC_WALK: begin
          dec_needs          = victim_dirty;
          dec_cmd.array_read = victim_dirty;
          dec_cmd.wb_write   = victim_dirty;
          o_wb_consume       = 1'b1;
          o_wb_alloc         = victim_dirty;
          o_wb_restore       = victim_dirty;
        end
        default: begin
          dec_needs = 1'b0;
        end
      endcase
    end
  end

  // mshr command
  always_comb begin
    mcmd_cmd            = '0;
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

  // head of line, a decision passes an empty queue in its own cycle
  assign queue_empty = (count_r == '0);
  assign head = queue_empty ? dec_cmd : queue_r[head_r];
  assign head_valid = !queue_empty || dec_needs;

  // a write in the finish cycle of a command blocks the array and fill buffer reads behind it
  assign stall = finish_valid_r && ((finish_r.array_write && head.array_read) ||
                               (finish_r.fb_write && head.fb_read && (finish_r.entry == head.entry)));
  assign go = head_valid && !stall;
  assign pop = go && !queue_empty;
  assign bypass = go && queue_empty;
  assign push_dec = dec_needs && !bypass;
  assign push_mcmd = i_mcmd_valid;
  assign mcmd_ptr = push_dec ? next_ptr(tail_r) : tail_r;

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
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
      rsv_r   <= '0;
      free_r  <= COUNT_BITS'(DQ_DEPTH);
    end else begin
      if (pop) begin
        head_r <= next_ptr(head_r);
      end
      if (push_mcmd) begin
        tail_r <= next_ptr(mcmd_ptr);
      end else if (push_dec) begin
        tail_r <= next_ptr(tail_r);
      end
      count_r <= count_nxt;
      rsv_r   <= rsv_nxt;
      free_r  <= COUNT_BITS'(DQ_DEPTH) - count_nxt - rsv_nxt;
    end
  end

  assign o_dq_free = free_r;

  // finish cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      finish_valid_r <= 1'b0;
    end else begin
      finish_valid_r <= go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (go) begin
      finish_r <= head;
    end
  end

  // merge
  assign base_line = finish_r.from_fb ? i_fb_rdata : i_array_rdata;

  always_comb begin
    for (int b = 0; b < LINE_STRB_BITS; b++) begin
      merged_line[b*8+:8] = i_wdb_rd_strb[b] ? i_wdb_rd_data[b*8+:8] : base_line[b*8+:8];
    end
  end

  // data array
  assign o_array_we         = finish_valid_r && finish_r.array_write;
  assign o_array_en         = o_array_we || (go && head.array_read);
  assign o_array_addr       = o_array_we ? finish_r.slot : head.slot;
  assign o_array_wdata      = finish_r.install ? i_fb_rdata : merged_line;

  // fill buffer
  assign o_fb_re            = go && head.fb_read;
  assign o_fb_raddr         = head.entry;
  assign o_fb_we            = finish_valid_r && finish_r.fb_write;
  assign o_fb_waddr         = finish_r.entry;
  assign o_fb_wdata         = finish_r.merge ? merged_line : i_array_rdata;
  assign o_fb_release_valid = finish_valid_r && finish_r.fb_release;
  assign o_fb_release_entry = finish_r.entry;

  // write data buffer
  assign o_wdb_rd_valid     = go && head.wdb_read;
  assign o_wdb_rd_slot      = head.wdb_slot;
  assign o_wdb_free_valid   = finish_valid_r && finish_r.wdb_free;
  assign o_wdb_free_slot    = finish_r.wdb_slot;

  // writeback line
  assign o_wb_we            = finish_valid_r && finish_r.wb_write;
  assign o_wb_widx          = finish_r.wb_idx;
  assign o_wb_wdata         = base_line;

  // response
  always_comb begin
    o_rsp_valid      = finish_valid_r && finish_r.rsp;
    o_rsp.is_b       = finish_r.rsp_b;
    o_rsp.id         = finish_r.id;
    o_rsp.resp       = finish_r.error ? RESP_SLVERR : RESP_OKAY;
    o_rsp.len        = finish_r.len;
    o_rsp.first_half = finish_r.first_half;
    o_rsp.data       = (finish_r.rsp_b || finish_r.error) ? '0 : base_line;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_array_we && go && head.array_read));
  a_fb_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_fb_we && o_fb_re && (o_fb_waddr == o_fb_raddr)));
  a_bypass_only_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bypass |-> (dec_needs && !push_dec));
`endif

endmodule
