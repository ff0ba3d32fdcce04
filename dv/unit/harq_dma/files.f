rtl/cfg/sk_cfg_product.sv
rtl/sk_pkg.sv
rtl/if/sk_job_if.sv
rtl/if/sk_cbuf_if.sv
rtl/if/sk_app_load_if.sv
rtl/if/sk_axi_if.sv
rtl/ram/sk_ram_pkg.sv
rtl/input/sk_input_pkg.sv
rtl/ram/sk_ram_1r1w.sv
rtl/ram/sk_ram_1r1w_macro.sv
-f rtl/ram/models.f
rtl/input/sk_input_fifo.sv
rtl/input/sk_input_fifo_chk.sv
rtl/input/sk_harq_rd.sv
rtl/input/sk_harq_wr.sv
rtl/input/sk_harq_cov.sv
rtl/input/sk_harq_app.sv
rtl/input/sk_harq_code.sv
rtl/input/sk_harq_dma.sv
dv/unit/harq_dma/tb_harq_dma.sv
rtl/input/sk_harq_dma_chk.sv
