# =============================================================================
# m79.sby : mutant m79 of the AXI arbiter beside the offset loader
# =============================================================================
# Unbounded proof by k-induction of depth 4. m79.sv runs the shipped arbiter
# and the copy with the fault of row m79 of dv/mutants.tsv side by side on the
# same inputs, with the offset loader's write channels held as that loader
# drives them, and compares every output. The fault clears the loader's
# AWREADY, which no write address of that requester can raise.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang sk_cfg_layout.sv sk_pkg.sv sk_axi_if.sv sk_axi_arbiter.sv m79_sk_axi_arbiter.sv m79.sv --top sk_m79_arbiter_fv
prep -top sk_m79_arbiter_fv

[files]
../../rtl/cfg/sk_cfg_layout.sv
../../rtl/sk_pkg.sv
../../rtl/if/sk_axi_if.sv
../../rtl/front/sk_axi_arbiter.sv
m79_sk_axi_arbiter.sv
m79.sv
