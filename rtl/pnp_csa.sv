// Carry-save adder tree

module pnp_csa #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned COUNT = 3
) (
    input logic [COUNT-1:0][WIDTH-1:0] i_operands,
    output logic [WIDTH-1:0] o_sum,
    output logic [WIDTH-1:0] o_carry
);

  localparam int unsigned ROUNDS = 2 * COUNT;

  // Reduce to two operands
  always_comb begin
    logic [WIDTH-1:0] level[COUNT];
    int count;
    for (int n = 0; n < COUNT; n++) level[n] = i_operands[n];
    count = COUNT;
    for (int round = 0; round < ROUNDS; round++) begin
      logic [WIDTH-1:0] next[COUNT];
      int groups;
      int rest;
      if (count > 2) begin
        for (int n = 0; n < COUNT; n++) next[n] = '0;
        groups = count / 3;
        rest   = count % 3;
        for (int g = 0; g < COUNT / 3; g++) begin
          if (g < groups) begin
            next[2*g] = level[3*g] ^ level[3*g+1] ^ level[3*g+2];
            next[2*g+1] = ((level[3*g] & level[3*g+1]) | (level[3*g] & level[3*g+2])
                | (level[3*g+1] & level[3*g+2])) << 1;
          end
        end
        for (int n = 0; n < 2; n++) begin
          if (n < rest) next[2*groups+n] = level[3*groups+n];
        end
        level = next;
        count = 2 * groups + rest;
      end
    end
    o_sum   = level[0];
    o_carry = (COUNT > 1) ? level[1] : '0;
  end

endmodule
