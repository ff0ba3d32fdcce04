# =============================================================================
# m58.sby : mutant m58 of the code stages under the walk order
# =============================================================================
# Unbounded proof by k-induction of depth 4. m58.sv runs the shipped code
# stages and the copy with the fault of row m58 of dv/mutants.tsv side by side
# on the same inputs. Their upper half follows the walk order of the
# soft-buffer DMA, and every other input is free. eqy cannot prove this fault
# because it cuts both designs at matched registers, which frees the upper
# flag of stage 2.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang sk_cfg_layout.sv sk_pkg.sv sk_input_pkg.sv sk_harq_code.sv m58_sk_harq_code.sv m58.sv --top sk_m58_walk_fv
prep -top sk_m58_walk_fv

[files]
../../rtl/cfg/sk_cfg_layout.sv
../../rtl/sk_pkg.sv
../../rtl/input/sk_input_pkg.sv
../../rtl/input/sk_harq_code.sv
m58_sk_harq_code.sv
m58.sv
