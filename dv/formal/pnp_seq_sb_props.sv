// Ownership properties of the slot scoreboard

module pnp_seq_sb_props
  import pnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_load_valid,
    input slot_e i_load_slot,
    input logic i_load_ready,
    input logic i_load_grant,
    input logic i_store_valid,
    input slot_e i_store_slot,
    input logic i_store_ready,
    input logic i_store_grant,
    input logic i_task_valid,
    input logic [4:0] i_task_first,
    input logic [4:0] i_task_half,
    input logic i_task_ready,
    input logic i_task_grant,
    input logic i_load_done_valid,
    input slot_e i_load_done_slot,
    input logic i_read_done_valid,
    input slot_e i_read_done_slot,
    input logic i_retire_valid,
    input logic [1:0] i_retire_last,
    input logic [1:0] i_retire_half,
    input logic i_job_valid,
    input logic [2:0] i_job_last,
    input logic [2:0] i_job_half,
    input slot_state_e [SLOTS-1:0] i_slot_state
);

  // Positions in the task, retire and job vectors
  localparam int unsigned T_IN = 0;
  localparam int unsigned T_WGT = 1;
  localparam int unsigned T_RES = 2;
  localparam int unsigned T_PAR = 3;
  localparam int unsigned T_OUT = 4;
  localparam int unsigned R_IN = 0;
  localparam int unsigned R_WGT = 1;
  localparam int unsigned J_OUT = 0;
  localparam int unsigned J_RES = 1;
  localparam int unsigned J_PAR = 2;

  localparam logic [SLOTS-1:0] OUT_MASK = (SLOTS)'(1) << SLOT_OUT0 | (SLOTS)'(1) << SLOT_OUT1;

  function automatic logic [SLOTS-1:0] bit_of(input logic valid, input slot_e slot);
    return (valid && (int'(slot) < SLOTS)) ? (SLOTS)'(1) << slot : '0;
  endfunction

  function automatic slot_e pick(input slot_e slot0, input slot_e slot1, input logic half);
    return half ? slot1 : slot0;
  endfunction

  // Slots that a task names, and those it takes first
  slot_e [4:0] task_slot;
  logic [SLOTS-1:0] task_first;
  logic [SLOTS-1:0] task_kept;

  assign task_slot[T_IN]  = pick(SLOT_IN0, SLOT_IN1, i_task_half[T_IN]);
  assign task_slot[T_WGT] = pick(SLOT_WGT0, SLOT_WGT1, i_task_half[T_WGT]);
  assign task_slot[T_RES] = pick(SLOT_RES0, SLOT_RES1, i_task_half[T_RES]);
  assign task_slot[T_PAR] = pick(SLOT_PAR0, SLOT_PAR1, i_task_half[T_PAR]);
  assign task_slot[T_OUT] = pick(SLOT_OUT0, SLOT_OUT1, i_task_half[T_OUT]);

  always_comb begin
    task_first = '0;
    for (int k = 0; k < 5; k++) begin
      task_first |= bit_of(i_task_first[k], task_slot[k]);
    end
    task_kept = bit_of(!i_task_first[T_IN], task_slot[T_IN]) | bit_of(
        !i_task_first[T_WGT], task_slot[T_WGT]) | bit_of(!i_task_first[T_OUT], task_slot[T_OUT]);
  end

  // Takes and releases in this cycle
  logic [SLOTS-1:0] take_load;
  logic [SLOTS-1:0] take_store;
  logic [SLOTS-1:0] take_task;
  logic [SLOTS-1:0] done_load;
  logic [SLOTS-1:0] done_read;
  logic [SLOTS-1:0] released;

  assign take_load = bit_of(i_load_grant && i_load_ready, i_load_slot);
  assign take_store = bit_of(i_store_grant && i_store_ready, i_store_slot);
  assign take_task = (i_task_grant && i_task_ready) ? task_first : '0;
  assign done_load = bit_of(i_load_done_valid, i_load_done_slot);
  assign done_read = bit_of(i_read_done_valid, i_read_done_slot);
  assign released = bit_of(
      i_retire_valid && i_retire_last[R_IN], pick(SLOT_IN0, SLOT_IN1, i_retire_half[R_IN])
  ) | bit_of(
      i_retire_valid && i_retire_last[R_WGT], pick(SLOT_WGT0, SLOT_WGT1, i_retire_half[R_WGT])
  ) | bit_of(
      i_job_valid && i_job_last[J_OUT], pick(SLOT_OUT0, SLOT_OUT1, i_job_half[J_OUT])
  ) | bit_of(
      i_job_valid && i_job_last[J_RES], pick(SLOT_RES0, SLOT_RES1, i_job_half[J_RES])
  ) | bit_of(
      i_job_valid && i_job_last[J_PAR], pick(SLOT_PAR0, SLOT_PAR1, i_job_half[J_PAR])
  );

  // Owners as the takes and releases tell them: the DMA writing or reading a
  // slot, loaded data waiting for compute, compute or post-processing holding
  // it, and finished output waiting for its store. A completion or release
  // counts only for the owner that holds the slot.
  logic [SLOTS-1:0] loading_r;
  logic [SLOTS-1:0] storing_r;
  logic [SLOTS-1:0] filled_r;
  logic [SLOTS-1:0] held_r;
  logic [SLOTS-1:0] full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      loading_r <= '0;
      storing_r <= '0;
      filled_r <= '0;
      held_r <= '0;
      full_r <= '0;
    end else begin
      loading_r <= take_load | (loading_r & ~done_load);
      storing_r <= take_store | (storing_r & ~done_read);
      filled_r <= (loading_r & done_load) | (filled_r & ~take_task);
      held_r <= take_task | (held_r & ~released);
      full_r <= (held_r & released & OUT_MASK) | (full_r & ~take_store);
    end
  end

  logic [SLOTS-1:0] empty;
  assign empty = ~(loading_r | storing_r | filled_r | held_r | full_r);

  // Slots that a granted task continues on and no release frees in the same cycle. A
  // kept input serves every task of its band this way, so it must stay with compute.
  logic [SLOTS-1:0] continued_r;
  logic [SLOTS-1:0] user_slots;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      continued_r <= '0;
    end else begin
      continued_r <= (i_task_grant && i_task_ready) ? task_kept & ~released : '0;
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_user
    assign user_slots[s] = i_slot_state[s] == SLOT_USER;
  end

  // Properties of one expression each
  logic [SLOTS-1:0] one_owner_ok;
  logic [SLOTS-1:0] state_ok;
  logic grant_once_ok;
  logic load_write_ok;
  logic store_read_ok;
  logic task_read_ok;
  logic load_progress_ok;
  logic store_progress_ok;
  logic task_progress_ok;
  logic continue_ok;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic [4:0] owners;
    assign owners = {loading_r[s], storing_r[s], filled_r[s], held_r[s], full_r[s]};
    assign one_owner_ok[s] = (owners & (owners - 1'b1)) == '0;
    assign state_ok[s] = (i_slot_state[s] == SLOT_FREE) ? empty[s] :
        (i_slot_state[s] == SLOT_DMA) ? (OUT_MASK[s] ? storing_r[s] : loading_r[s]) :
        (i_slot_state[s] == SLOT_READY) ? (OUT_MASK[s] ? full_r[s] : filled_r[s]) : held_r[s];
  end

  // No slot goes to two owners in one cycle
  assign grant_once_ok = ((take_load & take_task) == '0) && ((take_store & take_task) == '0) &&
      ((take_load & take_store) == '0);

  // The DMA writes only slots that no one holds
  assign load_write_ok = (take_load & ~OUT_MASK & empty) == take_load;

  // The DMA reads out only output that the post-processing has finished
  assign store_read_ok = (take_store & OUT_MASK & full_r) == take_store;

  // Compute takes only loaded data or a free output slot, and never a slot
  // that the DMA owns
  assign task_read_ok = !(i_task_grant && i_task_ready) ||
      ((((task_first & ~OUT_MASK & filled_r) | (task_first & OUT_MASK & empty)) == task_first) &&
       ((task_kept & held_r) == task_kept) &&
       (((task_first | task_kept) & (loading_r | storing_r)) == '0));

  // A request is granted in the cycle after the owner before it lets go
  assign load_progress_ok = !(i_load_valid && ((bit_of(
      1'b1, i_load_slot
  ) & ~OUT_MASK & empty) != '0)) || i_load_grant;
  assign store_progress_ok = !(i_store_valid && ((bit_of(
      1'b1, i_store_slot
  ) & full_r) != '0)) || i_store_grant;
  assign task_progress_ok = !(i_task_valid &&
      (((task_first & ~OUT_MASK & filled_r) | (task_first & OUT_MASK & empty)) == task_first) &&
      ((task_kept & held_r) == task_kept)) || i_task_grant;

  // A task that continues on a slot leaves it with compute
  assign continue_ok = (continued_r & ~user_slots) == '0;

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !i_clear) begin
      assert (continue_ok);
      assert (one_owner_ok == '1);
      assert (state_ok == '1);
      assert (grant_once_ok);
      assert (load_write_ok);
      assert (store_read_ok);
      assert (task_read_ok);
      assert (load_progress_ok);
      assert (store_progress_ok);
      assert (task_progress_ok);
    end
  end
`else
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) one_owner_ok == '1)
  else $error("pnp_seq_sb_props: slot held by two owners");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) state_ok == '1)
  else $error("pnp_seq_sb_props: slot state differs from its owner");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) grant_once_ok)
  else $error("pnp_seq_sb_props: slot granted to two owners in one cycle");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) load_write_ok)
  else $error("pnp_seq_sb_props: load into a slot that is held");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) store_read_ok)
  else $error("pnp_seq_sb_props: store from a slot that is not finished");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) task_read_ok)
  else $error("pnp_seq_sb_props: compute took a slot it may not read");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) load_progress_ok)
  else $error("pnp_seq_sb_props: load not granted on a free slot");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) store_progress_ok)
  else $error("pnp_seq_sb_props: store not granted on finished output");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) task_progress_ok)
  else $error("pnp_seq_sb_props: task not granted with its slots ready");
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) continue_ok)
  else $error("pnp_seq_sb_props: slot left compute while a task continued on it");
`endif

endmodule
