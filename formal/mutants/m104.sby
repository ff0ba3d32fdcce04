# =============================================================================
# m104.sby : mutant m104 of the coverage scan under the job order
# =============================================================================
# Unbounded proof by k-induction of depth 4. The fault changes only the start
# of the DMA's coverage scan, which it raises on a stored job's claim as well.
# m104.sv runs the scan twice on the same inputs, one started as the shipped
# line starts it and one as the row's line does, beside the APP column loader
# under the DMA's job order, and every other input is free. It proves that
# every claim finds the mutated scan idle, and that both scans give the same
# done and coverage throughout every stream job, the only job that reads
# them. eqy cannot prove this fault, because the scans of the two copies
# differ in reachable states and only the job order keeps them apart.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang sk_cfg_formal.sv sk_pkg.sv sk_input_fifo.sv sk_harq_cov.sv sk_harq_app.sv m104.sv --top sk_m104_cov_fv
prep -top sk_m104_cov_fv

[files]
../sk_cfg_formal.sv
../../rtl/sk_pkg.sv
../../rtl/input/sk_input_fifo.sv
../../rtl/input/sk_harq_cov.sv
../../rtl/input/sk_harq_app.sv
m104.sv
