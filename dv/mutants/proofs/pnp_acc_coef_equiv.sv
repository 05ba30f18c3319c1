// Output coefficients against their mutant

module pnp_acc_coef_equiv (
    input logic [ 2:0] i_form,
    input logic [ 1:0] i_side,
    input logic [31:0] i_slot
);

  pnp_acc_pkg::coef_t design_coef;
  pnp_acc_pkg_mutant::coef_t mutant_coef;

  // Evaluate both functions on every input, enumerated codes and others alike
  assign design_coef = pnp_acc_pkg::coef_side(pnp_acc_pkg::form_e'(i_form), i_side, int'(i_slot));
  assign mutant_coef = pnp_acc_pkg_mutant::coef_side(
      pnp_acc_pkg_mutant::form_e'(i_form), i_side, int'(i_slot)
  );

  always_comb begin
    a_same_coef : assert (design_coef == mutant_coef);
  end

endmodule
