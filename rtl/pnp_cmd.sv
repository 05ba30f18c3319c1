// Command processor

module pnp_cmd
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_apb_psel,
    input logic i_apb_penable,
    input logic i_apb_pwrite,
    input logic [APB_AW-1:0] i_apb_paddr,
    input logic [APB_DW-1:0] i_apb_pwdata,
    input logic [APB_DW/8-1:0] i_apb_pstrb,
    input logic [2:0] i_apb_pprot,
    output logic [APB_DW-1:0] o_apb_prdata,
    output logic o_apb_pready,
    output logic o_apb_pslverr,
    output logic o_fetch_valid,
    output addr_t o_fetch_addr,
    output idx_t o_fetch_idx,
    input logic i_fetch_ready,
    input logic i_fetch_beat_valid,
    input logic [AXI_DW-1:0] i_fetch_beat_data,
    input logic i_fetch_beat_last,
    output logic o_desc_valid,
    output desc_t o_desc,
    output idx_t o_desc_idx,
    input logic i_desc_ready,
    input logic i_desc_done_valid,
    input idx_t i_desc_done_idx,
    input logic i_inval_valid,
    input idx_t i_inval_idx,
    input inval_e i_inval_code,
    input logic i_dma_err_valid,
    input err_code_e i_dma_err_code,
    input idx_t i_dma_err_idx,
    input addr_t i_dma_err_addr,
    output logic o_abort,
    output logic o_drop_valid,
    output idx_t o_drop_idx,
    output idx_t o_cons_idx,
    output idx_t o_ring_mask,
    output logic o_clear,
    input logic i_seq_idle,
    input logic i_dma_idle,
    input logic i_dp_idle,
    input logic i_mac_busy,
    input logic i_stall_load,
    input logic i_stall_store,
    input logic i_stall_ar,
    input logic i_stall_w,
    output logic o_irq_done,
    output logic o_irq_error
);

  // Sizes
  localparam int unsigned EVENTS = 8;
  localparam int unsigned IRQS = 3;
  localparam int unsigned FLAG_DEPTH = 8;
  localparam int unsigned RING_LOG_W = 4;
  localparam int unsigned RING_LOG_MAX = IDX_W;
  localparam int unsigned RING_ALIGN = $clog2(DESC_BYTES);
  localparam int unsigned BASE_W = AXI_AW - RING_ALIGN;
  localparam int unsigned BASE_HIGH_W = BASE_W - IDX_W;
  localparam int unsigned BEAT_W = $clog2(DESC_BEATS);
  localparam int unsigned STALLS = 4;
  localparam int unsigned STRB_W = APB_DW / 8;

  // Register fields
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned CTRL_ERR_CLEAR = 2;
  localparam int unsigned CTRL_CNT_CLEAR = 3;
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_ABORT_DONE = 2;
  localparam int unsigned STALL_LOAD = 0;
  localparam int unsigned STALL_STORE = 1;
  localparam int unsigned STALL_AR = 2;
  localparam int unsigned STALL_W = 3;

  typedef enum logic [2:0] {
    BUF_EMPTY   = 3'd0,
    BUF_REQUEST = 3'd1,
    BUF_FILL    = 3'd2,
    BUF_WAIT    = 3'd3,
    BUF_OFFER   = 3'd4
  } buf_state_e;

  // In-flight descriptor flags
  typedef struct packed {
    logic irq;
    logic [EVENTS-1:0] event_set;
  } flags_t;

  // Ring arithmetic
  function automatic idx_t ring_age(input idx_t idx, input idx_t cons, input idx_t mask);
    return (idx - cons) & mask;
  endfunction

  // Add the index to the low base bits and take the upper bits from a precomputed
  // increment, which keeps a 33-bit adder off the path.
  function automatic addr_t ring_addr(input logic [BASE_W-1:0] base,
                                      input logic [BASE_HIGH_W-1:0] base_high_inc, input idx_t idx);
    logic [IDX_W:0] low;
    logic [BASE_HIGH_W-1:0] high;
    low  = {1'b0, base[IDX_W-1:0]} + {1'b0, idx};
    high = low[IDX_W] ? base_high_inc : base[BASE_W-1:IDX_W];
    return {high, low[IDX_W-1:0], RING_ALIGN'(0)};
  endfunction

  function automatic logic [APB_DW-1:0] apb_merge(
      input logic [APB_DW-1:0] old, input logic [APB_DW-1:0] data, input logic [STRB_W-1:0] strb);
    logic [APB_DW-1:0] merged;
    for (int b = 0; b < STRB_W; b++) begin
      merged[b*8+:8] = strb[b] ? data[b*8+:8] : old[b*8+:8];
    end
    return merged;
  endfunction

  // APB state
  logic apb_ready_r;
  logic apb_access;
  logic apb_wr;
  logic apb_setup_rd;
  logic apb_mapped;
  logic [APB_AW-1:0] apb_addr;
  logic [APB_DW-1:0] apb_rdata;
  logic [APB_DW-1:0] apb_prdata_r;
  logic apb_slverr_r;

  // Programmed state
  logic enable_r;
  logic [BASE_W-1:0] ring_base_r;
  logic [BASE_HIGH_W-1:0] ring_base_inc_r;
  logic [RING_LOG_W-1:0] ring_log_r;
  idx_t ring_mask_r;
  idx_t prod_idx_r;
  idx_t prod_idx_nxt;
  logic [IRQS-1:0] irq_status_r;
  logic [IRQS-1:0] irq_enable_r;
  logic [IRQS-1:0] irq_set;
  logic [IRQS-1:0] irq_w1c;
  logic [IRQS-1:0] irq_status_nxt;
  logic [IRQS-1:0] irq_enable_nxt;
  logic irq_done_r;
  logic irq_error_r;
  logic [EVENTS-1:0] event_r;
  logic [EVENTS-1:0] event_sw_set;
  logic [EVENTS-1:0] event_sw_clr;
  logic [EVENTS-1:0] event_hw_set;
  logic [EVENTS-1:0] event_consumed;

  // Register writes
  logic wr_ctrl;
  logic wr_ring_base_lo;
  logic wr_ring_base_hi;
  logic wr_ring_size;
  logic wr_prod_idx;
  logic wr_irq_status;
  logic wr_irq_enable;
  logic wr_event_set;
  logic wr_event_clr;
  logic ring_locked;
  logic [APB_DW-1:0] base_lo_merged;
  logic [APB_DW-1:0] base_hi_merged;
  logic [APB_DW-1:0] prod_merged;
  logic abort_request;
  logic abort_start;
  logic err_clear_go;
  logic cnt_clear;
  logic rd_cycle_lo;
  logic rd_mac_busy_lo;

  // Ring progress
  idx_t cons_idx_r;
  // Keep a copy of the consumer index for the port alone, so that the index's own
  // readers do not load the sequencer's input
  (* dont_touch = "true" *) idx_t cons_idx_out_r;
  idx_t fetch_idx_r;
  buf_state_e buf_state_r;
  idx_t buf_idx_r;
  addr_t fetch_addr_r;
  logic [BEAT_W-1:0] beat_r;
  logic [DESC_BEATS-1:0][AXI_DW-1:0] raw_r;
  desc_t buf_desc;
  logic fetch_go;
  logic fetch_accept;
  logic fence_ok;
  logic error_pending;
  logic event_ok;
  logic start_ok;
  logic handover;
  logic buf_drop;
  logic done_ok;
  logic done_blocked;
  flags_t flag_in;
  flags_t flag_head;
  logic flag_empty;
  logic flag_full;

  // Error, abort and halt control
  logic dma_err_valid_r;
  err_code_e dma_err_code_r;
  idx_t dma_err_idx_r;
  addr_t dma_err_addr_r;
  logic inval_valid_r;
  idx_t inval_idx_r;
  inval_e inval_code_r;
  idx_t age_dma;
  idx_t age_inval;
  idx_t age_recorded;
  idx_t age_fetch;
  logic dma_live;
  logic inval_live;
  logic pick_dma;
  logic pick_valid;
  idx_t pick_age;
  logic err_take;
  logic err_active_r;
  err_code_e err_code_r;
  logic [7:0] err_check_r;
  idx_t err_index_r;
  addr_t err_addr_r;
  logic halted_r;
  logic aborting_r;
  logic abort_settle_r;
  logic abort_end;
  logic halt_now;
  logic all_idle;
  logic all_idle_r;
  logic units_idle;
  logic dp_idle_r;
  logic busy_r;
  logic busy_nxt;
  logic clear_r;

  // Counters
  logic [APB_DW-1:0] cycle_lo;
  logic [APB_DW-1:0] cycle_hi;
  logic [APB_DW-1:0] mac_busy_lo;
  logic [APB_DW-1:0] mac_busy_hi;
  logic [STALLS-1:0] stall_in;
  logic [STALLS-1:0][APB_DW-1:0] stall_count;

  // APB access decode

  assign apb_addr = {i_apb_paddr[APB_AW-1:2], 2'b00};
  assign apb_access = i_apb_psel && i_apb_penable && apb_ready_r;
  assign apb_wr = apb_access && i_apb_pwrite && apb_mapped;

  // Decode reads in the setup phase and answer from a register in the access phase,
  // to keep the read multiplexer off the port. A read returns the setup cycle's value.
  assign apb_setup_rd = i_apb_psel && !i_apb_pwrite && !apb_access;

  always_comb begin
    case (apb_addr)
      REG_ID, REG_CTRL, REG_STATUS, REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE,
      REG_PROD_IDX, REG_CONS_IDX, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_EVENT, REG_EVENT_SET,
      REG_EVENT_CLR, REG_ERR_CODE, REG_ERR_INDEX, REG_ERR_ADDR_LO, REG_ERR_ADDR_HI,
      REG_CYCLE_LO, REG_CYCLE_HI, REG_MAC_BUSY_LO, REG_MAC_BUSY_HI, REG_STALL_LOAD,
      REG_STALL_STORE, REG_STALL_AR, REG_STALL_W:
      apb_mapped = 1'b1;
      default: apb_mapped = 1'b0;
    endcase
  end

  // Decode writes
  assign wr_ctrl = apb_wr && (apb_addr == REG_CTRL) && i_apb_pstrb[0];
  assign wr_ring_base_lo = apb_wr && (apb_addr == REG_RING_BASE_LO) && !ring_locked;
  assign wr_ring_base_hi = apb_wr && (apb_addr == REG_RING_BASE_HI) && !ring_locked;
  assign wr_ring_size = apb_wr && (apb_addr == REG_RING_SIZE) && !ring_locked && i_apb_pstrb[0];
  assign wr_prod_idx = apb_wr && (apb_addr == REG_PROD_IDX);
  assign wr_irq_status = apb_wr && (apb_addr == REG_IRQ_STATUS) && i_apb_pstrb[0];
  assign wr_irq_enable = apb_wr && (apb_addr == REG_IRQ_ENABLE) && i_apb_pstrb[0];
  assign wr_event_set = apb_wr && (apb_addr == REG_EVENT_SET) && i_apb_pstrb[0];
  assign wr_event_clr = apb_wr && (apb_addr == REG_EVENT_CLR) && i_apb_pstrb[0];
  assign ring_locked = enable_r || busy_r;

  assign rd_cycle_lo = apb_setup_rd && (apb_addr == REG_CYCLE_LO);
  assign rd_mac_busy_lo = apb_setup_rd && (apb_addr == REG_MAC_BUSY_LO);

  // Decode control bits
  assign abort_request = wr_ctrl && i_apb_pwdata[CTRL_ABORT];
  assign abort_start = abort_request && !aborting_r;
  assign err_clear_go = wr_ctrl && i_apb_pwdata[CTRL_ERR_CLEAR] && halted_r && !abort_request;
  assign cnt_clear = wr_ctrl && i_apb_pwdata[CTRL_CNT_CLEAR];

  // Merge strobed bytes
  assign base_lo_merged = apb_merge(
      {ring_base_r[APB_DW-RING_ALIGN-1:0], RING_ALIGN'(0)}, i_apb_pwdata, i_apb_pstrb
  );
  assign base_hi_merged = apb_merge(
      APB_DW'(ring_base_r[BASE_W-1:APB_DW-RING_ALIGN]), i_apb_pwdata, i_apb_pstrb
  );
  assign prod_merged = apb_merge(APB_DW'(prod_idx_r), i_apb_pwdata, i_apb_pstrb);

  // Ignore unused bits
  logic unused_bits;
  assign unused_bits = ^{
    i_apb_paddr[1:0],
    i_apb_pprot,
    base_lo_merged[RING_ALIGN-1:0],
    base_hi_merged[APB_DW-1:AXI_AW-APB_DW],
    prod_merged[APB_DW-1:IDX_W]
  };

  // Programmed registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_ready_r <= 1'b0;
      enable_r <= 1'b0;
      ring_base_r <= '0;
      ring_base_inc_r <= BASE_HIGH_W'(1);
      ring_log_r <= '0;
      ring_mask_r <= '0;
      irq_enable_r <= '0;
    end else begin
      apb_ready_r <= 1'b1;
      ring_base_inc_r <= ring_base_r[BASE_W-1:IDX_W] + 1'b1;
      if (wr_ctrl) begin
        enable_r <= i_apb_pwdata[CTRL_ENABLE];
      end
      if (wr_ring_base_lo) begin
        ring_base_r[APB_DW-RING_ALIGN-1:0] <= base_lo_merged[APB_DW-1:RING_ALIGN];
      end
      if (wr_ring_base_hi) begin
        ring_base_r[BASE_W-1:APB_DW-RING_ALIGN] <= base_hi_merged[AXI_AW-APB_DW-1:0];
      end
      if (wr_ring_size) begin
        if (i_apb_pwdata[RING_LOG_W-1:0] > RING_LOG_W'(RING_LOG_MAX)) begin
          ring_log_r  <= RING_LOG_W'(RING_LOG_MAX);
          ring_mask_r <= '1;
        end else begin
          ring_log_r  <= i_apb_pwdata[RING_LOG_W-1:0];
          ring_mask_r <= ~(idx_t'('1) << i_apb_pwdata[RING_LOG_W-1:0]);
        end
      end
      irq_enable_r <= irq_enable_nxt;
    end
  end

  // Mask the producer index
  always_comb begin
    prod_idx_nxt = prod_idx_r;
    if (wr_prod_idx) begin
      prod_idx_nxt = prod_merged[IDX_W-1:0] & ring_mask_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_idx_r <= '0;
    end else begin
      prod_idx_r <= prod_idx_nxt;
    end
  end

  // Descriptor fetch and hand-over

  assign buf_desc = desc_decode(raw_r);
  assign buf_drop = aborting_r || err_active_r;

  assign fetch_go = enable_r && !buf_drop && (fetch_idx_r != prod_idx_r);
  assign o_fetch_valid = (buf_state_r == BUF_REQUEST) && !buf_drop;
  assign fetch_accept = o_fetch_valid && i_fetch_ready;

  assign fence_ok = !buf_desc.fence || (cons_idx_r == buf_idx_r);
  assign event_ok = (event_r & buf_desc.event_wait) == buf_desc.event_wait;
  assign error_pending = i_dma_err_valid || i_inval_valid || dma_err_valid_r || inval_valid_r;

  // Hold back a start while an error is on its way to the record, because the
  // error can belong to the buffered descriptor
  assign start_ok = (buf_state_r == BUF_WAIT) && !buf_drop && !error_pending && fence_ok && event_ok
      && !flag_full;
  assign o_desc_valid = start_ok || ((buf_state_r == BUF_OFFER) && !buf_drop);
  assign handover = o_desc_valid && i_desc_ready;
  assign event_consumed = start_ok ? buf_desc.event_wait : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_state_r <= BUF_EMPTY;
      buf_idx_r <= '0;
      fetch_addr_r <= '0;
      beat_r <= '0;
    end else begin
      case (buf_state_r)
        BUF_EMPTY: begin
          if (fetch_go) begin
            buf_state_r <= BUF_REQUEST;
            buf_idx_r <= fetch_idx_r;
            fetch_addr_r <= ring_addr(ring_base_r, ring_base_inc_r, fetch_idx_r);
          end
        end
        BUF_REQUEST: begin
          if (buf_drop) begin
            buf_state_r <= BUF_EMPTY;
          end else if (i_fetch_ready) begin
            buf_state_r <= BUF_FILL;
          end
        end
        BUF_FILL: begin
          if (i_fetch_beat_valid && i_fetch_beat_last) begin
            buf_state_r <= buf_drop ? BUF_EMPTY : BUF_WAIT;
          end
        end
        BUF_WAIT: begin
          if (buf_drop || handover) begin
            buf_state_r <= BUF_EMPTY;
          end else if (start_ok) begin
            buf_state_r <= BUF_OFFER;
          end
        end
        BUF_OFFER: begin
          if (buf_drop || handover) begin
            buf_state_r <= BUF_EMPTY;
          end
        end
        default: buf_state_r <= BUF_EMPTY;
      endcase

      // Count beats in flight
      if ((buf_state_r == BUF_FILL) && i_fetch_beat_valid) begin
        beat_r <= i_fetch_beat_last ? '0 : beat_r + 1'b1;
      end
    end
  end

  // Collect beats, discarded fetches included
  always_ff @(posedge i_clk) begin
    if ((buf_state_r == BUF_FILL) && i_fetch_beat_valid) begin
      raw_r[beat_r] <= i_fetch_beat_data;
    end
  end

  assign o_fetch_addr = fetch_addr_r;
  assign o_fetch_idx = buf_idx_r;
  assign o_desc = buf_desc;
  assign o_desc_idx = buf_idx_r;

  // Fetch pointer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_idx_r <= '0;
    end else if (abort_end) begin
      fetch_idx_r <= prod_idx_nxt;
    end else if (halt_now) begin
      fetch_idx_r <= cons_idx_r;
    end else if (fetch_accept) begin
      fetch_idx_r <= (fetch_idx_r + 1'b1) & ring_mask_r;
    end
  end

  // Completion

  // Drop a completion of the recorded descriptor, or of one whose error arrives now or
  // waits in the error stage. Comparing with CONS_IDX alone is enough, because
  // completions come in ring order.
  assign done_blocked = aborting_r || halted_r
      || (err_active_r && (err_index_r == cons_idx_r))
      || (dma_err_valid_r && (dma_err_idx_r == cons_idx_r))
      || (inval_valid_r && (inval_idx_r == cons_idx_r))
      || (i_dma_err_valid && (i_dma_err_idx == cons_idx_r))
      || (i_inval_valid && (i_inval_idx == cons_idx_r));
  assign done_ok = i_desc_done_valid && !done_blocked && !flag_empty;

  assign flag_in.irq = buf_desc.irq;
  assign flag_in.event_set = buf_desc.event_set;

  pnp_fifo #(
      .WIDTH($bits(flags_t)),
      .DEPTH(FLAG_DEPTH)
  ) u_flags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(abort_end || halt_now),
      .i_push (handover),
      .i_data (flag_in),
      .i_pop  (done_ok),
      .o_data (flag_head),
      .o_empty(flag_empty),
      .o_full (flag_full),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cons_idx_r <= '0;
      cons_idx_out_r <= '0;
    end else if (abort_end) begin
      cons_idx_r <= prod_idx_nxt;
      cons_idx_out_r <= prod_idx_nxt;
    end else if (done_ok) begin
      cons_idx_r <= (cons_idx_r + 1'b1) & ring_mask_r;
      cons_idx_out_r <= (cons_idx_r + 1'b1) & ring_mask_r;
    end
  end

  // Events
  assign event_sw_set = wr_event_set ? i_apb_pwdata[EVENTS-1:0] : '0;
  assign event_sw_clr = wr_event_clr ? i_apb_pwdata[EVENTS-1:0] : '0;
  assign event_hw_set = done_ok ? flag_head.event_set : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_r <= '0;
    end else begin
      event_r <= ((event_r & ~event_consumed) & ~event_sw_clr) | event_hw_set | event_sw_set;
    end
  end

  // Interrupt status
  assign irq_set[IRQ_DONE] = done_ok && flag_head.irq;
  assign irq_set[IRQ_ERROR] = halt_now;
  assign irq_set[IRQ_ABORT_DONE] = abort_end;
  assign irq_w1c = wr_irq_status ? i_apb_pwdata[IRQS-1:0] : '0;

  assign irq_status_nxt = (irq_status_r & ~irq_w1c) | irq_set;
  assign irq_enable_nxt = wr_irq_enable ? i_apb_pwdata[IRQS-1:0] : irq_enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
    end else begin
      irq_status_r <= irq_status_nxt;
    end
  end

  // Register the interrupt lines from the next status and enable, so that each matches
  // IRQ_STATUS and IRQ_ENABLE in every cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_done_r  <= 1'b0;
      irq_error_r <= 1'b0;
    end else begin
      irq_done_r <= (irq_status_nxt[IRQ_DONE] && irq_enable_nxt[IRQ_DONE])
          || (irq_status_nxt[IRQ_ABORT_DONE] && irq_enable_nxt[IRQ_ABORT_DONE]);
      irq_error_r <= irq_status_nxt[IRQ_ERROR] && irq_enable_nxt[IRQ_ERROR];
    end
  end

  assign o_irq_done  = irq_done_r;
  assign o_irq_error = irq_error_r;

  // Errors

  // Register both error ports
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dma_err_valid_r <= 1'b0;
      inval_valid_r   <= 1'b0;
    end else begin
      dma_err_valid_r <= i_dma_err_valid;
      inval_valid_r   <= i_inval_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    dma_err_code_r <= i_dma_err_code;
    dma_err_idx_r <= i_dma_err_idx;
    dma_err_addr_r <= i_dma_err_addr;
    inval_idx_r <= i_inval_idx;
    inval_code_r <= i_inval_code;
  end

  // Pick the older error, DMA first on a tie
  assign age_dma = ring_age(dma_err_idx_r, cons_idx_r, ring_mask_r);
  assign age_inval = ring_age(inval_idx_r, cons_idx_r, ring_mask_r);
  assign age_recorded = ring_age(err_index_r, cons_idx_r, ring_mask_r);
  assign age_fetch = ring_age(fetch_idx_r, cons_idx_r, ring_mask_r);
  assign dma_live = dma_err_valid_r && (age_dma < age_fetch);
  assign inval_live = inval_valid_r && (age_inval < age_fetch);
  assign pick_dma = dma_live && (!inval_live || (age_dma <= age_inval));
  assign pick_valid = dma_live || inval_live;
  assign pick_age = pick_dma ? age_dma : age_inval;

  // Record only the oldest failure
  assign err_take = pick_valid && !aborting_r && !halted_r
      && (!err_active_r || (pick_age < age_recorded));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_code_r  <= ERR_NONE;
      err_check_r <= '0;
      err_index_r <= '0;
      err_addr_r  <= '0;
    end else if (err_take) begin
      if (pick_dma) begin
        err_code_r  <= dma_err_code_r;
        err_check_r <= '0;
        err_index_r <= dma_err_idx_r;
        err_addr_r  <= dma_err_addr_r;
      end else begin
        err_code_r  <= ERR_INVALID;
        err_check_r <= inval_code_r;
        err_index_r <= inval_idx_r;
        err_addr_r  <= ring_addr(ring_base_r, ring_base_inc_r, inval_idx_r);
      end
    end
  end

  // Halt and abort

  // Take the datapath's idle a cycle late, because it arrives late and fans out through
  // the abort and halt ends. The datapath starts only on sequencer work, and the
  // sequencer is idle in both cycles checked.
  assign units_idle = i_seq_idle && i_dma_idle && i_dp_idle;
  assign all_idle = i_seq_idle && i_dma_idle && dp_idle_r;

  assign halt_now = err_active_r && !halted_r && !aborting_r && (cons_idx_r == err_index_r)
      && all_idle && all_idle_r && (buf_state_r == BUF_EMPTY)
      && !dma_err_valid_r && !inval_valid_r && !i_dma_err_valid && !i_inval_valid;

  assign abort_end = aborting_r && abort_settle_r && all_idle && all_idle_r
      && (buf_state_r == BUF_EMPTY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_active_r <= 1'b0;
      halted_r <= 1'b0;
      aborting_r <= 1'b0;
      abort_settle_r <= 1'b0;
      all_idle_r <= 1'b0;
      dp_idle_r <= 1'b0;
      clear_r <= 1'b0;
    end else begin
      if (abort_end || err_clear_go) begin
        err_active_r <= 1'b0;
      end else if (err_take) begin
        err_active_r <= 1'b1;
      end

      if (abort_end || err_clear_go) begin
        halted_r <= 1'b0;
      end else if (halt_now) begin
        halted_r <= 1'b1;
      end

      if (abort_start) begin
        aborting_r <= 1'b1;
      end else if (abort_end) begin
        aborting_r <= 1'b0;
      end

      abort_settle_r <= aborting_r && !abort_end;
      all_idle_r <= all_idle;
      dp_idle_r <= i_dp_idle;
      clear_r <= abort_end || halt_now;
    end
  end

  assign o_abort = aborting_r;
  assign o_drop_valid = err_active_r;
  assign o_drop_idx = err_index_r;
  assign o_cons_idx = cons_idx_out_r;
  assign o_ring_mask = ring_mask_r;
  assign o_clear = clear_r;

  // Status and counters

  // Drop BUSY when an abort or halt ends, with the flag queue, so that it reads clear
  // once ABORT_DONE or ERROR is set
  assign busy_nxt = !(abort_end || halt_now) && (aborting_r || (buf_state_r != BUF_EMPTY)
      || !flag_empty || !units_idle || fetch_go);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else begin
      busy_r <= busy_nxt;
    end
  end

  pnp_cmd_count64 #(
      .HALF_W(APB_DW)
  ) u_cycle (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_inc(busy_r),
      .i_clear(cnt_clear),
      .i_capture(rd_cycle_lo),
      .o_lo(cycle_lo),
      .o_hi(cycle_hi)
  );

  pnp_cmd_count64 #(
      .HALF_W(APB_DW)
  ) u_mac_busy (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_inc(i_mac_busy),
      .i_clear(cnt_clear),
      .i_capture(rd_mac_busy_lo),
      .o_lo(mac_busy_lo),
      .o_hi(mac_busy_hi)
  );

  // Saturating stall counters
  assign stall_in[STALL_LOAD] = i_stall_load;
  assign stall_in[STALL_STORE] = i_stall_store;
  assign stall_in[STALL_AR] = i_stall_ar;
  assign stall_in[STALL_W] = i_stall_w;

  for (genvar s = 0; s < STALLS; s++) begin : g_stall
    pnp_cmd_satcount #(
        .WIDTH(APB_DW)
    ) u_stall (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_inc  (stall_in[s]),
        .i_clear(cnt_clear),
        .o_count(stall_count[s])
    );
  end

  // Read data

  always_comb begin
    apb_rdata = '0;
    case (apb_addr)
      REG_ID: apb_rdata = ID_VALUE;
      REG_CTRL: apb_rdata[CTRL_ENABLE] = enable_r;
      REG_STATUS: begin
        apb_rdata[0] = busy_r;
        apb_rdata[1] = halted_r;
        apb_rdata[2] = aborting_r;
        apb_rdata[3] = (buf_state_r == BUF_WAIT) && !fence_ok;
        apb_rdata[4] = (buf_state_r == BUF_WAIT) && fence_ok && !event_ok;
      end
      REG_RING_BASE_LO: apb_rdata = {ring_base_r[APB_DW-RING_ALIGN-1:0], RING_ALIGN'(0)};
      REG_RING_BASE_HI: apb_rdata = APB_DW'(ring_base_r[BASE_W-1:APB_DW-RING_ALIGN]);
      REG_RING_SIZE: apb_rdata = APB_DW'(ring_log_r);
      REG_PROD_IDX: apb_rdata = APB_DW'(prod_idx_r);
      REG_CONS_IDX: apb_rdata = APB_DW'(cons_idx_r);
      REG_IRQ_STATUS: apb_rdata = APB_DW'(irq_status_r);
      REG_IRQ_ENABLE: apb_rdata = APB_DW'(irq_enable_r);
      REG_EVENT: apb_rdata = APB_DW'(event_r);
      REG_ERR_CODE: apb_rdata = {16'h0, err_check_r, 4'h0, err_code_r};
      REG_ERR_INDEX: apb_rdata = APB_DW'(err_index_r);
      REG_ERR_ADDR_LO: apb_rdata = err_addr_r[APB_DW-1:0];
      REG_ERR_ADDR_HI: apb_rdata = APB_DW'(err_addr_r[AXI_AW-1:APB_DW]);
      REG_CYCLE_LO: apb_rdata = cycle_lo;
      REG_CYCLE_HI: apb_rdata = cycle_hi;
      REG_MAC_BUSY_LO: apb_rdata = mac_busy_lo;
      REG_MAC_BUSY_HI: apb_rdata = mac_busy_hi;
      REG_STALL_LOAD: apb_rdata = stall_count[STALL_LOAD];
      REG_STALL_STORE: apb_rdata = stall_count[STALL_STORE];
      REG_STALL_AR: apb_rdata = stall_count[STALL_AR];
      REG_STALL_W: apb_rdata = stall_count[STALL_W];
      default: apb_rdata = '0;
    endcase
  end

  // Register the read answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_prdata_r <= '0;
      apb_slverr_r <= 1'b0;
    end else begin
      apb_prdata_r <= apb_setup_rd ? apb_rdata : '0;
      apb_slverr_r <= i_apb_psel && !apb_access && !apb_mapped;
    end
  end

  // The top level holds PREADY low in the first reset cycle. The error flag is set only in
  // the cycle after a setup phase, which is the access phase because no access waits, so
  // PSLVERR comes straight from its register.
  assign o_apb_pready  = apb_ready_r;
  assign o_apb_pslverr = apb_slverr_r;
  assign o_apb_prdata  = apb_prdata_r;

  // Assertions

  // APB slave
  assert property (@(posedge i_clk) !i_rst_n |=> !o_apb_pready)
  else $error("pnp_cmd: PREADY high after a reset edge");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_apb_pslverr |-> i_apb_psel && i_apb_penable && o_apb_pready)
  else $error("pnp_cmd: PSLVERR outside an access phase");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_apb_psel && !i_apb_penable |=> o_apb_pready)
  else $error("pnp_cmd: wait state after a setup phase");

  // Check the fetch handshake
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_fetch_valid && !i_fetch_ready |=> o_fetch_valid || buf_drop)
  else $error("pnp_cmd: fetch request dropped before it was accepted");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_fetch_valid && !i_fetch_ready |=> $stable(
      o_fetch_addr
  ) && $stable(
      o_fetch_idx
  ))
  else $error("pnp_cmd: fetch request changed before it was accepted");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_fetch_beat_valid |-> buf_state_r == BUF_FILL)
  else $error("pnp_cmd: fetch beat without a fetch in flight");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_fetch_beat_valid && i_fetch_beat_last |-> beat_r == BEAT_W'(DESC_BEATS - 1))
  else $error("pnp_cmd: fetch burst is not four beats long");

  // Check the descriptor hand-over
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_desc_valid && !i_desc_ready |=> o_desc_valid || buf_drop)
  else $error("pnp_cmd: descriptor offer dropped before it was accepted");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_desc_valid && !i_desc_ready |=> $stable(
      o_desc_idx
  ))
  else $error("pnp_cmd: descriptor offer changed before it was accepted");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) handover |=> !o_desc_valid)
  else $error("pnp_cmd: two descriptors offered back to back");

  // Ring indices
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_ok |-> cons_idx_r != prod_idx_r)
  else $error("pnp_cmd: CONS_IDX passes PROD_IDX");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_accept |-> fetch_idx_r != prod_idx_r)
  else $error("pnp_cmd: fetch past PROD_IDX");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   done_ok |-> i_desc_done_idx == cons_idx_r)
  else $error("pnp_cmd: completion out of ring order");

  // Check dropped descriptors never complete
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   err_active_r && (cons_idx_r == err_index_r) && !abort_end
                   |=> cons_idx_r == $past(
      cons_idx_r
  ))
  else $error("pnp_cmd: dropped descriptor completed");

  // Abort and halt
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_clear |-> $past(units_idle))
  else $error("pnp_cmd: clear while a unit is busy");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) halted_r |-> err_active_r)
  else $error("pnp_cmd: halted without a recorded error");

endmodule
