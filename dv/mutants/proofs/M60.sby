# Mutant M60, the reset value of last_group_r

[tasks]
equiv

[options]
equiv: mode prove
equiv: depth 3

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
# Compare every output and every register but last_group_r in every cycle. The
# register itself differs in the cycle after each reset or clear, so it is left out.
expose -dff pnp_seq_tiler/w:* pnp_seq_tiler/w:last_group_r %d
expose -dff pnp_seq_tiler_mutant/w:* pnp_seq_tiler_mutant/w:last_group_r %d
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
