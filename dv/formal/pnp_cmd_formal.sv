// Command processor formal harness

module pnp_cmd_formal
  import pnp_pkg::*;
#(
    parameter int unsigned RING_LOG = 1,
    // Nonzero bounds every answer of the neighbours and checks the handover bound
    parameter int unsigned PROGRESS = 0,
    // A bounded neighbour answers within this many cycles
    parameter int unsigned ENV_WAIT = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_apb_psel,
    input logic i_apb_penable,
    input logic i_apb_pwrite,
    input logic [APB_AW-1:0] i_apb_paddr,
    input logic [APB_DW-1:0] i_apb_pwdata,
    input logic [APB_DW/8-1:0] i_apb_pstrb,
    input logic i_fetch_ready,
    input logic i_fetch_beat_valid,
    input logic [AXI_DW-1:0] i_fetch_beat_data,
    input logic i_fetch_beat_last,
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
    input logic i_seq_idle,
    input logic i_dma_idle,
    input logic i_dp_idle
);

  localparam int unsigned WAIT_W = 8;
  localparam int unsigned BEAT_CNT_W = $clog2(DESC_BEATS + 1);
  localparam int unsigned EVENT_WAIT_LSB = 3 * 32 + 16;

  // Older descriptors that a fenced one can wait for, each within the bound
  localparam int unsigned HAND_BOUND = 4 + ENV_WAIT * (DESC_BEATS + 2 ** RING_LOG);

  function automatic idx_t age(input idx_t idx, input idx_t base, input idx_t mask);
    return (idx - base) & mask;
  endfunction

  // Unit under proof
  logic [APB_DW-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic fetch_valid;
  addr_t fetch_addr;
  idx_t fetch_idx;
  logic desc_valid;
  desc_t desc;
  idx_t desc_idx;
  logic abort;
  logic drop_valid;
  idx_t drop_idx;
  idx_t cons_idx;
  idx_t ring_mask;
  logic clear;
  logic irq_done;
  logic irq_error;

  pnp_cmd u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_apb_psel(i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite(i_apb_pwrite),
      .i_apb_paddr(i_apb_paddr),
      .i_apb_pwdata(i_apb_pwdata),
      .i_apb_pstrb(i_apb_pstrb),
      .i_apb_pprot(3'b000),
      .o_apb_prdata(apb_prdata),
      .o_apb_pready(apb_pready),
      .o_apb_pslverr(apb_pslverr),
      .o_fetch_valid(fetch_valid),
      .o_fetch_addr(fetch_addr),
      .o_fetch_idx(fetch_idx),
      .i_fetch_ready(i_fetch_ready),
      .i_fetch_beat_valid(i_fetch_beat_valid),
      .i_fetch_beat_data(i_fetch_beat_data),
      .i_fetch_beat_last(i_fetch_beat_last),
      .o_desc_valid(desc_valid),
      .o_desc(desc),
      .o_desc_idx(desc_idx),
      .i_desc_ready(i_desc_ready),
      .i_desc_done_valid(i_desc_done_valid),
      .i_desc_done_idx(i_desc_done_idx),
      .i_inval_valid(i_inval_valid),
      .i_inval_idx(i_inval_idx),
      .i_inval_code(i_inval_code),
      .i_dma_err_valid(i_dma_err_valid),
      .i_dma_err_code(i_dma_err_code),
      .i_dma_err_idx(i_dma_err_idx),
      .i_dma_err_addr(i_dma_err_addr),
      .o_abort(abort),
      .o_drop_valid(drop_valid),
      .o_drop_idx(drop_idx),
      .o_cons_idx(cons_idx),
      .o_ring_mask(ring_mask),
      .o_clear(clear),
      .i_seq_idle(i_seq_idle),
      .i_dma_idle(i_dma_idle),
      .i_dp_idle(i_dp_idle),
      .i_mac_busy(1'b0),
      .i_stall_load(1'b0),
      .i_stall_store(1'b0),
      .i_stall_ar(1'b0),
      .i_stall_w(1'b0),
      .o_irq_done(irq_done),
      .o_irq_error(irq_error)
  );

  pnp_cmd_props #(
      .FLAG_LOG  (RING_LOG),
      .HAND_BOUND((PROGRESS != 0) ? HAND_BOUND : 0)
  ) u_props (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_apb_psel(i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite(i_apb_pwrite),
      .i_apb_paddr(i_apb_paddr),
      .i_apb_pwdata(i_apb_pwdata),
      .i_apb_pstrb(i_apb_pstrb),
      .o_apb_pready(apb_pready),
      .o_fetch_valid(fetch_valid),
      .o_fetch_idx(fetch_idx),
      .i_fetch_ready(i_fetch_ready),
      .o_desc_valid(desc_valid),
      .o_desc(desc),
      .o_desc_idx(desc_idx),
      .i_desc_ready(i_desc_ready),
      .i_inval_valid(i_inval_valid),
      .i_inval_idx(i_inval_idx),
      .i_dma_err_valid(i_dma_err_valid),
      .i_dma_err_idx(i_dma_err_idx),
      .o_abort(abort),
      .o_drop_valid(drop_valid),
      .o_drop_idx(drop_idx),
      .o_cons_idx(cons_idx),
      .o_ring_mask(ring_mask),
      .o_clear(clear),
      .o_irq_done(irq_done)
  );

  // Environment state
  // The proof starts from the declared value, so that reset is asserted in its first cycle
  /* verilator lint_off PROCASSINIT */
  logic init_r = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic setup_r;
  logic [APB_AW-1:0] setup_addr_r;
  logic setup_write_r;
  logic [APB_DW-1:0] setup_wdata_r;
  logic [APB_DW/8-1:0] setup_strb_r;
  idx_t prod_r;
  idx_t fetch_end_r;
  logic [BEAT_CNT_W-1:0] beats_left_r;
  idx_t head_r;
  logic [RING_LOG:0] outstanding_r;
  logic [WAIT_W-1:0] fetch_wait_r;
  logic [WAIT_W-1:0] beat_wait_r;
  logic [WAIT_W-1:0] offer_wait_r;
  logic [WAIT_W-1:0] done_wait_r;

  logic apb_write;
  logic wr_prod;
  logic wr_ring_size;
  logic fetch_accept;
  logic handover;

  assign apb_write = i_apb_psel && i_apb_penable && apb_pready && i_apb_pwrite;
  assign wr_prod = apb_write && ({i_apb_paddr[APB_AW-1:2], 2'b00} == REG_PROD_IDX);
  assign wr_ring_size = apb_write && ({i_apb_paddr[APB_AW-1:2], 2'b00} == REG_RING_SIZE);
  assign fetch_accept = fetch_valid && i_fetch_ready;
  assign handover = desc_valid && i_desc_ready;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      setup_r <= 1'b0;
      prod_r <= '0;
      fetch_end_r <= '0;
      beats_left_r <= '0;
      head_r <= '0;
      outstanding_r <= '0;
      fetch_wait_r <= '0;
      beat_wait_r <= '0;
      offer_wait_r <= '0;
      done_wait_r <= '0;
    end else begin
      setup_r <= i_apb_psel && !i_apb_penable;
      if (wr_prod) prod_r <= i_apb_pwdata[IDX_W-1:0] & ring_mask;

      // Fetch bursts in flight
      if (clear) fetch_end_r <= cons_idx;
      else if (fetch_accept) fetch_end_r <= (fetch_idx + 1'b1) & ring_mask;
      if (fetch_accept) beats_left_r <= BEAT_CNT_W'(DESC_BEATS);
      else if (i_fetch_beat_valid) beats_left_r <= beats_left_r - 1'b1;

      // Descriptors held by the tiler, completed in ring order
      if (clear) begin
        head_r <= cons_idx;
        outstanding_r <= '0;
      end else begin
        if (i_desc_done_valid) head_r <= (head_r + 1'b1) & ring_mask;
        outstanding_r <= outstanding_r + (RING_LOG + 1)'(handover) -
            (RING_LOG + 1)'(i_desc_done_valid);
      end

      // Cycles each neighbour has kept the unit waiting
      fetch_wait_r <= (fetch_valid && !i_fetch_ready) ? fetch_wait_r + 1'b1 : '0;
      beat_wait_r <= ((beats_left_r != 0) && !i_fetch_beat_valid) ? beat_wait_r + 1'b1 : '0;
      offer_wait_r <= (desc_valid && !i_desc_ready) ? offer_wait_r + 1'b1 : '0;
      done_wait_r <= ((outstanding_r != 0) && !i_desc_done_valid && !abort && !drop_valid) ?
          done_wait_r + 1'b1 : '0;
    end
    if (i_apb_psel && !i_apb_penable) begin
      setup_addr_r  <= i_apb_paddr;
      setup_write_r <= i_apb_pwrite;
      setup_wdata_r <= i_apb_pwdata;
      setup_strb_r  <= i_apb_pstrb;
    end
  end

  // Legal behaviour of software and of the neighbours
  always_comb begin
    if (init_r) assume (!i_rst_n);

    // APB: an access phase follows each setup phase with the same fields
    assume (!i_apb_penable || i_apb_psel);
    assume (i_apb_penable == setup_r);
    assume (!i_apb_penable || (i_apb_paddr == setup_addr_r && i_apb_pwrite == setup_write_r &&
                               i_apb_pwdata == setup_wdata_r && i_apb_pstrb == setup_strb_r));

    // Software keeps one ring size and moves PROD_IDX forward without passing CONS_IDX
    assume (!wr_ring_size || (i_apb_pwdata[3:0] == 4'(RING_LOG) && i_apb_pstrb[0]));
    assume (!wr_prod || (i_apb_pstrb == '1 && (abort || age(
        i_apb_pwdata[IDX_W-1:0] & ring_mask, cons_idx, ring_mask
    ) >= age(
        prod_r, cons_idx, ring_mask
    ))));

    // Fetch port: four beats after each accepted request
    assume (!i_fetch_beat_valid || (beats_left_r != 0));
    assume (!i_fetch_beat_valid || (i_fetch_beat_last == (beats_left_r == 1)));
    assume (!i_dma_idle || (beats_left_r == 0));

    // Tiler: completions in ring order of handed descriptors, idle only with nothing live
    assume (!i_desc_done_valid || ((outstanding_r != 0) && (i_desc_done_idx == head_r)));
    assume (!i_seq_idle || (outstanding_r == 0) || abort || drop_valid);

    // Indices lie inside the ring
    assume ((i_dma_err_idx & ~ring_mask) == '0);
    assume ((i_inval_idx & ~ring_mask) == '0);
    assume ((i_desc_done_idx & ~ring_mask) == '0);

    // Errors belong to descriptors in flight
    assume (!i_dma_err_valid || (age(
        i_dma_err_idx, cons_idx, ring_mask
    ) < age(
        clear ? cons_idx : fetch_end_r, cons_idx, ring_mask
    )));
    assume (!i_inval_valid || (age(i_inval_idx, head_r, ring_mask) < idx_t'(outstanding_r)));

    // Bounded neighbours and descriptors without event waits
    if (PROGRESS != 0) begin
      assume (fetch_wait_r < WAIT_W'(ENV_WAIT));
      assume (beat_wait_r < WAIT_W'(ENV_WAIT));
      assume (offer_wait_r < WAIT_W'(ENV_WAIT));
      assume (done_wait_r < WAIT_W'(ENV_WAIT));
      assume (!(i_fetch_beat_valid && (beats_left_r == BEAT_CNT_W'(DESC_BEATS))) ||
              (i_fetch_beat_data[EVENT_WAIT_LSB+:8] == '0));
    end
  end

  // Invariants that close the induction. Each one is proved with the rest.
  localparam int unsigned FLAG_DEPTH = 8;
  localparam int unsigned FLAG_IRQ_BIT = 8;

  idx_t full_mask;
  logic in_flight_ok;
  logic [FLAG_DEPTH-1:0] flag_entry_ok;

  assign full_mask = idx_t'((1 << RING_LOG) - 1);
  assign in_flight_ok = !u_dut.err_active_r || u_dut.halted_r || (age(
      u_dut.err_index_r, cons_idx, ring_mask
  ) < age(
      u_dut.fetch_idx_r, cons_idx, ring_mask
  ));

  for (genvar k = 0; k < FLAG_DEPTH; k++) begin : g_flag
    logic [RING_LOG-1:0] flag_idx;
    assign flag_idx = RING_LOG'(cons_idx + idx_t'(k));
    assign flag_entry_ok[k] = (k >= int'(u_dut.u_flags.count_r)) ||
        (u_dut.u_flags.mem_r[(int'(u_dut.u_flags.rd_ptr_r) + k) % FLAG_DEPTH][FLAG_IRQ_BIT] ==
         u_props.irq_flag_r[flag_idx]);
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      // Software view of the registers
      assert (u_props.prod_r == u_dut.prod_idx_r && prod_r == u_dut.prod_idx_r);
      assert (u_props.enable_r == u_dut.enable_r);
      assert (u_props.irq_enable_r == u_dut.irq_enable_r);
      assert (ring_mask == '0 || ring_mask == full_mask);

      // Registered copies that drive the ports
      assert (u_dut.cons_idx_out_r == u_dut.cons_idx_r);
      assert (u_dut.irq_done_r == ((u_dut.irq_status_r[0] && u_dut.irq_enable_r[0]) ||
                                   (u_dut.irq_status_r[2] && u_dut.irq_enable_r[2])));
      assert (u_dut.irq_error_r == (u_dut.irq_status_r[1] && u_dut.irq_enable_r[1]));

      // Indices stay inside the ring
      assert ((cons_idx & ~ring_mask) == '0 && (u_dut.fetch_idx_r & ~ring_mask) == '0);
      assert ((u_dut.buf_idx_r & ~ring_mask) == '0 && (u_dut.err_index_r & ~ring_mask) == '0);
      assert ((u_props.hand_r & ~ring_mask) == '0 && (head_r & ~ring_mask) == '0);
      assert ((u_props.fetch_end_r & ~ring_mask) == '0 && (u_dut.prod_idx_r & ~ring_mask) == '0);

      // Fetch and hand-over positions
      assert (clear || (u_props.fetch_end_r == u_dut.fetch_idx_r && fetch_end_r == u_dut.fetch_idx_r));
      assert (clear || u_dut.buf_state_r == 3'd0 || u_dut.buf_idx_r == u_props.hand_r);
      assert (clear || u_dut.aborting_r || u_dut.err_active_r ||
              (u_dut.fetch_idx_r == ((u_dut.buf_state_r inside {3'd0, 3'd1}) ?
                                     u_props.hand_r : ((u_props.hand_r + 1'b1) & ring_mask))));
      assert (u_dut.aborting_r || age(
          u_dut.fetch_idx_r, cons_idx, ring_mask
      ) <= age(
          u_dut.prod_idx_r, cons_idx, ring_mask
      ));
      assert (u_dut.buf_state_r == 3'd0 || u_dut.aborting_r || u_dut.err_active_r || age(
          u_dut.buf_idx_r, cons_idx, ring_mask
      ) < age(
          u_dut.prod_idx_r, cons_idx, ring_mask
      ));
      assert (clear || age(
          u_props.hand_r, cons_idx, ring_mask
      ) <= age(
          u_dut.fetch_idx_r, cons_idx, ring_mask
      ));

      assert (!(u_dut.buf_state_r == 3'd4 && desc.fence) || (u_dut.buf_idx_r == cons_idx));

      // Fetch burst in flight
      assert ((u_dut.buf_state_r == 3'd2) == (beats_left_r != 0));
      assert ((u_dut.buf_state_r == 3'd2) ?
              (32'(u_dut.beat_r) + 32'(beats_left_r) == 32'(DESC_BEATS)) : (u_dut.beat_r == '0));
      assert (u_dut.buf_state_r inside {3'd0, 3'd1, 3'd2, 3'd3, 3'd4});

      // Descriptors held by the tiler and their flags
      assert (clear || 32'(u_dut.u_flags.count_r) == 32'(age(u_props.hand_r, cons_idx, ring_mask)));
      assert (clear || flag_entry_ok == '1);
      assert (u_dut.u_flags.count_r <= 4'(FLAG_DEPTH) && 32'(u_dut.u_flags.wr_ptr_r) ==
              (32'(u_dut.u_flags.rd_ptr_r) + 32'(u_dut.u_flags.count_r)) % FLAG_DEPTH);
      assert (clear || 32'(age(
          head_r, cons_idx, ring_mask
      )) + 32'(outstanding_r) == 32'(age(
          u_props.hand_r, cons_idx, ring_mask
      )));
      assert (clear || head_r == cons_idx || u_dut.aborting_r || u_dut.halted_r ||
              (u_dut.err_active_r && u_dut.err_index_r == cons_idx) ||
              (u_dut.dma_err_valid_r && u_dut.dma_err_idx_r == cons_idx) ||
              (u_dut.inval_valid_r && u_dut.inval_idx_r == cons_idx));

      // Error record
      assert (u_dut.halted_r == u_props.halted_now);
      assert (!u_dut.halted_r || (u_dut.err_active_r && u_dut.err_index_r == cons_idx));
      assert (!u_dut.halted_r || (u_dut.fetch_idx_r == cons_idx && u_dut.buf_state_r == 3'd0 &&
                                  u_dut.u_flags.count_r == '0 && (clear || u_props.hand_r == cons_idx)));
      assert (in_flight_ok);
      assert (u_props.dma_err_r == u_dut.dma_err_valid_r && u_props.inval_r == u_dut.inval_valid_r);
      assert (!u_dut.dma_err_valid_r || u_props.dma_err_idx_r == u_dut.dma_err_idx_r);
      assert (!u_dut.inval_valid_r || u_props.inval_idx_r == u_dut.inval_idx_r);
    end
  end

`ifdef FORMAL_COVER
  // Reach each case that the properties speak of, so that none holds vacuously
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      cover (handover && desc.fence && (u_props.past_cons_r != cons_idx));
      cover (u_props.cons_step && irq_done);
      cover (drop_valid && (drop_idx != cons_idx));
      cover (u_props.take && u_props.fail_r);
      cover (u_props.abort_done && (cons_idx != u_props.past_cons_r));
      cover (u_props.err_clear_go);
      cover (handover && (outstanding_r == 2));
    end
  end
`endif

  // Interrupt and read outputs are checked by the unit testbench
  logic unused_outputs;
  assign unused_outputs = ^{apb_prdata, apb_pslverr, fetch_addr, irq_error};

endmodule
