// Command processor ordering properties

module pnp_cmd_props
  import pnp_pkg::*;
#(
    parameter int unsigned FLAG_LOG   = IDX_W,
    // Handover bound in cycles; zero leaves the progress property out
    parameter int unsigned HAND_BOUND = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_apb_psel,
    input logic i_apb_penable,
    input logic i_apb_pwrite,
    input logic [APB_AW-1:0] i_apb_paddr,
    input logic [APB_DW-1:0] i_apb_pwdata,
    input logic [APB_DW/8-1:0] i_apb_pstrb,
    input logic o_apb_pready,
    input logic o_fetch_valid,
    input idx_t o_fetch_idx,
    input logic i_fetch_ready,
    input logic o_desc_valid,
    input desc_t o_desc,
    input idx_t o_desc_idx,
    input logic i_desc_ready,
    input logic i_inval_valid,
    input idx_t i_inval_idx,
    input logic i_dma_err_valid,
    input idx_t i_dma_err_idx,
    input logic o_abort,
    input logic o_drop_valid,
    input idx_t o_drop_idx,
    input idx_t o_cons_idx,
    input idx_t o_ring_mask,
    input logic o_clear,
    input logic o_irq_done
);

  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned CTRL_ERR_CLEAR = 2;
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_ABORT_DONE = 2;
  localparam int unsigned FLAGS = 2 ** FLAG_LOG;
  localparam int unsigned WAIT_W = 16;

  function automatic idx_t age(input idx_t idx, input idx_t base, input idx_t mask);
    return (idx - base) & mask;
  endfunction

  // Register writes seen on the bus
  logic apb_write;
  logic [APB_AW-1:0] reg_addr;
  logic wr_ctrl;
  logic wr_prod;
  logic wr_irq_enable;
  logic [APB_DW-1:0] prod_merged;

  assign apb_write = i_apb_psel && i_apb_penable && o_apb_pready && i_apb_pwrite;
  assign reg_addr = {i_apb_paddr[APB_AW-1:2], 2'b00};
  assign wr_ctrl = apb_write && (reg_addr == REG_CTRL) && i_apb_pstrb[0];
  assign wr_prod = apb_write && (reg_addr == REG_PROD_IDX);
  assign wr_irq_enable = apb_write && (reg_addr == REG_IRQ_ENABLE) && i_apb_pstrb[0];

  // Byte address bits and fields other than the flags are not needed
  logic unused_bits;
  assign unused_bits = ^{i_apb_paddr[1:0], prod_merged[APB_DW-1:IDX_W], o_desc};

  // Handshakes
  logic handover;
  logic fetch_accept;
  assign handover = o_desc_valid && i_desc_ready;
  assign fetch_accept = o_fetch_valid && i_fetch_ready;

  // Previous cycle
  logic past_valid_r;
  logic past_abort_r;
  logic past_drop_valid_r;
  logic past_irq_done_r;
  idx_t past_cons_r;
  idx_t past_drop_idx_r;
  idx_t past_hand_r;
  logic [2:0] past_irq_enable_r;

  // Software view of the registers
  idx_t prod_r;
  logic enable_r;
  logic [2:0] irq_enable_r;

  // Ring positions
  idx_t hand_r;
  idx_t fetch_end_r;
  logic [FLAGS-1:0] irq_flag_r;

  // Errors seen at the ports, one stage behind
  logic dma_err_r;
  idx_t dma_err_idx_r;
  logic inval_r;
  idx_t inval_idx_r;
  logic fail_r;
  idx_t fail_idx_r;
  logic halted_r;
  logic [WAIT_W-1:0] wait_r;

  // Merge strobed bytes of a PROD_IDX write
  always_comb begin
    prod_merged = APB_DW'(prod_r);
    for (int b = 0; b < APB_DW / 8; b++) begin
      if (i_apb_pstrb[b]) prod_merged[b*8+:8] = i_apb_pwdata[b*8+:8];
    end
  end

  // Events of this cycle
  logic abort_done;
  logic halted_now;
  logic fail_now;
  logic err_clear_go;
  logic cons_moved;
  logic cons_step;
  logic dma_live;
  logic inval_live;
  logic pick_dma;
  idx_t pick_idx;
  logic take;
  logic pending;
  idx_t hand_now;
  idx_t fetch_end_now;

  assign abort_done = past_valid_r && past_abort_r && !o_abort;
  assign halted_now = (halted_r && !abort_done) || (o_clear && o_drop_valid);
  assign fail_now = fail_r && !abort_done;
  assign err_clear_go = wr_ctrl && i_apb_pwdata[CTRL_ERR_CLEAR] && !i_apb_pwdata[CTRL_ABORT] &&
      halted_now;
  assign cons_moved = past_valid_r && (o_cons_idx != past_cons_r);
  assign cons_step = cons_moved && !abort_done;

  // Nothing is in flight in the cycle after a clear
  assign hand_now = o_clear ? o_cons_idx : hand_r;
  assign fetch_end_now = o_clear ? o_cons_idx : fetch_end_r;

  // Keep the oldest failing descriptor that is in flight
  assign dma_live = dma_err_r && (age(
      dma_err_idx_r, o_cons_idx, o_ring_mask
  ) < age(
      fetch_end_now, o_cons_idx, o_ring_mask
  ));
  assign inval_live = inval_r && (age(
      inval_idx_r, o_cons_idx, o_ring_mask
  ) < age(
      fetch_end_now, o_cons_idx, o_ring_mask
  ));
  assign pick_dma = dma_live && (!inval_live || (age(
      dma_err_idx_r, o_cons_idx, o_ring_mask
  ) <= age(
      inval_idx_r, o_cons_idx, o_ring_mask
  )));
  assign pick_idx = pick_dma ? dma_err_idx_r : inval_idx_r;
  assign take = (dma_live || inval_live) && !o_abort && !halted_now && (!fail_now || (age(
      pick_idx, o_cons_idx, o_ring_mask
  ) < age(
      fail_idx_r, o_cons_idx, o_ring_mask
  )));

  // Work that software has queued and nothing holds back
  assign pending = enable_r && !o_abort && !o_drop_valid && (prod_r != hand_now);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      past_valid_r <= 1'b0;
      past_abort_r <= 1'b0;
      past_drop_valid_r <= 1'b0;
      past_irq_done_r <= 1'b0;
      past_cons_r <= '0;
      past_drop_idx_r <= '0;
      past_hand_r <= '0;
      past_irq_enable_r <= '0;
      prod_r <= '0;
      enable_r <= 1'b0;
      irq_enable_r <= '0;
      hand_r <= '0;
      fetch_end_r <= '0;
      irq_flag_r <= '0;
      dma_err_r <= 1'b0;
      dma_err_idx_r <= '0;
      inval_r <= 1'b0;
      inval_idx_r <= '0;
      fail_r <= 1'b0;
      fail_idx_r <= '0;
      halted_r <= 1'b0;
      wait_r <= '0;
    end else begin
      past_valid_r <= 1'b1;
      past_abort_r <= o_abort;
      past_drop_valid_r <= o_drop_valid;
      past_irq_done_r <= o_irq_done;
      past_cons_r <= o_cons_idx;
      past_drop_idx_r <= o_drop_idx;
      past_hand_r <= hand_now;
      past_irq_enable_r <= irq_enable_r;

      // Track the registers software writes
      if (wr_prod) prod_r <= prod_merged[IDX_W-1:0] & o_ring_mask;
      if (wr_ctrl) enable_r <= i_apb_pwdata[CTRL_ENABLE];
      if (wr_irq_enable) irq_enable_r <= i_apb_pwdata[2:0];

      // Resume after a clear at CONS_IDX
      if (o_clear) begin
        hand_r <= o_cons_idx;
        fetch_end_r <= o_cons_idx;
      end else begin
        if (handover) hand_r <= (o_desc_idx + 1'b1) & o_ring_mask;
        if (fetch_accept) fetch_end_r <= (o_fetch_idx + 1'b1) & o_ring_mask;
      end
      if (handover) irq_flag_r[o_desc_idx[FLAG_LOG-1:0]] <= o_desc.irq;

      // Stage the error ports
      dma_err_r <= i_dma_err_valid;
      dma_err_idx_r <= i_dma_err_idx;
      inval_r <= i_inval_valid;
      inval_idx_r <= i_inval_idx;

      if (err_clear_go) begin
        fail_r <= 1'b0;
      end else if (take) begin
        fail_r <= 1'b1;
        fail_idx_r <= pick_idx;
      end else begin
        fail_r <= fail_now;
      end
      halted_r <= halted_now && !err_clear_go;

      wait_r   <= (pending && !handover) ? wait_r + 1'b1 : '0;
    end
  end

`ifdef FORMAL
  // Properties of one expression each
  logic ring_order_ok;
  logic hand_room_ok;
  logic fetch_order_ok;
  logic cons_step_ok;
  logic abort_cons_ok;
  logic fence_ok;
  logic drop_done_ok;
  logic irq_source_ok;
  logic irq_raise_ok;
  logic err_record_ok;
  logic progress_ok;

  // Hand over in ring order, once each, and only what PROD_IDX covers
  assign ring_order_ok = !handover || (o_desc_idx == hand_now);
  assign hand_room_ok = !handover || (age(
      o_desc_idx, o_cons_idx, o_ring_mask
  ) < age(
      prod_r, o_cons_idx, o_ring_mask
  ));
  assign fetch_order_ok = !fetch_accept || ((o_fetch_idx == fetch_end_now) && (age(
      o_fetch_idx, o_cons_idx, o_ring_mask
  ) < age(
      prod_r, o_cons_idx, o_ring_mask
  )));

  // CONS_IDX moves one step past a handed descriptor, or to PROD_IDX as an abort ends
  assign cons_step_ok = !cons_step ||
      ((o_cons_idx == ((past_cons_r + 1'b1) & o_ring_mask)) && (past_cons_r != past_hand_r));
  assign abort_cons_ok = !abort_done || (o_cons_idx == prod_r);

  // A fenced descriptor waits for every older one
  assign fence_ok = !(handover && o_desc.fence) || (o_desc_idx == o_cons_idx);

  // No completion of a dropped descriptor, nor during an abort
  assign drop_done_ok = !cons_step ||
      (!past_abort_r && !(past_drop_valid_r && (past_drop_idx_r == past_cons_r)));

  // DONE rises only with the completion of a descriptor that asked for it
  assign irq_source_ok = !(past_valid_r && o_irq_done && !past_irq_done_r &&
      (irq_enable_r == past_irq_enable_r) && irq_enable_r[IRQ_DONE] &&
      !irq_enable_r[IRQ_ABORT_DONE]) || (cons_step && irq_flag_r[past_cons_r[FLAG_LOG-1:0]]);
  assign irq_raise_ok = !(cons_step && irq_flag_r[past_cons_r[FLAG_LOG-1:0]] &&
      irq_enable_r[IRQ_DONE]) || o_irq_done;

  // The recorded error is the oldest failing descriptor seen
  assign err_record_ok = abort_done ||
      ((o_drop_valid == fail_r) && (!o_drop_valid || (o_drop_idx == fail_idx_r)));

  assign progress_ok = (HAND_BOUND == 0) || (wait_r < WAIT_W'(HAND_BOUND));

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (ring_order_ok);
      assert (hand_room_ok);
      assert (fetch_order_ok);
      assert (cons_step_ok);
      assert (abort_cons_ok);
      assert (fence_ok);
      assert (drop_done_ok);
      assert (irq_source_ok);
      assert (irq_raise_ok);
      assert (err_record_ok);
      assert (progress_ok);
    end
  end
`else
  assert property (@(posedge i_clk) disable iff (!i_rst_n) handover |-> o_desc_idx == hand_now)
  else $error("pnp_cmd_props: descriptor handed over out of ring order");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) handover |-> age(
      o_desc_idx, o_cons_idx, o_ring_mask
  ) < age(
      prod_r, o_cons_idx, o_ring_mask
  ))
  else $error("pnp_cmd_props: descriptor handed over past PROD_IDX");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fetch_accept |-> o_fetch_idx == fetch_end_now &&
                   age(
      o_fetch_idx, o_cons_idx, o_ring_mask
  ) < age(
      prod_r, o_cons_idx, o_ring_mask
  ))
  else $error("pnp_cmd_props: fetch out of ring order or past PROD_IDX");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cons_step |->
                   o_cons_idx == ((past_cons_r + 1'b1) & o_ring_mask) && past_cons_r != past_hand_r)
  else $error("pnp_cmd_props: CONS_IDX moved other than one step past a handed descriptor");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_done |-> o_cons_idx == prod_r)
  else $error("pnp_cmd_props: CONS_IDX is not PROD_IDX after an abort");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   handover && o_desc.fence |-> o_desc_idx == o_cons_idx)
  else $error("pnp_cmd_props: fenced descriptor handed over before older ones completed");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cons_step |->
                   !past_abort_r && !(past_drop_valid_r && past_drop_idx_r == past_cons_r))
  else $error("pnp_cmd_props: dropped descriptor completed");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   past_valid_r && o_irq_done && !past_irq_done_r &&
                   irq_enable_r == past_irq_enable_r && irq_enable_r[IRQ_DONE] &&
                   !irq_enable_r[IRQ_ABORT_DONE]
                   |-> cons_step && irq_flag_r[past_cons_r[FLAG_LOG-1:0]])
  else $error("pnp_cmd_props: DONE interrupt without a flagged completion");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cons_step && irq_flag_r[past_cons_r[FLAG_LOG-1:0]] && irq_enable_r[IRQ_DONE]
                   |-> o_irq_done)
  else $error("pnp_cmd_props: flagged completion without a DONE interrupt");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !abort_done |-> o_drop_valid == fail_r && (!o_drop_valid || o_drop_idx == fail_idx_r))
  else $error("pnp_cmd_props: recorded error is not the oldest failing descriptor");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   HAND_BOUND == 0 || wait_r < WAIT_W'(HAND_BOUND))
  else $error("pnp_cmd_props: queued descriptor not handed over within the bound");
`endif

endmodule
