# =============================================================================
# m16.eqy : mutant m16 of the check-node lane proved equivalent
# =============================================================================
# The gold design is the lane as shipped. The gate is the same file with the
# fault of row m16 of dv/mutants.tsv: the clamp constant 31 is cast to 9 bits
# instead of 8, which changes no value of the 8-bit compare.
[gold]
read_slang ../../rtl/cfg/sk_cfg_layout.sv ../../rtl/sk_pkg.sv ../../rtl/dec/sk_cnu_lane.sv --top sk_cnu_lane
prep -top sk_cnu_lane

[gate]
read_slang ../../rtl/cfg/sk_cfg_layout.sv ../../rtl/sk_pkg.sv m16_sk_cnu_lane.sv --top sk_cnu_lane
prep -top sk_cnu_lane

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
