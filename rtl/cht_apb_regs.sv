module cht_apb_regs
  import cht_pkg::*;
(
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_apb_psel,
    input  logic                                            i_apb_penable,
    input  logic                                            i_apb_pwrite,
    input  logic       [APB_ADDR_BITS-1:0]                  i_apb_paddr,
    // writable fields end below bit 16
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [             31:0]                  i_apb_pwdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [             31:0]                  o_apb_prdata,
    output logic                                            o_apb_pready,
    output logic                                            o_apb_pslverr,
    output way_mask_t  [      DOMAINS-1:0]                  o_way_mask,
    output logic       [      DOMAINS-1:0][   OCC_BITS-1:0] o_occ_cap,
    output logic       [      DOMAINS-1:0][ QUOTA_BITS-1:0] o_quota,
    output logic       [      DOMAINS-1:0][WEIGHT_BITS-1:0] o_weight,
    input  logic       [      DOMAINS-1:0][   OCC_BITS-1:0] i_occupancy,
    input  logic       [      DOMAINS-1:0][ QUOTA_BITS-1:0] i_in_use,
    // only the fields of a first decision are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  dec_t                                            i_dec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                            i_init_done,
    input  logic                                            i_epoch,
    input  logic                                            i_walking,
    output logic                                            o_rekey_start,
    input  logic                                            i_rekey_busy,
    input  logic                                            i_rekey_done,
    input  logic                                            i_wb_err_valid,
    input  line_addr_t                                      i_wb_err_line,
    output logic                                            o_irq
);

  localparam int unsigned WORD_BITS = 32;
  localparam int unsigned COUNT_BITS = 32;
  localparam int unsigned IRQ_BITS = 2;
  localparam int unsigned IRQ_REKEY_DONE = 0;
  localparam int unsigned IRQ_WB_ERROR = 1;
  localparam int unsigned SUM_BITS = QUOTA_BITS + $clog2(DOMAINS) + 1;
  localparam int unsigned DOMAIN_FIELD_BITS = 3;

  localparam logic [APB_ADDR_BITS-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_CONFIG = 12'h004;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_CMD = 12'h00C;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_WB_ERR_LOW = 12'h018;
  localparam logic [APB_ADDR_BITS-1:0] ADDR_WB_ERR_HIGH = 12'h01C;
  localparam logic [3:0] PAGE_DOMAIN = 4'h1;

  localparam logic [WORD_BITS-1:0] ID_VALUE = 32'h4348_4C01;
  localparam logic [WORD_BITS-1:0] CONFIG_VALUE = {
    8'(CAPACITY_KIB / 64), 4'(INDEX_BITS - 6), 4'(DOMAINS), 7'(MSHRS), 5'(WAYS), 4'($clog2(R))
  };

  localparam logic [QUOTA_BITS-1:0] QUOTA_RESET = QUOTA_BITS'(MSHRS / DOMAINS);
  localparam logic [OCC_BITS-1:0] CAP_RESET = OCC_BITS'(LINES);
  localparam logic [WEIGHT_BITS-1:0] WEIGHT_RESET = WEIGHT_BITS'(1);

  typedef enum logic [DOMAIN_FIELD_BITS-1:0] {
    FIELD_WAY_MASK,
    FIELD_OCC_CAP,
    FIELD_QUOTA,
    FIELD_WEIGHT,
    FIELD_OCCUPANCY,
    FIELD_HIT_COUNT,
    FIELD_MISS_COUNT,
    FIELD_IN_USE
  } domain_field_e;

  way_mask_t     [          DOMAINS-1:0]                  way_mask_r;
  logic          [          DOMAINS-1:0][   OCC_BITS-1:0] occ_cap_r;
  logic          [          DOMAINS-1:0][ QUOTA_BITS-1:0] quota_r;
  logic          [          DOMAINS-1:0][WEIGHT_BITS-1:0] weight_r;
  logic          [          DOMAINS-1:0][ COUNT_BITS-1:0] hit_r;
  logic          [          DOMAINS-1:0][ COUNT_BITS-1:0] miss_r;
  logic          [         IRQ_BITS-1:0]                  irq_status_r;
  logic          [         IRQ_BITS-1:0]                  irq_status_nxt;
  logic          [         IRQ_BITS-1:0]                  irq_enable_r;
  line_addr_t                                             wb_err_line_r;
  logic                                                   rekey_start_r;
  logic          [          DOMAINS-1:0][   OCC_BITS-1:0] occupancy_r;

  // access decode
  logic                                                   access;
  logic                                                   write;
  logic                                                   global_page;
  logic                                                   domain_page;
  logic          [DOMAIN_FIELD_BITS-1:0]                  domain_index;
  domain_field_e                                          field;
  logic          [          PA_BITS-1:0]                  wb_err_addr;

  assign access       = i_apb_psel && i_apb_penable;
  assign write        = access && i_apb_pwrite;
  assign global_page  = i_apb_paddr[APB_ADDR_BITS-1:8] == 4'h0;
  assign domain_page  = i_apb_paddr[APB_ADDR_BITS-1:8] == PAGE_DOMAIN && i_apb_paddr[1:0] == 2'b00;
  assign domain_index = i_apb_paddr[7:5];
  assign field        = domain_field_e'(i_apb_paddr[4:2]);
  assign wb_err_addr  = {wb_err_line_r, OFFSET_BITS'(0)};

  // global page
  logic [WORD_BITS-1:0] global_data;
  logic                 global_mapped;
  logic                 global_writable;

  always_comb begin
    global_data     = '0;
    global_mapped   = 1'b1;
    global_writable = 1'b0;
    unique case (i_apb_paddr[7:0])
      ADDR_ID[7:0]: global_data = ID_VALUE;
      ADDR_CONFIG[7:0]: global_data = CONFIG_VALUE;
      ADDR_STATUS[7:0]: global_data = WORD_BITS'({i_epoch, i_walking, i_rekey_busy, i_init_done});
      ADDR_CMD[7:0]: global_writable = 1'b1;
      ADDR_IRQ_STATUS[7:0]: begin
        global_data     = WORD_BITS'(irq_status_r);
        global_writable = 1'b1;
      end
      ADDR_IRQ_ENABLE[7:0]: begin
        global_data     = WORD_BITS'(irq_enable_r);
        global_writable = 1'b1;
      end
      ADDR_WB_ERR_LOW[7:0]: global_data = wb_err_addr[WORD_BITS-1:0];
      ADDR_WB_ERR_HIGH[7:0]: global_data = WORD_BITS'(wb_err_addr[PA_BITS-1:WORD_BITS]);
      default: global_mapped = 1'b0;
    endcase
  end

  // Occupancy counts are sampled before the read multiplexer, so the path from the tag
  // pipeline's counters to PRDATA stays inside this unit, and a read returns the value one cycle
  // old. The in-use counts are registers that take an admission two cycles after it, which is
  // already the value of the cycle before the access phase, so they are read directly.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupancy_r <= '0;
    end else begin
      occupancy_r <= i_occupancy;
    end
  end

  // domain page, one field of each domain first, then the domain
  logic   [  DOMAINS-1:0][WORD_BITS-1:0] field_data;
  logic   [  DOMAINS-1:0]                domain_select;
  logic   [WORD_BITS-1:0]                domain_data;
  logic                                  domain_hit;
  owner_t                                write_domain;
  logic                                  domain_writable;

  always_comb begin
    for (int d = 0; d < DOMAINS; d++) begin
      unique case (field)
        FIELD_WAY_MASK:   field_data[d] = WORD_BITS'(way_mask_r[d]);
        FIELD_OCC_CAP:    field_data[d] = WORD_BITS'(occ_cap_r[d]);
        FIELD_QUOTA:      field_data[d] = WORD_BITS'(quota_r[d]);
        FIELD_WEIGHT:     field_data[d] = WORD_BITS'(weight_r[d]);
        FIELD_OCCUPANCY:  field_data[d] = WORD_BITS'(occupancy_r[d]);
        FIELD_HIT_COUNT:  field_data[d] = hit_r[d];
        FIELD_MISS_COUNT: field_data[d] = miss_r[d];
        FIELD_IN_USE:     field_data[d] = WORD_BITS'(i_in_use[d]);
        default:          field_data[d] = '0;
      endcase
    end

    domain_data = '0;
    for (int d = 0; d < DOMAINS; d++) begin
      domain_select[d] = domain_index == DOMAIN_FIELD_BITS'(d);
      if (domain_select[d]) begin
        domain_data = field_data[d];
      end
    end
  end

  assign domain_hit      = domain_page && (int'(domain_index) < DOMAINS);
  assign write_domain    = owner_t'(domain_index);
  assign domain_writable = field inside {FIELD_WAY_MASK, FIELD_OCC_CAP, FIELD_QUOTA, FIELD_WEIGHT};

  // access checks
  logic                 mapped;
  logic                 writable;
  logic [WORD_BITS-1:0] read_data;

  assign mapped    = (global_page && global_mapped) || domain_hit;
  assign writable  = global_page ? global_writable : domain_writable;
  assign read_data = global_page ? global_data : domain_data;

  // room left for each quota by the others, ready before the access phase
  logic [SUM_BITS-1:0]               quota_total;
  logic [ DOMAINS-1:0][SUM_BITS-1:0] room_r;
  logic [ DOMAINS-1:0]               quota_over;

  always_comb begin
    quota_total = '0;
    for (int d = 0; d < DOMAINS; d++) begin
      quota_total = quota_total + SUM_BITS'(quota_r[d]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r <= {DOMAINS{SUM_BITS'(MSHRS - (DOMAINS - 1) * QUOTA_RESET)}};
    end else begin
      for (int d = 0; d < DOMAINS; d++) begin
        room_r[d] <= SUM_BITS'(MSHRS) - (quota_total - SUM_BITS'(quota_r[d]));
      end
    end
  end

  always_comb begin
    quota_over = '0;
    for (int d = 0; d < DOMAINS; d++) begin
      quota_over[d] = SUM_BITS'(i_apb_pwdata[QUOTA_BITS-1:0]) > room_r[d];
    end
  end

  // write checks
  logic cmd_write;
  logic start_request;
  logic start_refused;
  logic quota_write;
  logic quota_refused;
  logic error;
  logic write_ok;

  assign cmd_write     = global_page && i_apb_paddr == ADDR_CMD;
  assign start_request = cmd_write && i_apb_pwdata[0];
  assign start_refused = start_request && (i_rekey_busy || rekey_start_r || !i_init_done);
  assign quota_write   = domain_hit && field == FIELD_QUOTA;
  assign quota_refused = quota_write && |(quota_over & domain_select);
  assign error         = !mapped || (i_apb_pwrite && (!writable || start_refused || quota_refused));
  assign write_ok      = write && !error;

  // configuration registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      way_mask_r   <= '1;
      occ_cap_r    <= {DOMAINS{CAP_RESET}};
      quota_r      <= {DOMAINS{QUOTA_RESET}};
      weight_r     <= {DOMAINS{WEIGHT_RESET}};
      irq_enable_r <= '0;
    end else if (write_ok) begin
      for (int d = 0; d < DOMAINS; d++) begin
        if (domain_hit && write_domain == owner_t'(d)) begin
          unique case (field)
            FIELD_WAY_MASK: way_mask_r[d] <= i_apb_pwdata[WAYS-1:0];
            FIELD_OCC_CAP:  occ_cap_r[d] <= i_apb_pwdata[OCC_BITS-1:0];
            FIELD_QUOTA:    quota_r[d] <= i_apb_pwdata[QUOTA_BITS-1:0];
            FIELD_WEIGHT:   weight_r[d] <= i_apb_pwdata[WEIGHT_BITS-1:0];
            default:        ;
          endcase
        end
      end
      if (global_page && i_apb_paddr == ADDR_IRQ_ENABLE) begin
        irq_enable_r <= i_apb_pwdata[IRQ_BITS-1:0];
      end
    end
  end

  // interrupt status and writeback error capture
  logic [IRQ_BITS-1:0] irq_clear;
  logic [IRQ_BITS-1:0] irq_set;
  logic                capture;

  assign irq_clear = (write_ok && global_page && i_apb_paddr == ADDR_IRQ_STATUS) ?
      i_apb_pwdata[IRQ_BITS-1:0] : '0;
  always_comb begin
    irq_set                 = '0;
    irq_set[IRQ_REKEY_DONE] = i_rekey_done;
    irq_set[IRQ_WB_ERROR]   = i_wb_err_valid;
  end
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;
  assign capture = i_wb_err_valid && (!irq_status_r[IRQ_WB_ERROR] || irq_clear[IRQ_WB_ERROR]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r  <= '0;
      wb_err_line_r <= '0;
      rekey_start_r <= 1'b0;
    end else begin
      irq_status_r  <= irq_status_nxt;
      rekey_start_r <= write_ok && start_request;
      if (capture) begin
        wb_err_line_r <= i_wb_err_line;
      end
    end
  end

  // first decisions of new requests
  logic first_valid;
  logic first_hit;
  logic first_miss;

  assign first_valid = i_dec.valid && i_dec.op == OP_NEW && !i_dec.req.is_error;
  assign first_hit   = first_valid && i_dec.kind inside {DEC_HIT, DEC_HIT_HOLD};
  assign first_miss  = first_valid && i_dec.kind inside {DEC_MISS_ALLOC, DEC_MISS_MERGE, DEC_WAIT};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r  <= '0;
      miss_r <= '0;
    end else begin
      for (int d = 0; d < DOMAINS; d++) begin
        if (i_dec.req.domain == owner_t'(d)) begin
          if (first_hit) begin
            hit_r[d] <= hit_r[d] + COUNT_BITS'(1);
          end
          if (first_miss) begin
            miss_r[d] <= miss_r[d] + COUNT_BITS'(1);
          end
        end
      end
    end
  end

  // outputs
  assign o_apb_pready  = i_rst_n;
  assign o_apb_pslverr = access && error;
  assign o_apb_prdata  = (access && !i_apb_pwrite && mapped) ? read_data : '0;
  assign o_way_mask    = way_mask_r;
  assign o_occ_cap     = occ_cap_r;
  assign o_quota       = quota_r;
  assign o_weight      = weight_r;
  assign o_rekey_start = rekey_start_r;
  assign o_irq         = |(irq_status_r & irq_enable_r);

`ifndef SYNTHESIS
  logic [DOMAINS-1:0][SUM_BITS-1:0] quota_others;

  always_comb begin
    for (int d = 0; d < DOMAINS; d++) begin
      quota_others[d] = '0;
      for (int e = 0; e < DOMAINS; e++) begin
        if (e != d) begin
          quota_others[d] = quota_others[d] + SUM_BITS'(quota_r[e]);
        end
      end
    end
  end

  // the room registers lag the quotas by a cycle, which the setup phase of every transfer covers
  for (genvar d = 0; d < DOMAINS; d++) begin : g_room_check
    a_room_current :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access |-> room_r[d] == SUM_BITS'(MSHRS) - quota_others[d]);
  end
  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> $past(
      i_apb_psel && !i_apb_penable
  ));
  a_quota_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quota_total <= SUM_BITS'(MSHRS));
  a_start_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rekey_start |=> !o_rekey_start);
  a_start_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rekey_start |-> !i_rekey_busy && i_init_done);
  a_enable_before_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_penable |-> i_apb_psel);
  a_error_only_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_pslverr |-> access);
  a_write_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_apb_psel && !i_apb_penable |=> i_apb_penable && $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ));
  a_wb_error_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    irq_status_r[IRQ_WB_ERROR] && !irq_clear[IRQ_WB_ERROR] |=> irq_status_r[IRQ_WB_ERROR]);
`endif

endmodule
