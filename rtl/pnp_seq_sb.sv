// Slot ownership scoreboard

module pnp_seq_sb
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_load_valid,
    input slot_e i_load_slot,
    input logic i_load_ready,
    output logic o_load_grant,
    input logic i_store_valid,
    input slot_e i_store_slot,
    input logic i_store_ready,
    output logic o_store_grant,
    input logic i_task_valid,
    input logic i_task_in_first,
    input logic i_task_in_half,
    input logic i_task_wgt_first,
    input logic i_task_wgt_half,
    input logic i_task_res_first,
    input logic i_task_res_half,
    input logic i_task_par_first,
    input logic i_task_par_half,
    input logic i_task_out_first,
    input logic i_task_out_half,
    input logic i_task_ready,
    output logic o_task_grant,
    output logic o_task_wait_load,
    output logic o_task_wait_out,
    input logic i_load_done_valid,
    input slot_e i_load_done_slot,
    input logic i_read_done_valid,
    input slot_e i_read_done_slot,
    input logic i_retire_valid,
    input logic i_retire_in_last,
    input logic i_retire_in_half,
    input logic i_retire_wgt_last,
    input logic i_retire_wgt_half,
    input logic i_job_valid,
    input logic i_job_out_last,
    input logic i_job_out_half,
    input logic i_job_res_last,
    input logic i_job_res_half,
    input logic i_job_par_last,
    input logic i_job_par_half,
    output slot_state_e [SLOTS-1:0] o_slot_state
);

  // Output slots, filled by compute
  localparam logic [SLOTS-1:0] OUT_SLOTS = SLOTS'(1) << SLOT_OUT0 | SLOTS'(1) << SLOT_OUT1;

  function automatic logic [SLOTS-1:0] one_hot(input logic valid, input slot_e slot);
    return (valid && (int'(slot) < SLOTS)) ? SLOTS'(1) << slot : '0;
  endfunction

  function automatic slot_e pick(input slot_e slot0, input slot_e slot1, input logic half);
    return half ? slot1 : slot0;
  endfunction

  slot_state_e [SLOTS-1:0] slot_state_r;
  slot_state_e [SLOTS-1:0] slot_state_nxt;
  logic [SLOTS-1:0] free_slots;
  logic [SLOTS-1:0] dma_slots;
  logic [SLOTS-1:0] ready_slots;
  logic [SLOTS-1:0] user_slots;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      free_slots[s]  = slot_state_r[s] == SLOT_FREE;
      dma_slots[s]   = slot_state_r[s] == SLOT_DMA;
      ready_slots[s] = slot_state_r[s] == SLOT_READY;
      user_slots[s]  = slot_state_r[s] == SLOT_USER;
    end
  end

  // Match loads to free slots
  logic [SLOTS-1:0] load_hit;

  assign load_hit = one_hot(i_load_valid, i_load_slot) & ~OUT_SLOTS;
  assign o_load_grant = (load_hit & free_slots) != '0;

  // Match stores to full outputs
  logic [SLOTS-1:0] store_hit;

  assign store_hit = one_hot(i_store_valid, i_store_slot) & OUT_SLOTS;
  assign o_store_grant = (store_hit & ready_slots) != '0;

  // A task's first use of a slot needs it loaded, or free for an output slot, and
  // later uses need it held by compute
  slot_e task_in_slot;
  slot_e task_wgt_slot;
  slot_e task_out_slot;
  logic [SLOTS-1:0] task_loaded;
  logic [SLOTS-1:0] task_output;
  logic [SLOTS-1:0] task_kept;

  assign task_in_slot = pick(SLOT_IN0, SLOT_IN1, i_task_in_half);
  assign task_wgt_slot = pick(SLOT_WGT0, SLOT_WGT1, i_task_wgt_half);
  assign task_out_slot = pick(SLOT_OUT0, SLOT_OUT1, i_task_out_half);
  assign task_loaded = one_hot(
      i_task_in_first, task_in_slot
  ) | one_hot(
      i_task_wgt_first, task_wgt_slot
  ) | one_hot(
      i_task_res_first, pick(SLOT_RES0, SLOT_RES1, i_task_res_half)
  ) | one_hot(
      i_task_par_first, pick(SLOT_PAR0, SLOT_PAR1, i_task_par_half)
  );
  assign task_output = one_hot(i_task_out_first, task_out_slot);
  assign task_kept = one_hot(
      !i_task_in_first, task_in_slot
  ) | one_hot(
      !i_task_wgt_first, task_wgt_slot
  ) | one_hot(
      !i_task_out_first, task_out_slot
  );

  assign o_task_wait_load = (task_loaded & ~ready_slots) != '0;
  assign o_task_wait_out = (task_output & ~free_slots) != '0;
  assign o_task_grant = i_task_valid && !o_task_wait_load && !o_task_wait_out &&
      ((task_kept & ~user_slots) == '0);

  // Slot events
  logic [SLOTS-1:0] ev_load;
  logic [SLOTS-1:0] ev_store;
  logic [SLOTS-1:0] ev_claim;
  logic [SLOTS-1:0] ev_filled;
  logic [SLOTS-1:0] ev_emptied;
  logic [SLOTS-1:0] ev_release;
  logic task_take;

  assign task_take = o_task_grant && i_task_ready;
  assign ev_load = (o_load_grant && i_load_ready) ? load_hit : '0;
  assign ev_store = (o_store_grant && i_store_ready) ? store_hit : '0;
  assign ev_claim = task_take ? (task_loaded | task_output) : '0;
  assign ev_filled = one_hot(i_load_done_valid, i_load_done_slot) & ~OUT_SLOTS;
  assign ev_emptied = one_hot(i_read_done_valid, i_read_done_slot) & OUT_SLOTS;
  assign ev_release = one_hot(
      i_retire_valid && i_retire_in_last, pick(SLOT_IN0, SLOT_IN1, i_retire_in_half)
  ) | one_hot(
      i_retire_valid && i_retire_wgt_last, pick(SLOT_WGT0, SLOT_WGT1, i_retire_wgt_half)
  ) | one_hot(
      i_job_valid && i_job_out_last, pick(SLOT_OUT0, SLOT_OUT1, i_job_out_half)
  ) | one_hot(
      i_job_valid && i_job_res_last, pick(SLOT_RES0, SLOT_RES1, i_job_res_half)
  ) | one_hot(
      i_job_valid && i_job_par_last, pick(SLOT_PAR0, SLOT_PAR1, i_job_par_half)
  );

  // Slot states. Each state has one way out, and an event that finds its slot
  // in another state is ignored, so no slot can pass to a second owner.
  always_comb begin
    slot_state_nxt = slot_state_r;
    for (int s = 0; s < SLOTS; s++) begin
      unique case (slot_state_r[s])
        SLOT_FREE: begin
          if (OUT_SLOTS[s] ? ev_claim[s] : ev_load[s]) begin
            slot_state_nxt[s] = OUT_SLOTS[s] ? SLOT_USER : SLOT_DMA;
          end
        end
        SLOT_DMA: begin
          if (OUT_SLOTS[s] ? ev_emptied[s] : ev_filled[s]) begin
            slot_state_nxt[s] = OUT_SLOTS[s] ? SLOT_FREE : SLOT_READY;
          end
        end
        SLOT_READY: begin
          if (OUT_SLOTS[s] ? ev_store[s] : ev_claim[s]) begin
            slot_state_nxt[s] = OUT_SLOTS[s] ? SLOT_DMA : SLOT_USER;
          end
        end
        SLOT_USER: begin
          if (ev_release[s]) begin
            slot_state_nxt[s] = OUT_SLOTS[s] ? SLOT_READY : SLOT_FREE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      slot_state_r <= {SLOTS{SLOT_FREE}};
    end else begin
      slot_state_r <= slot_state_nxt;
    end
  end

  assign o_slot_state = slot_state_r;

`ifndef SYNTHESIS
  // Check completions find their owner
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_load_done_valid |-> (ev_filled & dma_slots) != '0)
  else $error("pnp_seq_sb: load completion for a slot that is not loading");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_read_done_valid |-> (ev_emptied & dma_slots) != '0)
  else $error("pnp_seq_sb: store read completion for a slot that is not being stored");
  for (genvar s = 0; s < SLOTS; s++) begin : g_release
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                     ev_release[s] |-> slot_state_r[s] == SLOT_USER)
    else $error("pnp_seq_sb: release of slot %0d, which no task or job holds", s);
  end

  // Check held slots stay held
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_task_valid && !o_task_wait_load && !o_task_wait_out |->
                   (task_kept & ~user_slots) == '0)
  else $error("pnp_seq_sb: task continues on a slot that compute does not hold");
`endif

endmodule
