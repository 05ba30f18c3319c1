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

  // A lane that has lost SPAD_AGE_MAX cycles is overtaken only by lanes that
  // waited longer, so the wait is bounded by the other aged lanes.
  localparam int unsigned AGE_BOUND = SPAD_AGE_MAX + (REQS - HOT_REQS) - 1;
  localparam int unsigned AGE_W = $clog2(AGE_BOUND + 2);
  localparam int unsigned AGE_SAT = (1 << AGE_W) - 1;
  localparam int unsigned KEY_W = AGE_W + 2;

  typedef logic [AGE_W-1:0] age_t;
  typedef logic [KEY_W-1:0] key_t;

  age_t [REQS-1:0] age_r;
  age_t [REQS-1:0] age_nxt;
  key_t [REQS-1:0] key;
  logic [REQS-1:0][REQS-1:0] beats;
  logic [REQS-1:0][REQS-1:0] blocked_by;

  // Rank lanes: aged others, then input transform, then others, oldest first
  always_comb begin
    for (int l = 0; l < REQS; l++) begin
      if (l < HOT_REQS) begin
        key[l] = {1'b0, 1'b1, age_r[l]};
      end else begin
        key[l] = {age_r[l] >= age_t'(SPAD_AGE_MAX), 1'b0, age_r[l]};
      end
    end
  end

  // Order every pair, lower index first on equal rank
  always_comb begin
    for (int l = 0; l < REQS; l++) begin
      for (int m = 0; m < REQS; m++) begin
        if (m == l) begin
          beats[m][l] = 1'b0;
        end else if (m < l) begin
          beats[m][l] = key[m] >= key[l];
        end else begin
          beats[m][l] = key[m] > key[l];
        end
      end
    end
  end

  // Grant a lane that no better lane meets at its bank
  always_comb begin
    for (int l = 0; l < REQS; l++) begin
      for (int m = 0; m < REQS; m++) begin
        blocked_by[l][m] = i_valid[m] && (i_bank[m] == i_bank[l]) && beats[m][l];
      end
      o_gnt[l] = i_valid[l] && !(|blocked_by[l]);
    end
  end

  // Count consecutive lost cycles
  always_comb begin
    for (int l = 0; l < REQS; l++) begin
      if (!i_valid[l] || o_gnt[l]) begin
        age_nxt[l] = '0;
      end else if (age_r[l] == age_t'(AGE_SAT)) begin
        age_nxt[l] = age_r[l];
      end else begin
        age_nxt[l] = age_r[l] + age_t'(1);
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

  // Assertions
  for (genvar l = 0; l < REQS; l++) begin : g_lane_checks
    if (l >= HOT_REQS) begin : g_aged
      a_age_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) age_r[l] <= age_t'(AGE_BOUND));
    end
    for (genvar m = l + 1; m < REQS; m++) begin : g_pair
      a_one_grant_per_bank :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(o_gnt[l] && o_gnt[m] && (i_bank[l] == i_bank[m])));
    end
    a_grant_needs_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gnt[l] |-> i_valid[l]);
  end

endmodule
