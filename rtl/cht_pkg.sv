// build selection, overridden per build with +define+
`ifndef CHT_CAPACITY_KIB
`define CHT_CAPACITY_KIB 2048
`endif
`ifndef CHT_R
`define CHT_R 4
`endif
`ifndef CHT_WAYS
`define CHT_WAYS 16
`endif
`ifndef CHT_MSHRS
`define CHT_MSHRS 32
`endif
`ifndef CHT_DOMAINS
`define CHT_DOMAINS 8
`endif

package cht_pkg;

  // every build uses a different subset of these constants
  /* verilator lint_off UNUSEDPARAM */

  // build configuration
  localparam int unsigned CAPACITY_KIB = `CHT_CAPACITY_KIB;
  localparam int unsigned R = `CHT_R;
  localparam int unsigned WAYS = `CHT_WAYS;
  localparam int unsigned MSHRS = `CHT_MSHRS;
  localparam int unsigned DOMAINS = `CHT_DOMAINS;

  // address geometry
  localparam int unsigned PA_BITS = 48;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned OFFSET_BITS = 6;
  localparam int unsigned LINE_ADDR_BITS = PA_BITS - OFFSET_BITS;
  localparam int unsigned SETS = (CAPACITY_KIB * 1024) / (LINE_BYTES * WAYS * R);
  localparam int unsigned INDEX_BITS = $clog2(SETS);
  localparam int unsigned TAG_BITS = LINE_ADDR_BITS - INDEX_BITS;
  localparam int unsigned BANK_BITS = (R > 1) ? $clog2(R) : 1;
  localparam int unsigned WAY_BITS = $clog2(WAYS);
  localparam int unsigned LINES = R * SETS * WAYS;
  localparam int unsigned SLOT_BITS = $clog2(LINES);

  // tag entry: {tag, epoch, owner}
  localparam int unsigned OWNER_BITS = 3;
  localparam int unsigned TAG_ENTRY_BITS = TAG_BITS + 1 + OWNER_BITS;
  localparam int unsigned TAG_ROW_BITS = WAYS * TAG_ENTRY_BITS;
  localparam int unsigned PLRU_BITS = WAYS - 1;
  localparam int unsigned STATE_ROW_BITS = 2 * WAYS + PLRU_BITS;

  // salted hash
  localparam int unsigned SALT_LEFT_BITS = 64;
  localparam int unsigned KS_BITS = INDEX_BITS + TAG_BITS - 1;
  localparam logic [63:0] SALT_LFSR_TAPS = 64'hD800_0000_0000_0000;
  localparam logic [31:0] CHOICE_LFSR_TAPS = 32'h8020_0003;
  localparam int unsigned CHOICE_STEPS = 8;

  // ports
  localparam int unsigned ID_BITS = 8;
  localparam int unsigned USER_BITS = 4;
  localparam int unsigned DOMAIN_BITS = $clog2(DOMAINS);
  localparam int unsigned DATA_BITS = 256;
  localparam int unsigned STRB_BITS = DATA_BITS / 8;
  localparam int unsigned LINE_BITS = 2 * DATA_BITS;
  localparam int unsigned LINE_STRB_BITS = 2 * STRB_BITS;
  localparam int unsigned APB_ADDR_BITS = 12;
  localparam int unsigned TRNG_BITS = 32;

  // queues and buffers
  localparam int unsigned MSHR_BITS = $clog2(MSHRS);
  localparam int unsigned TARGETS = 4;
  localparam int unsigned TARGET_BITS = $clog2(TARGETS);
  localparam int unsigned WB_ENTRIES = 8;
  localparam int unsigned WB_BITS = $clog2(WB_ENTRIES);
  localparam int unsigned WDB_SLOTS = MSHRS;
  localparam int unsigned WDB_BITS = $clog2(WDB_SLOTS);
  localparam int unsigned INGRESS_DEPTH = 4;
  localparam int unsigned RQ_LINES = 8;
  localparam int unsigned BQ_DEPTH = 8;
  localparam int unsigned DQ_DEPTH = 8;
  localparam int unsigned QUOTA_BITS = MSHR_BITS + 1;
  localparam int unsigned OCC_BITS = SLOT_BITS + 1;
  localparam int unsigned WEIGHT_BITS = 4;

  // per-ID order table, one partition per domain and one for erroneous requests
  localparam int unsigned ORDER_IDS = 4;
  localparam int unsigned ERR_IDS = 2;
  localparam int unsigned ERR_ALLOWANCE = 2;
  localparam int unsigned ORDER_SLOTS = DOMAINS * ORDER_IDS + ERR_IDS;
  localparam int unsigned ORDER_SLOT_BITS = $clog2(ORDER_SLOTS);
  localparam int unsigned SEQ_BITS = 8;
  localparam int unsigned ID_COUNT_BITS = 8;

  // walker
  localparam int unsigned WALK_STARVE_SLOTS = 16;

  /* verilator lint_on UNUSEDPARAM */

  typedef logic [LINE_ADDR_BITS-1:0] line_addr_t;
  typedef logic [TAG_BITS-1:0] tag_t;
  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [BANK_BITS-1:0] bank_t;
  typedef logic [WAY_BITS-1:0] way_t;
  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [ID_BITS-1:0] axi_id_t;
  typedef logic [OWNER_BITS-1:0] owner_t;
  typedef logic [MSHR_BITS-1:0] mshr_idx_t;
  typedef logic [TARGET_BITS-1:0] target_idx_t;
  typedef logic [WB_BITS-1:0] wb_idx_t;
  typedef logic [WDB_BITS-1:0] wdb_idx_t;
  typedef logic [ORDER_SLOT_BITS-1:0] order_slot_t;
  typedef logic [SEQ_BITS-1:0] seq_t;
  typedef logic [KS_BITS-1:0] keystream_t;
  typedef logic [WAYS-1:0] way_mask_t;
  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [LINE_STRB_BITS-1:0] line_strb_t;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'b00,
    BURST_INCR  = 2'b01,
    BURST_WRAP  = 2'b10
  } axi_burst_e;

  // stored tag entry
  typedef struct packed {
    tag_t   tag;
    logic   epoch;
    owner_t owner;
  } tag_entry_t;

  // epoch and owner of a stored entry, the fields read beyond the compare stage
  typedef struct packed {
    logic   epoch;
    owner_t owner;
  } tag_meta_t;

  // state bank row
  typedef struct packed {
    logic [WAYS-1:0]      valid;
    logic [WAYS-1:0]      dirty;
    logic [PLRU_BITS-1:0] plru;
  } state_row_t;

  // one upstream request as admitted
  typedef struct packed {
    logic        is_write;
    logic        is_error;
    line_addr_t  line;
    logic        first_half;
    logic [7:0]  len;
    logic        full_line;
    axi_id_t     id;
    owner_t      domain;
    wdb_idx_t    wdb_slot;
    order_slot_t order_slot;
  } req_t;

  // request fields kept in the ingress queue RAM
  typedef struct packed {
    line_addr_t line;
    logic       first_half;
    logic [7:0] len;
    owner_t     domain;
  } ingress_data_t;

  // order ticket, the slot of the request's ID and its place in that ID's order
  typedef struct packed {
    order_slot_t slot;
    seq_t        seq;
  } ticket_t;

  typedef enum logic [2:0] {
    OP_NONE,
    OP_NEW,
    OP_REPLAY,
    OP_FILL,
    OP_PROBE_OLD,
    OP_WALK
  } op_e;

  // op as carried down the tag pipeline
  typedef struct packed {
    op_e       op;
    req_t      req;
    mshr_idx_t entry;
    ticket_t   ticket;
    logic      fill_dirty;
    logic      fill_error;
    bank_t     walk_bank;
    index_t    walk_set;
  } op_t;

  // MSHR requests for FILL, REPLAY and PROBE_OLD slots
  typedef struct packed {
    mshr_idx_t entry;
    req_t      req;
    ticket_t   ticket;
    logic      fill_dirty;
    logic      retried;
  } mshr_op_t;

  typedef enum logic [3:0] {
    DEC_NONE,
    DEC_HIT,
    DEC_HIT_HOLD,
    DEC_MISS_ALLOC,
    DEC_MISS_MERGE,
    DEC_WAIT,
    DEC_ERR,
    DEC_ERR_HOLD,
    DEC_FILL,
    DEC_FILL_BYPASS,
    DEC_PROBE_HIT,
    DEC_PROBE_MISS,
    DEC_WALK,
    DEC_FILL_RETRY
  } dec_e;

  // decision of one op, made at the decide stage
  typedef struct packed {
    logic        valid;
    dec_e        kind;
    op_e         op;
    req_t        req;
    mshr_idx_t   entry;
    mshr_idx_t   src_entry;
    target_idx_t target;
    mshr_idx_t   wait_pred;
    logic        wait_on_wait;
    ticket_t     ticket;
    logic        first;
    logic        hit;
    bank_t       bank;
    index_t      set;
    way_t        way;
    logic        line_dirty;
    owner_t      line_owner;
    logic        victim_valid;
    logic        victim_dirty;
    tag_entry_t  victim;
    logic        walk_clean;
  } dec_t;

  // MSHR file view of the line and order slot of the op at the decide stage
  typedef struct packed {
    logic        line_hit;
    mshr_idx_t   line_entry;
    logic        line_accepts;
    target_idx_t line_next_target;
    logic        wait_hit;
    mshr_idx_t   wait_tail;
    ticket_t     next_ticket;
    logic        due;
    mshr_idx_t   free_entry;
  } mshr_view_t;

  // outcome class of the op at the decide stage, registered with its early decision
  typedef struct packed {
    logic is_new;
    logic new_error;
    logic new_fresh;
    logic lookup_hit;
    logic lookup_miss;
  } dec_class_t;

  // request as kept in an MSHR target slot, the line is the entry's
  typedef struct packed {
    logic       is_write;
    logic       is_error;
    logic       first_half;
    logic [7:0] len;
    logic       full_line;
    axi_id_t    id;
    owner_t     domain;
    wdb_idx_t   wdb_slot;
    ticket_t    ticket;
  } mshr_target_t;

  // head row, target 0 with the entry's line
  typedef struct packed {
    line_addr_t   line;
    mshr_target_t target;
  } mshr_head_t;

  // order ticket of a target with its direction
  typedef struct packed {
    logic    is_write;
    ticket_t ticket;
  } target_ticket_t;

  typedef enum logic [2:0] {
    MCMD_SERVE_READ,
    MCMD_SERVE_WRITE,
    MCMD_PUSH_B,
    MCMD_PUSH_ERR
  } mcmd_e;

  // MSHR command to the data path, served from the fill buffer
  typedef struct packed {
    mcmd_e     kind;
    mshr_idx_t entry;
    req_t      req;
    logic      error;
    logic      last;
  } mcmd_t;

  // response pushed into the upstream R or B queue
  typedef struct packed {
    logic       is_b;
    axi_id_t    id;
    axi_resp_e  resp;
    logic [7:0] len;
    logic       first_half;
    line_data_t data;
  } rsp_t;

  // salts as the hashers use them, per epoch value and bank
  typedef struct packed {
    keystream_t ks;
    index_t     salt_right;
  } salt_t;

  // Final decision from the registered early decision and the MSHR view. The tag pipeline, the
  // MSHR file and the data path each form it from their own copies, so that none of them waits
  // for another unit's decision in the same cycle.
  function automatic dec_t dec_final(input logic valid, input dec_t pre, input dec_class_t cls,
                                     input mshr_view_t view);
    dec_t dec;
    logic wait_new;
    logic merge;
    wait_new         = cls.new_fresh && view.wait_hit;
    merge            = cls.lookup_miss && !wait_new && view.line_hit && view.line_accepts;
    dec              = pre;
    dec.valid        = valid;
    dec.target       = view.line_next_target;
    dec.wait_pred    = wait_new ? view.wait_tail : view.line_entry;
    dec.wait_on_wait = wait_new;
    if (cls.is_new) begin
      dec.ticket = view.next_ticket;
    end
    if (merge) begin
      dec.entry = view.line_entry;
    end else if (cls.is_new) begin
      dec.entry = view.free_entry;
    end
    if (cls.new_error) begin
      dec.kind = view.due ? DEC_ERR : DEC_ERR_HOLD;
    end else if (wait_new) begin
      dec.kind = DEC_WAIT;
    end else if (cls.lookup_hit) begin
      dec.kind = view.due ? DEC_HIT : DEC_HIT_HOLD;
    end else if (cls.lookup_miss) begin
      if (!view.line_hit) begin
        dec.kind = DEC_MISS_ALLOC;
      end else if (view.line_accepts) begin
        dec.kind = DEC_MISS_MERGE;
      end else begin
        dec.kind = DEC_WAIT;
      end
    end
    return dec;
  endfunction

  function automatic slot_t slot_of(input bank_t bank, input index_t set, input way_t way);
    return slot_t'({bank, set, way});
  endfunction

  // toeplitz hash, H[b] = xor over j of tag[j] & ks[j - b + INDEX_BITS - 1]
  function automatic index_t toeplitz(input tag_t tag, input keystream_t ks);
    index_t h;
    h = '0;
    for (int b = 0; b < INDEX_BITS; b++) begin
      for (int j = 0; j < TAG_BITS; j++) begin
        h[b] = h[b] ^ (tag[j] & ks[j-b+INDEX_BITS-1]);
      end
    end
    return h;
  endfunction

  // tree-PLRU in heap order, a node bit of 1 points the next victim to the right half
  function automatic logic [PLRU_BITS-1:0] plru_touch(input logic [PLRU_BITS-1:0] plru,
                                                      input way_t way);
    logic [PLRU_BITS-1:0] next;
    int unsigned node;
    next = plru;
    node = 0;
    for (int level = 0; level < WAY_BITS; level++) begin
      next[node] = ~way[WAY_BITS-1-level];
      node = 2 * node + 1 + int'(way[WAY_BITS-1-level]);
    end
    return next;
  endfunction

  // victim among eligible ways, the preferred half is left when it holds no eligible way
  function automatic way_t plru_victim(input logic [PLRU_BITS-1:0] plru, input way_mask_t eligible);
    way_t        way;
    int unsigned node;
    int unsigned low;
    int unsigned span;
    logic        left_ok;
    logic        right_ok;
    logic        go_right;
    way  = '0;
    node = 0;
    low  = 0;
    span = WAYS;
    for (int level = 0; level < WAY_BITS; level++) begin
      span                  = span >> 1;
      left_ok               = |((eligible >> low) & way_mask_t'((1 << span) - 1));
      right_ok              = |((eligible >> (low + span)) & way_mask_t'((1 << span) - 1));
      go_right              = (plru[node] && right_ok) || !left_ok;
      way[WAY_BITS-1-level] = go_right;
      low                   = go_right ? low + span : low;
      node                  = 2 * node + 1 + int'(go_right);
    end
    return way;
  endfunction

  // lowest set bit
  function automatic way_t first_way(input way_mask_t mask);
    way_t way;
    way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (mask[w]) begin
        way = way_t'(w);
      end
    end
    return way;
  endfunction

endpackage
