# Mutant M58, the store rows minimum with < made <=

[tasks]
equiv

[options]
equiv: mode prove
equiv: depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions pnp_pkg.sv pnp_seq_pkg.sv pnp_csel_add.sv pnp_seq_strip.sv pnp_seq_payload.sv pnp_seq_tiler.sv pnp_seq_tiler_mutant.sv --top pnp_seq_tiler --top pnp_seq_tiler_mutant
# Keep both tops, which the frontend marks as one
setattr -mod -unset top
hierarchy -check
proc
flatten
memory_map
opt_clean
# Compare every output and every register in every cycle
expose -dff pnp_seq_tiler/w:*
expose -dff pnp_seq_tiler_mutant/w:*
miter -equiv -flatten -make_assert pnp_seq_tiler pnp_seq_tiler_mutant miter
hierarchy -top miter
# Give both copies the same power-up state
setundef -undriven -zero -init

[files]
{root}/rtl/pnp_pkg.sv
{root}/rtl/pnp_seq_pkg.sv
{root}/rtl/pnp_csel_add.sv
{root}/rtl/pnp_seq_strip.sv
{root}/rtl/pnp_seq_payload.sv
{root}/rtl/pnp_seq_tiler.sv
{mutant}
