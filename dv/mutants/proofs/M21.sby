# Mutant M21, the reset value of claim_ctx_r

[tasks]
claim
equiv

[options]
claim: mode prove
claim: depth 3
equiv: mode bmc
equiv: depth 12

[engines]
smtbmc bitwuzla

[script]
claim: read_slang pnp_pkg.sv pnp_fp_pkg.sv pnp_vpu_pkg.sv pnp_csel_add.sv pnp_fp_norm.sv pnp_fp_add.sv pnp_fp_mul.sv pnp_vpu_lane.sv pnp_vpu_pack.sv pnp_vpu_fp_lane.sv pnp_vpu_pool.sv pnp_vpu_ctx.sv pnp_vpu_bq.sv pnp_vpu_oq.sv pnp_vpu.sv pnp_vpu_claim.sv --top pnp_vpu_claim
claim: prep -top pnp_vpu_claim
equiv: read_slang pnp_pkg.sv pnp_fp_pkg.sv pnp_vpu_pkg.sv pnp_csel_add.sv pnp_fp_norm.sv pnp_fp_add.sv pnp_fp_mul.sv pnp_vpu_lane.sv pnp_vpu_pack.sv pnp_vpu_fp_lane.sv pnp_vpu_pool.sv pnp_vpu_ctx.sv pnp_vpu_bq.sv pnp_vpu_oq.sv pnp_vpu.sv pnp_vpu_mutant.sv pnp_vpu_equiv.sv --top pnp_vpu_equiv
equiv: prep -top pnp_vpu_equiv
memory_map
opt_clean
# Read an array outside its range as any value, or as zero in both copies
claim: setundef -undriven -anyseq
# Give both copies the same power-up state
equiv: setundef -undriven -zero -init

[files]
{root}/rtl/pnp_pkg.sv
{root}/rtl/pnp_fp_pkg.sv
{root}/rtl/pnp_vpu_pkg.sv
{root}/rtl/pnp_csel_add.sv
{root}/rtl/pnp_fp_norm.sv
{root}/rtl/pnp_fp_add.sv
{root}/rtl/pnp_fp_mul.sv
{root}/rtl/pnp_vpu_lane.sv
{root}/rtl/pnp_vpu_pack.sv
{root}/rtl/pnp_vpu_fp_lane.sv
{root}/rtl/pnp_vpu_pool.sv
{root}/rtl/pnp_vpu_ctx.sv
{root}/rtl/pnp_vpu_bq.sv
{root}/rtl/pnp_vpu_oq.sv
{root}/rtl/pnp_vpu.sv
{mutant}
{root}/dv/mutants/proofs/pnp_vpu_claim.sv
{root}/dv/mutants/proofs/pnp_vpu_equiv.sv
