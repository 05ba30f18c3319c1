// Parallel-prefix adder

module pnp_ktx_add #(
    parameter int unsigned WIDTH = 32
) (
    input logic [WIDTH-1:0] i_a,
    input logic [WIDTH-1:0] i_b,
    input logic i_carry,
    output logic [WIDTH-1:0] o_sum
);

  localparam int unsigned LEVELS = $clog2(WIDTH);

  // Combine generate and propagate
  always_comb begin
    logic [WIDTH-1:0] half_sum;
    logic [WIDTH-1:0] generate_bits;
    logic [WIDTH-1:0] propagate_bits;
    logic [WIDTH-1:0] generate_next;
    logic [WIDTH-1:0] propagate_next;
    half_sum = i_a ^ i_b;
    generate_bits = i_a & i_b;
    propagate_bits = half_sum;
    generate_bits[0] = generate_bits[0] | (propagate_bits[0] & i_carry);
    for (int level = 0; level < LEVELS; level++) begin
      generate_next  = generate_bits;
      propagate_next = propagate_bits;
      for (int b = 0; b < WIDTH; b++) begin
        if (b >= (1 << level)) begin
          generate_next[b]  = generate_bits[b] | (propagate_bits[b] & generate_bits[b-(1<<level)]);
          propagate_next[b] = propagate_bits[b] & propagate_bits[b-(1<<level)];
        end
      end
      generate_bits  = generate_next;
      propagate_bits = propagate_next;
    end
    o_sum = half_sum ^ {generate_bits[WIDTH-2:0], i_carry};
  end

endmodule
