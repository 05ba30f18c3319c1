# Mutant M35, the first value of a coefficient in coef_side

[tasks]
equiv

[options]
equiv: mode prove
equiv: depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang pnp_pkg.sv pnp_acc_pkg.sv pnp_acc_pkg_mutant.sv pnp_acc_coef_equiv.sv --top pnp_acc_coef_equiv
prep -top pnp_acc_coef_equiv

[files]
{root}/rtl/pnp_pkg.sv
{root}/rtl/pnp_acc_pkg.sv
{mutant}
{root}/dv/mutants/proofs/pnp_acc_coef_equiv.sv
