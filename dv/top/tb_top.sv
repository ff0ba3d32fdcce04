// =============================================================================
// tb_top.sv : top-level testbench of the decoder subsystem
// =============================================================================
module tb_top;

  import sk_pkg::*;
  import sk_model_dpi::*;
  import sk_tb_pkg::*;
  import sk_tb_tests::*;
  import sk_tb_xfeat::*;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================
  logic clk = 1'b0;

  always #5 clk = ~clk;

  sk_tb_sys_if sys (.clk(clk));
  sk_tb_apb_if apb (.clk(clk));
  sk_tb_axi_if axi (.clk(clk));
  sk_tb_llr_if llr (.clk(clk));
  sk_tb_hd_if  hd (.clk(clk));

  initial sys.cycle = 0;

  always @(posedge clk) sys.cycle <= sys.cycle + 1;

  // ===========================================================================
  // Reset cycles from the port
  // ===========================================================================
  // Interface Specification, section 3.1: with rst_n low in cycles a to b and
  // high from b + 1, the reset cycles are a to b + 1, so a cycle is a reset
  // cycle when rst_n is low in it or in the cycle before. The cycle before
  // the first one counts as low. The environment keeps the same cycles
  // through out_of_reset(), which this checks against the port.
  logic rst_n_before = 1'b0;
  logic in_reset;

  assign in_reset = sys.rst_n !== 1'b1 || rst_n_before !== 1'b1;

  always @(posedge clk) begin
    if (in_reset !== !out_of_reset(sys))
      tb_error($sformatf("cycle %0d: the environment takes it as %s, the port as %s", sys.cycle,
                         out_of_reset(sys) ? "out of reset" : "a reset cycle",
                         in_reset ? "a reset cycle" : "out of reset"));
    rst_n_before <= sys.rst_n;
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================
  // A netlist's registers switch in the step of their clock edge. Its clock
  // lags by 1 ns, so the testbench samples the ports before they change.
`ifdef SK_GATE_LEVEL
  logic clk_lagged;

  assign #1 clk_lagged = clk;
  `define SK_TB_DUT_CLOCK clk_lagged
`else
  `define SK_TB_DUT_CLOCK clk
`endif

`ifndef SK_GATE_LEVEL
  // The bound checkers are disabled by the internal reset only, and the DUT
  // starts from random register values, so the internal reset is random until
  // the first clock edge. The checkers stay off until it has been seen
  // asserted at a clock edge. A netlist has neither checkers nor the name.
  initial begin
    $assertoff(0, tb_top.dut);
    do @(posedge clk); while (dut.reset_n !== 1'b0);
    $asserton(0, tb_top.dut);
  end
`endif

  sk_ldpc_top dut (
      .clk           (`SK_TB_DUT_CLOCK),
      .rst_n         (sys.rst_n),
      .apb_psel      (apb.psel),
      .apb_penable   (apb.penable),
      .apb_pwrite    (apb.pwrite),
      .apb_paddr     (apb.paddr),
      .apb_pwdata    (apb.pwdata),
      .apb_pstrb     (apb.pstrb),
      .apb_pprot     (apb.pprot),
      .apb_pready    (apb.pready),
      .apb_prdata    (apb.prdata),
      .apb_pslverr   (apb.pslverr),
      .m_axi_awvalid (axi.awvalid),
      .m_axi_awready (axi.awready),
      .m_axi_awid    (axi.awid),
      .m_axi_awaddr  (axi.awaddr),
      .m_axi_awlen   (axi.awlen),
      .m_axi_awsize  (axi.awsize),
      .m_axi_awburst (axi.awburst),
      .m_axi_awcache (axi.awcache),
      .m_axi_awprot  (axi.awprot),
      .m_axi_wvalid  (axi.wvalid),
      .m_axi_wready  (axi.wready),
      .m_axi_wdata   (axi.wdata),
      .m_axi_wstrb   (axi.wstrb),
      .m_axi_wlast   (axi.wlast),
      .m_axi_bvalid  (axi.bvalid),
      .m_axi_bready  (axi.bready),
      .m_axi_bid     (axi.bid),
      .m_axi_bresp   (axi.bresp),
      .m_axi_arvalid (axi.arvalid),
      .m_axi_arready (axi.arready),
      .m_axi_arid    (axi.arid),
      .m_axi_araddr  (axi.araddr),
      .m_axi_arlen   (axi.arlen),
      .m_axi_arsize  (axi.arsize),
      .m_axi_arburst (axi.arburst),
      .m_axi_arcache (axi.arcache),
      .m_axi_arprot  (axi.arprot),
      .m_axi_rvalid  (axi.rvalid),
      .m_axi_rready  (axi.rready),
      .m_axi_rid     (axi.rid),
      .m_axi_rdata   (axi.rdata),
      .m_axi_rresp   (axi.rresp),
      .m_axi_rlast   (axi.rlast),
      .s_llr_tvalid  (llr.tvalid),
      .s_llr_tready  (llr.tready),
      .s_llr_tdata   (llr.tdata),
      .s_llr_tid     (llr.tid),
      .s_llr_tlast   (llr.tlast),
      .time_value    (sys.time_value),
      .time_load     (sys.time_load),
      .m_hd_tvalid   (hd.tvalid),
      .m_hd_tready   (hd.tready),
      .m_hd_tdata    (hd.tdata),
      .m_hd_tlast    (hd.tlast),
      .m_hd_tuser    (hd.tuser),
      .irq           (sys.irq)
  );

  // ===========================================================================
  // Test vectors
  // ===========================================================================
  logic [31:0] vector_mem[VEC_WORDS];

  task automatic load_vectors(tb_env env, string root);
    for (int v = 0; v < VEC_COUNT; v++) begin
      for (int i = 0; i < VEC_WORDS; i++) vector_mem[i] = 32'hx;
      $readmemh($sformatf("%s/dv/tests/cases/vec_%02d.hex", root, v), vector_mem);
      for (int i = 0; i < VEC_WORDS; i++) begin
        if ($isunknown(vector_mem[i])) break;
        env.vec[v].push_back(vector_mem[i]);
      end
    end
  endtask

  // transport blocks of dv/tests/cases/tb_cases.hex
  logic [31:0] tb_case_mem[TB_CASE_WORDS];

  task automatic load_transport_words(tb_env env, string root);
    for (int i = 0; i < TB_CASE_WORDS; i++) tb_case_mem[i] = 32'hx;
    $readmemh($sformatf("%s/dv/tests/cases/tb_cases.hex", root), tb_case_mem);
    for (int i = 0; i < TB_CASE_WORDS; i++) begin
      if ($isunknown(tb_case_mem[i])) break;
      env.tb_words.push_back(tb_case_mem[i]);
    end
  endtask

  // ===========================================================================
  // APP-write monitor on the observation points
  // ===========================================================================
  // A netlist has no observation points, so the gate-level build leaves the
  // monitor out and the scoreboard skips the APP-write count of each record.
  tb_env env;

`ifndef SK_GATE_LEVEL
  sides_t monitor_sides;
  bit     monitor_unknown_seen = 1'b0;

  assign monitor_sides = dut.mon_app_wr_valid;

  // A full job writes both sides with one job ID. Each side of a pair is
  // compared with the model of its own job. Writes in reset cycles are left
  // out, also in cycle b + 1 with rst_n already high, because inputs of cycle
  // a may still move the pipeline before the internal reset clears it.
  always @(posedge clk) begin
    if (!in_reset && env != null) begin
      if ($isunknown(monitor_sides) && !monitor_unknown_seen) begin
        tb_error($sformatf("APP-write valid unknown in cycle %0d", sys.cycle));
        monitor_unknown_seen = 1'b1;
      end
      if (monitor_sides === SIDES_FULL && dut.mon_app_wr_job[SIDE_LOWER] ===
          dut.mon_app_wr_job[SIDE_UPPER]) begin
        env.sb.app_write(int'(dut.mon_app_wr_job[SIDE_LOWER]), int'(dut.mon_app_wr_iter),
                         int'(dut.mon_app_wr_row), int'(dut.mon_app_wr_col),
                         int'(dut.mon_app_wr_rot), dut.mon_app_wr_data, sys.cycle);
      end else begin
        for (int side = 0; side < SIDES; side++)
          if (monitor_sides[side] === 1'b1)
            env.sb.app_write_side(side == SIDE_UPPER ? SIDES_UPPER : SIDES_LOWER,
                                  int'(dut.mon_app_wr_job[side]), int'(dut.mon_app_wr_iter),
                                  int'(dut.mon_app_wr_row), int'(dut.mon_app_wr_col),
                                  int'(dut.mon_app_wr_rot), dut.mon_app_wr_data, sys.cycle);
      end
    end
  end
`endif

  // ===========================================================================
  // Control outputs known from the first cycle after the first reset
  // ===========================================================================
  // Their values in reset cycles are checked below, where that of
  // apb_pslverr, m_axi_wlast and m_hd_tlast has no meaning.
  localparam int CONTROL_COUNT = 12;
  localparam string CONTROL_NAMES[CONTROL_COUNT] = '{
      "irq", "m_hd_tlast", "m_hd_tvalid", "s_llr_tready", "m_axi_rready", "m_axi_arvalid",
      "m_axi_bready", "m_axi_wlast", "m_axi_wvalid", "m_axi_awvalid", "apb_pslverr", "apb_pready"
  };

  logic [CONTROL_COUNT-1:0] control_outputs;
  logic [CONTROL_COUNT-1:0] control_reported = '0;
  logic                     reset_released = 1'b0;
  longint                   release_cycle = 0;

  assign control_outputs = {apb.pready, apb.pslverr, axi.awvalid, axi.wvalid, axi.wlast, axi.bready,
                            axi.arvalid, axi.rready, llr.tready, hd.tvalid, hd.tlast, sys.irq};

  // Each output is reported once, on its first unknown cycle
  always @(posedge clk) begin
    if (!in_reset && !reset_released) begin
      reset_released = 1'b1;
      release_cycle  = sys.cycle;
    end
    if (reset_released) begin
      for (int i = 0; i < CONTROL_COUNT; i++) begin
        if ($isunknown(control_outputs[i]) && !control_reported[i]) begin
          tb_error($sformatf("%s unknown in cycle %0d, %0d cycles after the first cycle after reset",
                             CONTROL_NAMES[i], sys.cycle, sys.cycle - release_cycle));
          control_reported[i] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // No port offers or accepts a transfer in reset
  // ===========================================================================
  // Every reset cycle, from the first cycle with rst_n low (also that of the
  // first reset, at time 0) to the first cycle with rst_n high
  always @(posedge clk) begin
    if (in_reset)
      tb_check({apb.pready, axi.awvalid, axi.wvalid, axi.bready, axi.arvalid, axi.rready,
                llr.tready, hd.tvalid, sys.irq} === '0,
               $sformatf("cycle %0d, rst_n %b: ready, valid or irq not 0 in a reset cycle: %b",
                         sys.cycle, sys.rst_n,
                         {apb.pready, axi.awvalid, axi.wvalid, axi.bready, axi.arvalid, axi.rready,
                          llr.tready, hd.tvalid, sys.irq}));
  end

  // ===========================================================================
  // Test selection and watchdog
  // ===========================================================================
  initial begin
    string           test;
    string           root;
    longint unsigned seed;
    longint          max_cycles;
    tb_xfeat         xfeat;

    if (!$value$plusargs("test=%s", test)) test = "smoke_bg2";
    if (!$value$plusargs("root=%s", root)) root = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = cycle_limit(test);
    void'($value$plusargs("error_limit=%d", error_print_limit));

    sys.rst_n = 1'b0;
    sys.time_load = 1'b0;
    sys.time_value = '0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    apb.pstrb = '0;
    apb.pprot = '0;

    if (sk_model_init($sformatf("%s/rtl/gen/sk_sched_pkg.sv", root), LANES, ZC_MAX, E_MAX) != 0) begin
      $display("model: %s", sk_model_error());
      $display("TEST FAILED");
      $fatal(1, "model tables not loaded");
    end

    env = new(sys, apb, axi, llr, hd, seed);
`ifdef SK_GATE_LEVEL
    env.sb.check_app_writes = 1'b0;
`endif
    load_vectors(env, root);
    load_transport_words(env, root);
    $display("test %s seed %0d build LANES %0d ZC_MAX %0d E_MAX %0d", test, seed, LANES, ZC_MAX,
             E_MAX);

    fork
      begin
        env.start();
        env.apply_reset(10);
        if (test == "xfeat_random") begin
          xfeat = new(env);
          xfeat.run();
        end else begin
          env.run_test(test);
        end
      end
      begin
        wait (sys.cycle >= max_cycles);
        tb_error($sformatf("watchdog: test %s still running after %0d cycles", test, max_cycles));
      end
    join_any

    if (error_count == 0 && check_count > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", error_count);
      $fatal(1, "test %s failed", test);
    end
  end

endmodule
