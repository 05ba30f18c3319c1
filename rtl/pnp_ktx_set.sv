// Kernel transform set builder

module pnp_ktx_set
  import pnp_pkg::*;
  import pnp_ktx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pass_valid,
    input pass_t i_pass,
    input raw_t i_raw,
    input tail_t i_tail,
    input logic i_sum_room,
    input logic i_fp_valid,
    input logic [3:0] i_fp_group,
    input logic i_fp_all,
    input logic i_fp_last,
    input wset_t i_fp_data,
    input logic i_fp_sum_clear,
    input logic i_fp_sum_last,
    input logic i_fp_buffer,
    output logic o_fp_ready,
    output logic o_pass_start,
    output logic o_pass_done,
    output logic o_wset_valid,
    output logic [3:0] o_wset_group,
    output logic o_wset_all,
    output wset_t o_wset_data,
    output wsel_t o_wset_sel,
    input logic i_swapped,
    output logic o_kset_full,
    output logic o_sum_valid,
    output logic o_sum_clear,
    output logic o_sum_last,
    output logic o_sum_buf,
    output logic o_sum_zero,
    input logic i_clear,
    output logic o_busy,
    output logic o_empty
);

  localparam int unsigned GROUP_W = 4;
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(GROUPS - 1);

  // U[1][1] of (2G)g(2G)^T is the plain sum of the nine taps, and that of
  // (2G')g(2G')^T the plain sum of the phase's taps
  localparam logic [GROUP_W-1:0] SUM_GROUP = GROUP_W'(5);

  // Largest stride-2 weight, 4 x 128
  localparam int PHASE_MAX = 512;

  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [$clog2(SET_BYTES*8)-1:0] set_bit_t;

  logic winograd;
  logic pass_last_group;
  logic issue;
  group_t group_r;
  logic [1:0] row;
  logic padding_group;

  trows_t trows;
  sparse_set_t sparse_set;
  wreg_t [LANES-1:0][LANES-1:0] sparse_values;
  wsel_t sparse_sel;
  logic s1_valid_r;
  group_t s1_group_r;
  logic s1_all_r;
  logic s1_last_r;
  logic s1_sum_r;
  logic s1_sum_clear_r;
  logic s1_sum_last_r;
  logic s1_buffer_r;
  logic s1_stride2_r;
  logic s1_odd_col_r;
  logic s1_padding_r;
  logic s1_sparse_r;
  trows_t s1_trows_r;
  wreg_t [LANES-1:0][LANES-1:0] s1_values_r;
  wsel_t s1_sel_r;
  logic s1_ready;

  wreg_t [LANES-1:0][LANES-1:0] set_nxt;
  logic s2_valid_r;
  group_t s2_group_r;
  logic s2_all_r;
  logic s2_last_r;
  logic s2_sum_r;
  logic s2_sum_clear_r;
  logic s2_sum_last_r;
  logic s2_buffer_r;
  logic s2_stride2_r;
  logic s2_padding_r;
  logic s2_sparse_r;
  wset_t s2_set_r;
  wsel_t s2_sel_r;
  logic s2_ready;

  logic writable;
  logic write;
  logic fp_write;
  logic set_last;
  logic full_r;
  logic held_r;

  // Step through the groups
  assign winograd = (i_pass.mode == MODE_WINO2) || i_pass.sparse;
  assign pass_last_group = winograd ? (group_r == LAST_GROUP) : 1'b1;
  assign issue = i_pass_valid && s1_ready && ((group_r != '0) || !i_pass.sum_last || i_sum_room);
  assign o_pass_start = issue && (group_r == '0);
  assign o_pass_done = issue && pass_last_group;
  assign row = group_r[3:2];

  // Flag padding-only groups
  assign padding_group = i_pass.stride2 && ((i_pass.round[1] && (row == 2'd3))
      || (i_pass.round[0] && (group_r[1:0] == 2'd3)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      group_r <= '0;
    end else if (issue) begin
      group_r <= pass_last_group ? '0 : group_r + group_t'(1);
    end
  end

  // Stage 1, rows of (2G)g
  always_comb begin
    for (int o = 0; o < LANES; o++) begin
      for (int i = 0; i < LANES; i++) begin
        int k;
        k = o * LANES + i;
        trows[o][i] = '0;
        case (i_pass.mode)
          MODE_WINO2: begin
            for (int j = 0; j < 3; j++) begin
              trow_t top;
              trow_t middle;
              trow_t bottom;
              trow_t first;
              trow_t second;
              top = trow_t'(i_raw[k*TAPS+j]);
              middle = trow_t'(i_raw[k*TAPS+3+j]);
              bottom = trow_t'(i_raw[k*TAPS+6+j]);

              // Take the middle row and a row of padding zeros at phase row parity 1
              first = i_pass.round[1] ? middle : top;
              second = i_pass.round[1] ? '0 : bottom;
              if (i_pass.stride2) begin
                case (row)
                  2'd0: trows[o][i][j] = (first <<< 1);
                  2'd1: trows[o][i][j] = first + second;
                  2'd2: trows[o][i][j] = first - second;
                  default: trows[o][i][j] = (second <<< 1);
                endcase
              end else begin
                case (row)
                  2'd0: trows[o][i][j] = (trow_t'(i_raw[k*TAPS+j]) <<< 1);
                  2'd1:
                  trows[o][i][j] = trow_t'(i_raw[k*TAPS+j]) + trow_t'(i_raw[k*TAPS+3+j])
                      + trow_t'(i_raw[k*TAPS+6+j]);
                  2'd2:
                  trows[o][i][j] = trow_t'(i_raw[k*TAPS+j]) - trow_t'(i_raw[k*TAPS+3+j])
                      + trow_t'(i_raw[k*TAPS+6+j]);
                  default: trows[o][i][j] = (trow_t'(i_raw[k*TAPS+6+j]) <<< 1);
                endcase
              end
            end
          end
          MODE_CONV1, MODE_MATMUL: begin
            trows[o][i][0] = trow_t'(i_raw[k]);
          end
          MODE_DW: begin
            for (int t = 0; t < TAPS; t++) begin
              if ((o == i) && (i_pass.tap == 4'(t))) begin
                trows[o][i][0] = trow_t'(i_raw[o*TAPS+t]);
              end
            end
          end
          default: begin
            for (int t = 0; t < TAPS; t++) begin
              if (i_pass.tap == 4'(t)) begin
                trows[o][i][0] = trow_t'(i_raw[k*TAPS+t]);
              end
            end
          end
        endcase
        if (!i_pass.in_mask[i]) begin
          trows[o][i] = '0;
        end
      end
    end
  end

  // Stage 1, unpack the group's sparse entries
  // An entry whose selected lane lies outside the channel count is written as zero, as a
  // dense weight of such a lane is, so that the weight sum can fold the written set.
  assign sparse_set = {i_tail, i_raw};

  always_comb begin
    for (int o = 0; o < LANES; o++) begin
      for (int k = 0; k < LANES; k++) begin
        logic select;
        sparse_value_t value;
        int entry;
        entry  = o * LANES + k;
        select = 1'b0;
        value  = '0;
        for (int p = 0; p < GROUPS; p++) begin
          set_bit_t first;
          first = set_bit_t'((SEL_BYTES + p * POS_BYTES) * 8 + entry * SPARSE_VALUE_W);
          if (group_r == group_t'(p)) begin
            select = sparse_set[p*LANES*LANES+entry];
            value  = sparse_set[first+:SPARSE_VALUE_W];
          end
        end
        sparse_sel[o][k] = select;
        sparse_values[o][k] = (select ? i_pass.pair_mask[k] : i_pass.in_mask[k]) ? wreg_t'(value)
            : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      s1_valid_r <= 1'b0;
    end else if (s1_ready) begin
      s1_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue && s1_ready) begin
      s1_group_r <= group_r;
      s1_all_r <= !winograd;
      s1_last_r <= pass_last_group;
      s1_sum_r <= !winograd || (group_r == SUM_GROUP);
      s1_sum_clear_r <= i_pass.sum_clear;
      s1_sum_last_r <= i_pass.sum_last;
      s1_buffer_r <= i_pass.buffer;
      s1_stride2_r <= i_pass.stride2;
      s1_odd_col_r <= i_pass.round[0];
      s1_padding_r <= padding_group;
      s1_sparse_r <= i_pass.sparse;
      s1_trows_r <= trows;
      s1_values_r <= sparse_values;
      s1_sel_r <= sparse_sel;
    end
  end

  assign s1_ready = !s1_valid_r || s2_ready;

  // Stage 2, finish U
  always_comb begin
    for (int o = 0; o < LANES; o++) begin
      for (int i = 0; i < LANES; i++) begin
        wreg_t left;
        wreg_t middle;
        wreg_t right;
        wreg_t first;
        wreg_t second;
        left   = wreg_t'(s1_trows_r[o][i][0]);
        middle = wreg_t'(s1_trows_r[o][i][1]);
        right  = wreg_t'(s1_trows_r[o][i][2]);

        // Take the middle column and a column of padding zeros at phase column parity 1
        first  = s1_odd_col_r ? middle : left;
        second = s1_odd_col_r ? '0 : right;
        if (s1_sparse_r) begin
          set_nxt[o][i] = s1_values_r[o][i];
        end else if (s1_all_r) begin
          set_nxt[o][i] = wreg_t'(s1_trows_r[o][i][0]);
        end else if (s1_stride2_r) begin
          case (s1_group_r[1:0])
            2'd0: set_nxt[o][i] = (first <<< 1);
            2'd1: set_nxt[o][i] = first + second;
            2'd2: set_nxt[o][i] = first - second;
            default: set_nxt[o][i] = (second <<< 1);
          endcase
        end else begin
          case (s1_group_r[1:0])
            2'd0: set_nxt[o][i] = (wreg_t'(s1_trows_r[o][i][0]) <<< 1);
            2'd1:
            set_nxt[o][i] = wreg_t'(s1_trows_r[o][i][0]) + wreg_t'(s1_trows_r[o][i][1])
                + wreg_t'(s1_trows_r[o][i][2]);
            2'd2:
            set_nxt[o][i] = wreg_t'(s1_trows_r[o][i][0]) - wreg_t'(s1_trows_r[o][i][1])
                + wreg_t'(s1_trows_r[o][i][2]);
            default: set_nxt[o][i] = (wreg_t'(s1_trows_r[o][i][2]) <<< 1);
          endcase
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      s2_valid_r <= 1'b0;
    end else if (s2_ready) begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && s2_ready) begin
      s2_group_r <= s1_group_r;
      s2_all_r <= s1_all_r;
      s2_last_r <= s1_last_r;
      s2_sum_r <= s1_sum_r;
      s2_sum_clear_r <= s1_sum_clear_r;
      s2_sum_last_r <= s1_sum_last_r;
      s2_buffer_r <= s1_buffer_r;
      s2_stride2_r <= s1_stride2_r;
      s2_padding_r <= s1_padding_r;
      s2_sparse_r <= s1_sparse_r;
      s2_sel_r <= s1_sparse_r ? s1_sel_r : '0;
      for (int o = 0; o < LANES; o++) begin
        for (int i = 0; i < LANES; i++) begin
          s2_set_r[o][i] <= opnd_t'(set_nxt[o][i]);
        end
      end
    end
  end

  // Write the shadow set
  // The array copies it the cycle before i_swapped. An FP16 group is written only outside
  // a swap, so that its builder's stall depends on registers alone.
  assign writable = (!full_r && !held_r) || i_swapped;
  assign write = s2_valid_r && writable;
  assign s2_ready = !s2_valid_r || writable;
  assign o_fp_ready = !full_r && !held_r && !s2_valid_r;
  assign fp_write = i_fp_valid && o_fp_ready;
  assign set_last = (write && s2_last_r) || (fp_write && i_fp_last);

  // Drop o_kset_full for a cycle after every swap, even when a one-write set
  // lands in the swap cycle, because the sequencer tells a new set from the
  // one it already swapped in only by o_kset_full falling.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      full_r <= 1'b0;
      held_r <= 1'b0;
    end else begin
      full_r <= (full_r && !i_swapped) || (set_last && !i_swapped) || held_r;
      held_r <= set_last && i_swapped;
    end
  end

  // Pick the write's format
  always_comb begin
    if (i_fp_valid) begin
      o_wset_valid = fp_write;
      o_wset_group = i_fp_group;
      o_wset_all   = i_fp_all;
      o_wset_data  = i_fp_data;
      o_wset_sel   = '0;
    end else begin
      o_wset_valid = write;
      o_wset_group = s2_group_r;
      o_wset_all   = s2_all_r;
      o_wset_data  = s2_set_r;
      o_wset_sel   = s2_sel_r;
    end
  end

  assign o_kset_full = full_r;

  // Feed the weight sums
  always_comb begin
    if (i_fp_valid) begin
      o_sum_valid = fp_write && i_fp_last;
      o_sum_clear = i_fp_sum_clear;
      o_sum_last  = i_fp_sum_last;
      o_sum_buf   = i_fp_buffer;
      o_sum_zero  = 1'b1;
    end else begin
      o_sum_valid = write && s2_sum_r;
      o_sum_clear = s2_sum_clear_r;
      o_sum_last  = s2_sum_last_r;
      o_sum_buf   = s2_buffer_r;
      o_sum_zero  = 1'b0;
    end
  end

  assign o_busy  = issue || (s1_valid_r && s2_ready) || write || held_r;
  assign o_empty = !s1_valid_r && !s2_valid_r && (group_r == '0);

  // The INT8 sets have no format choice
  logic unused_pass;
  assign unused_pass = i_pass.fp16;

  // Assertions
  a_no_write_while_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wset_valid |-> (!full_r && !held_r) || i_swapped);

  a_one_format :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) !(i_fp_valid && s2_valid_r));

  a_full_falls_after_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swapped |=> !o_kset_full);

  a_swap_of_full_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swapped |-> full_r);

  a_groups_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wset_valid && !o_wset_all && !s2_last_r |=> !o_wset_valid || (o_wset_group == $past(
      o_wset_group
  ) + group_t'(1)));

  a_sel_only_sparse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wset_valid && (i_fp_valid || !s2_sparse_r) |-> (o_wset_sel == '0));

  a_sparse_per_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wset_valid && !i_fp_valid && s2_sparse_r |-> !o_wset_all);

  a_pass_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      (group_r != '0) |-> i_pass_valid);

`ifndef SYNTHESIS
  logic phase_in_range;
  logic phase_zero;

  // Check stride-2 weights
  always_comb begin
    phase_in_range = 1'b1;
    phase_zero = 1'b1;
    for (int o = 0; o < LANES; o++) begin
      for (int i = 0; i < LANES; i++) begin
        if ((signed'(s2_set_r[o][i]) > PHASE_MAX) || (signed'(s2_set_r[o][i]) < -PHASE_MAX)) begin
          phase_in_range = 1'b0;
        end
        if (s2_set_r[o][i] != '0) begin
          phase_zero = 1'b0;
        end
      end
    end
  end

  a_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      s2_valid_r && s2_stride2_r |-> phase_in_range && !s2_all_r);

  a_phase_padding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      s2_valid_r && s2_padding_r |-> phase_zero);
`endif

endmodule
