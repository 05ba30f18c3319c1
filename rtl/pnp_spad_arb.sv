// Scratchpad bank arbiter

module pnp_spad_arb
  import pnp_pkg::*;
#(
    parameter int unsigned REQS = 28,
    parameter int unsigned HOT_REQS = ITX_PORTS,
    parameter int unsigned BANK_W = $clog2(SPAD_BANKS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [REQS-1:0] i_valid,
    input logic [REQS-1:0][BANK_W-1:0] i_bank,
    output logic [REQS-1:0] o_gnt
);

  // A lane that has lost SPAD_AGE_MAX cycles is overtaken only by aged lanes that
  // waited longer, each of them once, so every lane waits at most this long.
  localparam int unsigned AGE_BOUND = SPAD_AGE_MAX + REQS - 1;
  localparam int unsigned AGE_W = $clog2(AGE_BOUND + 2);
  localparam int unsigned AGE_SAT = (1 << AGE_W) - 1;
  localparam int unsigned KEY_W = AGE_W + 2;
  localparam int unsigned BANKS = 1 << BANK_W;

  typedef logic [AGE_W-1:0] age_t;
  typedef logic [KEY_W-1:0] key_t;
  typedef logic [BANK_W-1:0] bank_t;

  age_t [REQS-1:0] age_r;
  age_t [REQS-1:0] age_nxt;
  age_t [REQS-1:0] age_up;
  logic [REQS-1:0] restart;
  bank_t [REQS-1:0] held_bank_r;
  logic [REQS-1:0] aged;
  key_t [REQS-1:0] key_up;
  key_t [REQS-1:0] key_new;
  logic [REQS-1:0][REQS-1:0] beats_up_up;
  logic [REQS-1:0][REQS-1:0] beats_up_new;
  logic [REQS-1:0][REQS-1:0] beats_new_up;
  logic [REQS-1:0][REQS-1:0] beats_nxt;
  logic [REQS-1:0][REQS-1:0] beats_r;
  logic [REQS-1:0][BANKS-1:0] aged_ahead;
  logic [REQS-1:0] aged_blocked;
  logic [REQS-1:0][REQS-1:0] blocked_by;

  // Rank of a lane from its age: aged lanes, then input transform, then others,
  // oldest first
  function automatic key_t key_of(input age_t age, input logic hot);
    logic old_enough;
    old_enough = age >= age_t'(SPAD_AGE_MAX);
    return {old_enough, hot && !old_enough, age};
  endfunction

  // Order a pair, lower index first on equal rank
  function automatic logic ahead(input key_t key_m, input key_t key_l, input logic m_first);
    return m_first ? (key_m >= key_l) : (key_m > key_l);
  endfunction

  // Rank every lane for the next cycle both ways, as if it loses now or as if it
  // starts again. The grants only pick between them, so the order of every pair is a
  // register and no age comparison lies between a request and its grant.
  always_comb begin
    for (int l = 0; l < REQS; l++) begin
      aged[l] = age_r[l] >= age_t'(SPAD_AGE_MAX);
      age_up[l] = (age_r[l] == age_t'(AGE_SAT)) ? age_r[l] : age_r[l] + age_t'(1);
      key_up[l] = key_of(age_up[l], l < HOT_REQS);
      key_new[l] = key_of('0, l < HOT_REQS);
    end
    for (int l = 0; l < REQS; l++) begin
      for (int m = 0; m < REQS; m++) begin
        beats_up_up[m][l]  = (m != l) && ahead(key_up[m], key_up[l], m < l);
        beats_up_new[m][l] = (m != l) && ahead(key_up[m], key_new[l], m < l);
        beats_new_up[m][l] = (m != l) && ahead(key_new[m], key_up[l], m < l);
      end
    end
  end

  // Mark the banks of aged other lanes from registers. An aged lane has held its
  // request since it first lost, so its bank is last cycle's, and the input
  // transform's grants never wait on the other requesters' address inputs.
  always_comb begin
    for (int l = 0; l < REQS; l++) begin
      for (int b = 0; b < BANKS; b++) begin
        aged_ahead[l][b] = 1'b0;
        for (int m = HOT_REQS; m < REQS; m++) begin
          if (m != l) begin
            aged_ahead[l][b] = aged_ahead[l][b] |
                (aged[m] && (held_bank_r[m] == bank_t'(b)) && beats_r[m][l]);
          end
        end
      end
      aged_blocked[l] = aged_ahead[l][i_bank[l]];
    end
  end

  // Find the better live requests at each lane's bank. The input transform
  // always beats a fresh request of another requester.
  always_comb begin
    for (int l = 0; l < REQS; l++) begin
      for (int m = 0; m < REQS; m++) begin
        if (m < HOT_REQS) begin
          blocked_by[l][m] = i_valid[m] && (i_bank[m] == i_bank[l]) && beats_r[m][l];
        end else if (l >= HOT_REQS) begin
          blocked_by[l][m] = i_valid[m] && !aged[m] && (i_bank[m] == i_bank[l]) && beats_r[m][l];
        end else begin
          blocked_by[l][m] = 1'b0;
        end
      end
    end
  end

  // Grant unbeaten lanes
  always_comb begin
    for (int l = 0; l < REQS; l++) begin
      o_gnt[l] = i_valid[l] && !aged_blocked[l] && !(|blocked_by[l]);
    end
  end

  // Count consecutive lost cycles
  always_comb begin
    for (int l = 0; l < REQS; l++) begin
      restart[l] = !i_valid[l] || o_gnt[l];
      age_nxt[l] = restart[l] ? '0 : age_up[l];
    end
  end

  // Order pairs for next cycle
  always_comb begin
    for (int l = 0; l < REQS; l++) begin
      for (int m = 0; m < REQS; m++) begin
        if (restart[m] && restart[l]) begin
          beats_nxt[m][l] = (m != l) && ahead(key_new[m], key_new[l], m < l);
        end else if (restart[m]) begin
          beats_nxt[m][l] = beats_new_up[m][l];
        end else if (restart[l]) begin
          beats_nxt[m][l] = beats_up_new[m][l];
        end else begin
          beats_nxt[m][l] = beats_up_up[m][l];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else begin
      age_r <= age_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < REQS; l++) begin
        for (int m = 0; m < REQS; m++) begin
          beats_r[m][l] <= (m != l) && ahead(key_new[m], key_new[l], m < l);
        end
      end
    end else begin
      beats_r <= beats_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    held_bank_r <= i_bank;
  end

  // Assertions
  for (genvar l = 0; l < REQS; l++) begin : g_lane_checks
    a_age_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) age_r[l] <= age_t'(AGE_BOUND));

    for (genvar m = 0; m < REQS; m++) begin : g_order
      a_order_matches_ages :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) beats_r[m][l] == ((m != l) && ahead(
          key_of(age_r[m], m < HOT_REQS), key_of(age_r[l], l < HOT_REQS), m < l
      )));
    end

    a_aged_request_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        age_r[l] != '0 |-> i_valid[l] && (i_bank[l] == held_bank_r[l]));

    for (genvar m = l + 1; m < REQS; m++) begin : g_pair
      a_one_grant_per_bank :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(o_gnt[l] && o_gnt[m] && (i_bank[l] == i_bank[m])));
    end

    a_grant_needs_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gnt[l] |-> i_valid[l]);
  end

endmodule
