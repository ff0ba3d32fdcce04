# =============================================================================
# sk_harq_dma.sby : soft-buffer read and write order of the HARQ DMA
# =============================================================================
# Unbounded proof by k-induction of depth 4. The harness states how the job
# state, the write record, the header phase and the read bookkeeping relate,
# so every property holds in every reachable state. Each job's stored format,
# level table and stored bit are free inputs. Beside the read-after-write
# order it proves the write-after-read order of stored jobs: no write reaches
# a beat or a buffer while a stored job's read of it lacks its last beat, and a
# stored job writes nothing. The coverage scan, the APP column loader and the
# read data buffer give free outputs, which only widens the behaviour.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang sk_cfg_formal.sv sk_pkg.sv sk_ram_pkg.sv sk_input_pkg.sv fakeregfile_64x64_free.sv sk_ram_1r1w_macro.sv sk_ram_1r1w.sv sk_job_if.sv sk_cbuf_if.sv sk_app_load_if.sv sk_axi_if.sv sk_input_fifo.sv sk_harq_rd.sv sk_harq_wr.sv sk_harq_cov_free.sv sk_harq_app_free.sv sk_harq_code.sv sk_harq_dma.sv sk_harq_dma_fv.sv --top sk_harq_dma_fv
setundef -undriven -anyseq
prep -top sk_harq_dma_fv

[files]
sk_cfg_formal.sv
../rtl/sk_pkg.sv
../rtl/ram/sk_ram_pkg.sv
../rtl/input/sk_input_pkg.sv
fakeregfile_64x64_free.sv
../rtl/ram/sk_ram_1r1w_macro.sv
../rtl/ram/sk_ram_1r1w.sv
../rtl/if/sk_job_if.sv
../rtl/if/sk_cbuf_if.sv
../rtl/if/sk_app_load_if.sv
../rtl/if/sk_axi_if.sv
../rtl/input/sk_input_fifo.sv
../rtl/input/sk_harq_rd.sv
../rtl/input/sk_harq_wr.sv
sk_harq_cov_free.sv
sk_harq_app_free.sv
../rtl/input/sk_harq_code.sv
../rtl/input/sk_harq_dma.sv
sk_harq_dma_fv.sv
