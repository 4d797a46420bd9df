module cht_mshr_entry
  import cht_pkg::*;
#(
    parameter  int unsigned INDEX     = 0,
    localparam int unsigned DEC_KINDS = 2 ** $bits(dec_e)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_walking,

    // compare and decide stages
    input line_addr_t                  i_compare_line,
    /* verilator lint_off UNUSEDSIGNAL */
    // placement fields of the decision are for the arrays
    input dec_t                        i_dec_nxt,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [ DEC_KINDS-1:0] i_dec_kind,
    input logic                        i_dec_replay,
    input logic                        i_dec_full_write,
    input logic       [WB_ENTRIES-1:0] i_wb_match,

    // decision on this entry, from its source entry, and naming it as predecessor
    input logic i_dec_on_entry,
    input logic i_dec_on_source,
    input logic i_dec_on_pred,

    // writeback hazards, and the line check of this entry's memory read or FILL offer
    input logic                  i_wb_set_valid,
    input logic                  i_wb_coming,
    input logic [WB_ENTRIES-1:0] i_wb_clr,
    input logic                  i_check,
    input logic                  i_read_drop,

    // data path events on this entry
    input logic i_fill_done,
    input logic i_fill_done_err,
    input logic i_fb_release,

    // grants of this entry
    input logic i_ar_grant,
    input logic i_fill_grant,
    input logic i_replay_grant,
    input logic i_serve,
    input logic i_release_grant,

    // predecessor events, the decision's on its source entry
    input logic      i_dec_line_end,
    input logic      i_dec_wait_end,
    input logic      i_serve_end_valid,
    input mshr_idx_t i_serve_end_entry,

    // target written by the decision, and due changes
    input logic                 i_write,
    input target_idx_t          i_write_index,
    /* verilator lint_off UNUSEDSIGNAL */
    // the request fields are kept in the target rows
    input mshr_target_t         i_incoming,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 i_incoming_due,
    input target_ticket_t       i_load_ticket,
    input logic                 i_load_due,
    input logic           [1:0] i_due_valid,
    input target_ticket_t [1:0] i_due_ticket,

    // status
    output logic        o_free,
    output logic        o_live,
    output logic        o_line_hit,
    output logic        o_accepts,
    output target_idx_t o_next_target,
    output logic        o_wait_hit,
    output logic        o_waiting,
    output logic        o_tail,
    output logic        o_hazard,
    output logic        o_stale,
    output line_addr_t  o_line,
    output owner_t      o_owner,
    output logic        o_dirty,
    output owner_t      o_token_domain,

    // requests
    output logic           o_ar_request,
    output logic           o_fill_request,
    output logic           o_replay_request,
    output logic           o_is_probe,
    output logic           o_head_error,
    output logic           o_serve_request,
    output logic           o_due,
    output logic           o_held,
    output logic           o_fill_error,
    output logic           o_last,
    output target_idx_t    o_next_index,
    output target_ticket_t o_next_ticket,
    output logic           o_loading,
    output logic           o_release_request,
    output logic           o_retried,
    output logic           o_fb_busy
);

  localparam mshr_idx_t SELF = mshr_idx_t'(INDEX);
  localparam int unsigned COUNT_BITS = TARGET_BITS + 1;
  localparam int unsigned TICKET_BITS = $bits(target_ticket_t);

  typedef enum logic [3:0] {
    ST_FREE,
    ST_PROBE,
    ST_MISS,
    ST_READY,
    ST_FILLQ,
    ST_FILLING,
    ST_WAIT,
    ST_HELD,
    ST_DRAIN,
    ST_RELEASE
  } state_e;

  // Kept in its binary encoding: a recoded state register let the unreachable codes of an unknown
  // power-up value survive reset in gate-level simulation.
  (* fsm_encoding = "none" *)
  state_e                          state_r;
  state_e                          state_nxt;
  line_addr_t                      line_r;
  line_addr_t                      line_nxt;
  owner_t                          owner_r;
  owner_t                          owner_nxt;
  logic                            dirty_r;
  logic                            dirty_nxt;
  logic                            fill_error_r;
  logic                            fill_error_nxt;
  logic                            data_ready_r;
  logic                            data_ready_nxt;
  logic                            issued_r;
  logic                            issued_nxt;
  logic           [COUNT_BITS-1:0] count_r;
  logic           [COUNT_BITS-1:0] count_nxt;
  logic           [COUNT_BITS-1:0] served_r;
  logic           [COUNT_BITS-1:0] served_nxt;
  logic           [WB_ENTRIES-1:0] hazard_r;
  logic           [WB_ENTRIES-1:0] hazard_nxt;
  logic                            stale_r;
  logic                            stale_nxt;
  mshr_idx_t                       pred_r;
  mshr_idx_t                       pred_nxt;
  logic                            pred_wait_r;
  logic                            pred_wait_nxt;
  logic                            wake_r;
  logic                            wake_nxt;
  logic                            tail_r;
  logic                            tail_nxt;
  logic                            due_r;
  logic                            due_nxt;
  logic                            head_error_r;
  owner_t                          head_domain_r;
  target_ticket_t                  next_ticket_r;
  target_ticket_t                  next_ticket_nxt;
  logic                            ticket_take;
  logic                            ticket_load;
  logic                            ticket_keep;
  logic                            loading_r;
  logic                            loading_nxt;
  logic                            retried_r;
  logic                            retried_nxt;
  logic                            fb_busy_r;
  logic                            fb_busy_nxt;
  logic                            empty_nxt;

  logic                            live;
  logic                            on_entry;
  logic                            on_source;
  logic                            replay;
  logic                            full_write;
  logic                            held_read;
  logic                            pending;
  logic                            fresh;
  logic                            advance;
  logic                            woken;
  logic                            source_event;
  logic                            serve_event;

  // state classes
  assign live = (state_r == ST_PROBE) || (state_r == ST_MISS) || (state_r == ST_READY) ||
      (state_r == ST_FILLQ) || (state_r == ST_FILLING);

  // decision decode
  assign on_entry = i_dec_on_entry;
  assign on_source = i_dec_on_source;
  assign replay = i_dec_replay;
  assign full_write = i_dec_full_write;

  assign held_read = !next_ticket_r.is_write && !head_error_r;

  always_comb begin
    state_nxt      = state_r;
    line_nxt       = line_r;
    owner_nxt      = owner_r;
    dirty_nxt      = dirty_r;
    fill_error_nxt = fill_error_r;
    data_ready_nxt = data_ready_r;
    issued_nxt     = issued_r;
    count_nxt      = count_r;
    served_nxt     = served_r;
    hazard_nxt     = hazard_r;
    stale_nxt      = stale_r;
    pred_nxt       = pred_r;
    pred_wait_nxt  = pred_wait_r;
    wake_nxt       = wake_r;
    tail_nxt       = tail_r;
    retried_nxt    = retried_r;
    fb_busy_nxt    = fb_busy_r;
    source_event   = 1'b0;
    serve_event    = 1'b0;

    // walk end
    if ((state_r == ST_PROBE) && !issued_r && !i_walking && !i_replay_grant) begin
      state_nxt = data_ready_r ? ST_READY : ST_MISS;
    end

    // memory and tag pipeline grants
    if (i_ar_grant || i_replay_grant) begin
      issued_nxt = 1'b1;
    end
    if (i_fill_done) begin
      state_nxt      = ST_READY;
      data_ready_nxt = 1'b1;
      fill_error_nxt = i_fill_done_err;
    end
    if (i_fill_grant) begin
      state_nxt = ST_FILLING;
    end

    // target service
    if (i_serve) begin
      if (state_r == ST_HELD) begin
        state_nxt = held_read ? ST_DRAIN : ST_RELEASE;
      end else begin
        served_nxt = served_r + 1'b1;
        if (fill_error_r && o_last) begin
          state_nxt = ST_DRAIN;
        end
      end
    end

    // fill buffer and token release
    // The first slot release after a FILL decision is that FILL's, since the data path frees the
    // slot in command order, so it only clears the busy flag of the entry's next occupant.
    if (i_fb_release) begin
      if (fb_busy_r) begin
        fb_busy_nxt = 1'b0;
      end else begin
        state_nxt = ST_RELEASE;
      end
    end
    if (i_release_grant) begin
      state_nxt = ST_FREE;
    end

    // decisions
    if (i_dec_kind[DEC_HIT] || i_dec_kind[DEC_ERR]) begin
      if (replay && on_source) begin
        state_nxt = ST_RELEASE;
      end
    end
    if (i_dec_kind[DEC_HIT_HOLD] || i_dec_kind[DEC_ERR_HOLD]) begin
      if (on_entry) begin
        state_nxt  = ST_HELD;
        line_nxt   = i_dec_nxt.req.line;
        served_nxt = '0;
        count_nxt  = COUNT_BITS'(1);
      end
    end
    if (i_dec_kind[DEC_MISS_ALLOC]) begin
      if (on_entry) begin
        if (i_walking) begin
          state_nxt = ST_PROBE;
        end else begin
          state_nxt = full_write ? ST_READY : ST_MISS;
        end
        line_nxt       = i_dec_nxt.req.line;
        owner_nxt      = i_dec_nxt.req.domain;
        dirty_nxt      = i_dec_nxt.req.is_write;
        fill_error_nxt = 1'b0;
        data_ready_nxt = full_write;
        issued_nxt     = 1'b0;
        count_nxt      = COUNT_BITS'(1);
        served_nxt     = '0;
        hazard_nxt     = i_wb_match;
        stale_nxt      = 1'b0;
        retried_nxt    = 1'b0;
      end
    end
    if (i_dec_kind[DEC_MISS_MERGE]) begin
      if (replay && on_source) begin
        state_nxt = ST_RELEASE;
      end
      if (on_entry) begin
        count_nxt = count_r + 1'b1;
        dirty_nxt = dirty_r || i_dec_nxt.req.is_write;
      end
    end
    if (i_dec_kind[DEC_WAIT]) begin
      if (on_entry) begin
        if (!replay) begin
          line_nxt = i_dec_nxt.req.line;
          tail_nxt = 1'b1;
        end
        state_nxt     = ST_WAIT;
        pred_nxt      = i_dec_nxt.wait_pred;
        pred_wait_nxt = i_dec_nxt.wait_on_wait;
        wake_nxt      = 1'b0;
        issued_nxt    = 1'b0;
      end else if (!replay && i_dec_nxt.wait_on_wait && i_dec_on_pred) begin
        tail_nxt = 1'b0;
      end
    end
    if (i_dec_kind[DEC_PROBE_HIT]) begin
      if (on_source) begin
        state_nxt      = ST_READY;
        data_ready_nxt = 1'b1;
        dirty_nxt      = dirty_r || i_dec_nxt.line_dirty;
        owner_nxt      = i_dec_nxt.line_owner;
      end
    end
    if (i_dec_kind[DEC_PROBE_MISS]) begin
      if (on_source) begin
        state_nxt  = data_ready_r ? ST_READY : ST_MISS;
        issued_nxt = 1'b0;
      end
    end
    if (i_dec_kind[DEC_FILL] || i_dec_kind[DEC_FILL_BYPASS]) begin
      if (on_source) begin
        state_nxt   = ST_FREE;
        fb_busy_nxt = 1'b1;
        retried_nxt = 1'b0;
      end
    end
    // A retried FILL leaves the entry as it was before the FILL was offered, and the next offer
    // carries the flag so that the arbiter issues it behind an empty slot.
    if (i_dec_kind[DEC_FILL_RETRY]) begin
      if (on_source) begin
        state_nxt   = ST_FILLQ;
        retried_nxt = 1'b1;
      end
    end

    // served out entries request their fill, a merge reopens them
    if (((state_nxt == ST_READY) || (state_nxt == ST_FILLQ)) && !fill_error_nxt) begin
      state_nxt = (served_nxt == count_nxt) ? ST_FILLQ : ST_READY;
    end

    // writeback hazards
    // The file compares no writeback line with the entries. An announcement makes every live
    // entry stale, and the line of a stale entry is compared when its memory read or FILL is
    // offered, which covers the announcement of that cycle.
    if (i_wb_set_valid && live) begin
      stale_nxt = 1'b1;
    end
    if (i_check) begin
      stale_nxt  = 1'b0;
      hazard_nxt = hazard_nxt | i_wb_match;
    end
    // A decision that allocates a writeback entry makes the entry stale a cycle before the
    // announcement, so that an offer or read of the announcement's cycle is checked against it. A
    // check of the decision's cycle does not see that line, so this comes after its clear.
    if (i_wb_coming && live) begin
      stale_nxt = 1'b1;
    end
    if (i_read_drop) begin
      issued_nxt = 1'b0;
    end
    hazard_nxt   = hazard_nxt & ~i_wb_clr;

    // predecessor events are latched because indices get reused
    source_event = i_dec_nxt.src_entry == pred_nxt;
    serve_event  = i_serve_end_valid && (i_serve_end_entry == pred_nxt);
    if (state_nxt == ST_WAIT) begin
      if (pred_wait_nxt ? (i_dec_wait_end && source_event) :
          ((i_dec_line_end && source_event) || serve_event)) begin
        wake_nxt = 1'b1;
      end
    end else begin
      tail_nxt = 1'b0;
    end
  end

  // due state of the next target
  // Only the commit of the ticket one ahead makes a waiting ticket due, so the flag follows the
  // commit broadcasts, and a target that becomes the next one is looked up once by the file. The
  // ticket behind a served target is read from the rows, so it arrives a cycle after the pick, and
  // the entry is not due in that cycle.
  // A write at the head is fresh, since an allocation restarts the service count. A merge lands
  // at the count, so it is fresh only when it finds every earlier target served.
  assign pending = (served_r < count_r) || (state_r == ST_HELD);
  assign advance = i_serve && (state_r != ST_HELD);
  assign empty_nxt = advance ? (served_r + 1'b1 == count_r) : (served_r == count_r);
  assign fresh = i_write && ((i_write_index == '0) || empty_nxt);
  assign loading_nxt = advance && (served_r + 1'b1 < count_r);

  always_comb begin
    woken = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (i_due_valid[k] && (i_due_ticket[k] == o_next_ticket)) begin
        woken = 1'b1;
      end
    end
  end

  always_comb begin
    if (fresh) begin
      due_nxt = i_incoming_due;
    end else if (loading_r) begin
      due_nxt = i_load_due;
    end else if (advance) begin
      due_nxt = 1'b0;
    end else begin
      due_nxt = due_r || (pending && woken);
    end
  end

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_FREE;
      dirty_r      <= 1'b0;
      fill_error_r <= 1'b0;
      data_ready_r <= 1'b0;
      issued_r     <= 1'b0;
      count_r      <= '0;
      served_r     <= '0;
      hazard_r     <= '0;
      stale_r      <= 1'b0;
      pred_wait_r  <= 1'b0;
      wake_r       <= 1'b0;
      tail_r       <= 1'b0;
      due_r        <= 1'b0;
      loading_r    <= 1'b0;
      retried_r    <= 1'b0;
      fb_busy_r    <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      dirty_r      <= dirty_nxt;
      fill_error_r <= fill_error_nxt;
      data_ready_r <= data_ready_nxt;
      issued_r     <= issued_nxt;
      count_r      <= count_nxt;
      served_r     <= served_nxt;
      hazard_r     <= hazard_nxt;
      stale_r      <= stale_nxt;
      pred_wait_r  <= pred_wait_nxt;
      wake_r       <= wake_nxt;
      tail_r       <= tail_nxt;
      due_r        <= due_nxt;
      loading_r    <= loading_nxt;
      retried_r    <= retried_nxt;
      fb_busy_r    <= fb_busy_nxt;
    end
  end

  // line, request fields and predecessor, written before use
  always_ff @(posedge i_clk) begin
    line_r  <= line_nxt;
    owner_r <= owner_nxt;
    pred_r  <= pred_nxt;
  end

  // next ticket, written before the entry asks for service
  // The selects are one and-or term per bit, which maps to fewer cells than a mux chain into
  // flops without an enable.
  assign ticket_take = fresh;
  assign ticket_load = !fresh && loading_r;
  assign ticket_keep = !fresh && !loading_r;
  assign next_ticket_nxt = (TICKET_BITS'({i_incoming.is_write, i_incoming.ticket}) &
                            {TICKET_BITS{ticket_take}}) |
      (i_load_ticket & {TICKET_BITS{ticket_load}}) | (next_ticket_r & {TICKET_BITS{ticket_keep}});

  always_ff @(posedge i_clk) begin
    next_ticket_r <= next_ticket_nxt;
  end

  // error bit of target 0, for a held push and the release
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_error_r <= 1'b0;
    end else if (i_write && (i_write_index == '0)) begin
      head_error_r <= i_incoming.is_error;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_write && (i_write_index == '0)) begin
      head_domain_r <= i_incoming.domain;
    end
  end

  // status
  assign o_free = state_r == ST_FREE;
  assign o_live = live;
  assign o_line_hit = live && (line_r == i_compare_line);
  assign o_accepts = (state_r != ST_FILLING) && (count_r < COUNT_BITS'(TARGETS));
  assign o_next_target = count_r[TARGET_BITS-1:0];
  assign o_waiting = state_r == ST_WAIT;
  assign o_wait_hit = o_waiting && (line_r == i_compare_line);
  assign o_tail = tail_r;
  assign o_hazard = |hazard_r;
  assign o_stale = stale_r;
  assign o_line = line_r;
  assign o_owner = owner_r;
  assign o_dirty = dirty_r;
  assign o_token_domain = head_domain_r;
  assign o_fill_error = fill_error_r;
  assign o_held = state_r == ST_HELD;

  // tag pipeline and memory requests
  // Memory data is the only write to the fill buffer slot that does not queue behind the last
  // occupant's FILL, so the read and the FILL wait until that FILL has freed the slot.
  assign o_ar_request = (state_r == ST_MISS) && !data_ready_r && !issued_r && !(|hazard_r) &&
      !fb_busy_r;
  assign o_fill_request = (state_r == ST_FILLQ) && !(|hazard_r) && !fb_busy_r;
  assign o_is_probe = state_r == ST_PROBE;
  assign o_replay_request = ((state_r == ST_WAIT) && wake_r && !issued_r) ||
      ((state_r == ST_PROBE) && !issued_r && i_walking);
  assign o_release_request = state_r == ST_RELEASE;

  assign o_head_error = head_error_r;

  // next target in arrival order
  assign o_serve_request = ((state_r == ST_READY) && (served_r < count_r)) || (state_r == ST_HELD);
  assign o_last = (state_r == ST_HELD) || (served_r + 1'b1 == count_r);

  assign o_due = due_r;
  assign o_next_index = served_r[TARGET_BITS-1:0];
  assign o_next_ticket = next_ticket_r;
  assign o_retried = retried_r;
  assign o_loading = loading_r;
  assign o_fb_busy = fb_busy_r;

`ifndef SYNTHESIS
  a_dec_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_dec_on_entry == (i_dec_nxt.valid && (i_dec_nxt.entry == SELF))) &&
      (i_dec_kind == (DEC_KINDS'(i_dec_nxt.valid) << i_dec_nxt.kind)) &&
      (i_dec_replay == (i_dec_nxt.op == OP_REPLAY)) &&
      (i_dec_full_write == (i_dec_nxt.req.is_write && i_dec_nxt.req.full_line)) &&
      (i_dec_on_source == (i_dec_nxt.valid && (i_dec_nxt.src_entry == SELF))) &&
      (!i_dec_nxt.valid || (i_dec_on_pred == (i_dec_nxt.wait_pred == SELF))));
  a_alloc_from_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    on_entry && !replay && (i_dec_nxt.op == OP_NEW) &&
    ((i_dec_nxt.kind == DEC_MISS_ALLOC) || (i_dec_nxt.kind == DEC_WAIT) ||
     (i_dec_nxt.kind == DEC_HIT_HOLD) || (i_dec_nxt.kind == DEC_ERR_HOLD)) |-> state_r == ST_FREE);
  a_replay_from_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    on_source && replay |-> state_r == ST_WAIT && issued_r);
  a_merge_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    on_entry && (i_dec_nxt.kind == DEC_MISS_MERGE) |->
      live && (state_r != ST_FILLING) && (i_dec_nxt.target == count_r[TARGET_BITS-1:0]) &&
      (count_r < COUNT_BITS'(TARGETS)) && !(i_serve && fill_error_r && o_last) &&
      !i_fill_grant);
  a_fill_from_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    on_source && ((i_dec_nxt.kind == DEC_FILL) || (i_dec_nxt.kind == DEC_FILL_BYPASS) ||
                  (i_dec_nxt.kind == DEC_FILL_RETRY)) |-> state_r == ST_FILLING);
  a_fresh_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write |-> fresh == (COUNT_BITS'(i_write_index) == served_nxt) || o_waiting || o_free);
  a_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    loading_nxt == (advance && !fresh && (served_nxt < count_nxt)));
  a_probe_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    on_source && ((i_dec_nxt.kind == DEC_PROBE_HIT) || (i_dec_nxt.kind == DEC_PROBE_MISS)) |->
      state_r == ST_PROBE && issued_r);
  a_ar_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ar_grant |-> (state_r == ST_MISS) && !issued_r && (hazard_r == '0));
  a_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_check |-> stale_r && (((state_r == ST_MISS) && issued_r) || (state_r == ST_FILLQ)));
  a_read_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read_drop |-> (state_r == ST_MISS) && issued_r);
  a_fill_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_grant |-> (state_r == ST_FILLQ) && (hazard_r == '0));
  a_fill_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_done |-> (state_r == ST_MISS) && issued_r);
  a_fb_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fb_release |-> (state_r == ST_DRAIN) || fb_busy_r);
  a_fill_one_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    on_source && ((i_dec_nxt.kind == DEC_FILL) || (i_dec_nxt.kind == DEC_FILL_BYPASS)) |->
      !fb_busy_r);
  a_busy_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fb_busy_r |-> !o_ar_request && !o_fill_request && !i_ar_grant && !i_fill_grant &&
      !i_fill_done);
  a_serve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_serve |-> o_serve_request);
  a_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_grant |-> state_r == ST_RELEASE);
  a_served_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    live |-> (served_r <= count_r) && (count_r <= COUNT_BITS'(TARGETS)));
`endif

endmodule
