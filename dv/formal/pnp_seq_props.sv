// Scoreboard ownership properties

module pnp_seq_props
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input slot_state_e [SLOTS-1:0] i_slot_state,
    input spad_addr_t [SLOTS-1:0] i_slot_lo,
    input spad_addr_t [SLOTS-1:0] i_slot_hi,
    input logic i_load_issue,
    input slot_e i_load_slot,
    input logic i_store_issue,
    input slot_e i_store_slot,
    input logic i_task_start,
    input logic [4:0] i_task_first,
    input logic [4:0] i_task_half,
    input logic i_retire,
    input logic [1:0] i_retire_last,
    input logic [1:0] i_retire_half,
    input logic i_load_done_valid,
    input slot_e i_load_done_slot,
    input logic i_store_read_done_valid,
    input slot_e i_store_read_done_slot,
    input logic i_job_done_valid,
    input job_t i_job_done,
    input logic i_step_fire,
    input step_t i_step,
    input logic i_kreq_fire,
    input kreq_t i_kreq,
    input logic i_idle,
    input logic i_layers_empty
);

  // Slot kinds
  localparam logic [SLOTS-1:0] OUT_MASK = (SLOTS)'(1) << SLOT_OUT0 | (SLOTS)'(1) << SLOT_OUT1;

  // Positions of the compute task's slots in i_task_first and i_task_half
  localparam int unsigned T_IN = 0;
  localparam int unsigned T_WGT = 1;
  localparam int unsigned T_RES = 2;
  localparam int unsigned T_PAR = 3;
  localparam int unsigned T_OUT = 4;
  localparam int unsigned R_IN = 0;
  localparam int unsigned R_WGT = 1;

  function automatic logic [SLOTS-1:0] one_hot(input logic valid, input slot_e slot);
    return (valid && (int'(slot) < SLOTS)) ? (SLOTS)'(1) << slot : '0;
  endfunction

  function automatic slot_e pick(input slot_e slot0, input slot_e slot1, input logic half);
    return half ? slot1 : slot0;
  endfunction

  // Legal moves: loaded slots go FREE, DMA, READY, USER; output slots FREE, USER, READY, DMA
  function automatic logic legal_move(input logic is_out, input slot_state_e from,
                                      input slot_state_e to);
    if (from == to) return 1'b1;
    if (is_out) begin
      return (from == SLOT_FREE && to == SLOT_USER) || (from == SLOT_USER && to == SLOT_READY) ||
          (from == SLOT_READY && to == SLOT_DMA) || (from == SLOT_DMA && to == SLOT_FREE);
    end
    return (from == SLOT_FREE && to == SLOT_DMA) || (from == SLOT_DMA && to == SLOT_READY) ||
        (from == SLOT_READY && to == SLOT_USER) || (from == SLOT_USER && to == SLOT_FREE);
  endfunction

  // Events on each slot in this cycle
  logic [SLOTS-1:0] ev_load;
  logic [SLOTS-1:0] ev_store;
  logic [SLOTS-1:0] ev_claim;
  logic [SLOTS-1:0] ev_retire;
  logic [SLOTS-1:0] ev_load_done;
  logic [SLOTS-1:0] ev_read_done;
  logic [SLOTS-1:0] ev_job;

  assign ev_load = one_hot(i_load_issue, i_load_slot);
  assign ev_store = one_hot(i_store_issue, i_store_slot);
  assign ev_claim = one_hot(
      i_task_start && i_task_first[T_IN], pick(SLOT_IN0, SLOT_IN1, i_task_half[T_IN])
  ) | one_hot(
      i_task_start && i_task_first[T_WGT], pick(SLOT_WGT0, SLOT_WGT1, i_task_half[T_WGT])
  ) | one_hot(
      i_task_start && i_task_first[T_RES], pick(SLOT_RES0, SLOT_RES1, i_task_half[T_RES])
  ) | one_hot(
      i_task_start && i_task_first[T_PAR], pick(SLOT_PAR0, SLOT_PAR1, i_task_half[T_PAR])
  ) | one_hot(
      i_task_start && i_task_first[T_OUT], pick(SLOT_OUT0, SLOT_OUT1, i_task_half[T_OUT])
  );
  assign ev_retire = one_hot(
      i_retire && i_retire_last[R_IN], pick(SLOT_IN0, SLOT_IN1, i_retire_half[R_IN])
  ) | one_hot(
      i_retire && i_retire_last[R_WGT], pick(SLOT_WGT0, SLOT_WGT1, i_retire_half[R_WGT])
  );
  assign ev_load_done = one_hot(i_load_done_valid, i_load_done_slot);
  assign ev_read_done = one_hot(i_store_read_done_valid, i_store_read_done_slot);
  assign ev_job = one_hot(
      i_job_done_valid && i_job_done.out_last, pick(SLOT_OUT0, SLOT_OUT1, i_job_done.out_half)
  ) | one_hot(
      i_job_done_valid && i_job_done.res_last, pick(SLOT_RES0, SLOT_RES1, i_job_done.res_half)
  ) | one_hot(
      i_job_done_valid && i_job_done.par_last, pick(SLOT_PAR0, SLOT_PAR1, i_job_done.par_half)
  );

  // Only the slot marks of jobs, steps and weight requests are needed
  logic unused_fields;
  assign unused_fields = ^{i_job_done, i_step, i_kreq};

  // Loads handed to the DMA and not yet back
  logic [SLOTS-1:0] loading_r;
  slot_state_e [SLOTS-1:0] past_state_r;
  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      loading_r <= '0;
      past_state_r <= {SLOTS{SLOT_FREE}};
      past_valid_r <= 1'b0;
    end else begin
      loading_r <= (loading_r | ev_load) & ~ev_load_done;
      past_state_r <= i_slot_state;
      past_valid_r <= 1'b1;
    end
  end

  // Slot that holds the input window of a step
  logic step_in_owned;
  always_comb begin
    step_in_owned = 1'b0;
    for (int s = int'(SLOT_IN0); s <= int'(SLOT_IN1); s++) begin
      step_in_owned |= (i_slot_state[s] == SLOT_USER) && (i_slot_lo[s] <= i_step.plane_base) &&
          (i_step.plane_base <= i_slot_hi[s]);
    end
  end

  // Properties of one expression each
  logic [SLOTS-1:0] one_event_ok;
  logic [SLOTS-1:0] move_ok;
  logic [SLOTS-1:0] load_back_ok;
  logic job_owner_ok;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic [6:0] events;
    assign events = {
      ev_load[s],
      ev_store[s],
      ev_claim[s],
      ev_retire[s],
      ev_load_done[s],
      ev_read_done[s],
      ev_job[s]
    };
    assign one_event_ok[s] = (events & (events - 1'b1)) == '0;
    assign move_ok[s] = !past_valid_r || legal_move(OUT_MASK[s], past_state_r[s], i_slot_state[s]);
    assign load_back_ok[s] = !loading_r[s] || (i_slot_state[s] == SLOT_DMA);
  end

  assign job_owner_ok = !i_job_done_valid || ((i_slot_state[pick(
      SLOT_OUT0, SLOT_OUT1, i_job_done.out_half
  )] == SLOT_USER) && (!i_job_done.res_last || (i_slot_state[pick(
      SLOT_RES0, SLOT_RES1, i_job_done.res_half
  )] == SLOT_USER)) && (i_slot_state[pick(
      SLOT_PAR0, SLOT_PAR1, i_job_done.par_half
  )] == SLOT_USER));
`ifdef FORMAL
  logic load_free_ok;
  logic store_ready_ok;
  logic step_owner_ok;
  logic kreq_owner_ok;
  logic load_done_ok;
  logic end_free_ok;

  assign load_free_ok = !i_load_issue ||
      (!OUT_MASK[i_load_slot] && (i_slot_state[i_load_slot] == SLOT_FREE));
  assign store_ready_ok = !i_store_issue ||
      (OUT_MASK[i_store_slot] && (i_slot_state[i_store_slot] == SLOT_READY));
  assign step_owner_ok = !(i_step_fire && !i_step.idle) || step_in_owned;
  assign kreq_owner_ok = !i_kreq_fire || (i_slot_state[pick(
      SLOT_WGT0, SLOT_WGT1, i_kreq.half
  )] == SLOT_USER);
  assign load_done_ok = !i_load_done_valid || loading_r[i_load_done_slot];
  assign end_free_ok = !(i_idle && i_layers_empty) || (i_slot_state == {SLOTS{SLOT_FREE}});

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !i_clear) begin
      assert (one_event_ok == '1);
      assert (move_ok == '1);
      assert (load_back_ok == '1);
      assert (load_free_ok);
      assert (store_ready_ok);
      assert (step_owner_ok);
      assert (kreq_owner_ok);
      assert (job_owner_ok);
      assert (load_done_ok);
      assert (end_free_ok);
    end
  end
`else
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) one_event_ok == '1)
  else $error("pnp_seq_props: two owners move one slot in a cycle");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) move_ok == '1)
  else $error("pnp_seq_props: slot skipped a state of its order");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) load_back_ok == '1)
  else $error("pnp_seq_props: slot left DMA before its load came back");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_load_issue |-> !OUT_MASK[i_load_slot] && i_slot_state[i_load_slot] == SLOT_FREE)
  else $error("pnp_seq_props: load issued into a slot that is not free");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_store_issue |-> OUT_MASK[i_store_slot] && i_slot_state[i_store_slot] == SLOT_READY)
  else $error("pnp_seq_props: store issued from a slot that is not full");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_step_fire && !i_step.idle |-> step_in_owned)
  else $error("pnp_seq_props: step reads an input region compute does not own");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_kreq_fire |-> i_slot_state[pick(
      SLOT_WGT0, SLOT_WGT1, i_kreq.half
  )] == SLOT_USER)
  else $error("pnp_seq_props: weight set read from a half compute does not own");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_job_done_valid |-> job_owner_ok)
  else $error("pnp_seq_props: post-processing finished on slots it does not own");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_load_done_valid |-> loading_r[i_load_done_slot])
  else $error("pnp_seq_props: load completion without a load in flight");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_idle && i_layers_empty |-> i_slot_state == {SLOTS{SLOT_FREE}})
  else $error("pnp_seq_props: slot still owned after the last layer");
`endif

endmodule
