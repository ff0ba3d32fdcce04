// =============================================================================
// tb_tests.sv : top-level test environment and test cases
// =============================================================================
package sk_tb_tests;

  import sk_pkg::*;
  import sk_model_dpi::*;
  import sk_tb_pkg::*;

  localparam int VEC_WORDS = 8192;
  localparam int VEC_COUNT = 10;
  localparam int VEC_MAGIC = 32'h534B_5643;

  // vector indices of dv/tests/cases
  localparam int V_SMOKE_BG2 = 0;
  localparam int V_SMOKE_BG1 = 1;
  localparam int V_BG2_ZC32 = 2;
  localparam int V_BG1_REP = 3;
  localparam int V_ZC2 = 4;
  localparam int V_BG2_RV3 = 5;
  localparam int V_HARQ_RV0 = 6;
  localparam int V_HARQ_RV2 = 7;
  localparam int V_BG1_E4096 = 8;
  localparam int V_BG1_ZC32 = 9;

  localparam longint unsigned OFS_IMAGE_ADDR = 40'h00_0003_0000;
  localparam longint unsigned SB_BASE = 40'h00_0010_0000;

  class tb_env;
    virtual sk_tb_sys_if sys;
    tb_rng               rng;
    tb_timer             timer;
    tb_dram              dram;
    tb_llr_source        source;
    tb_hd_sink           sink;
    tb_scoreboard        sb;
    tb_host              host;
    int unsigned         vec[VEC_COUNT][$];
    int                  next_id = 1;
    int                  next_buffer = 0;
    string               test_name;

    function new(virtual sk_tb_sys_if sys, virtual sk_tb_apb_if apb, virtual sk_tb_axi_if axi,
                 virtual sk_tb_llr_if llr, virtual sk_tb_hd_if hd, longint unsigned seed);
      this.sys = sys;
      rng = new(seed);
      timer = new(sys);
      dram = new(axi, sys, rng);
      source = new(llr, sys, rng);
      sink = new(hd, sys, rng);
      sb = new(sys, timer, dram);
      host = new(apb, sys, dram, sb, rng);
    endfunction

    // -------------------------------------------------------------------------
    // Background processes
    // -------------------------------------------------------------------------
    task start();
      fork
        timer.run();
        dram.run();
        source.run();
        sink.run();
        host.service();
        collect();
      join_none
    endtask

    task collect();
      forever begin
        @(posedge sys.clk);
        sb.drain_write_events();
        if (sink.done.size() > 0) sb.take_packets(sink.done);
      end
    endtask

    task cycles(int n);
      repeat (n) @(posedge sys.clk);
    endtask

    // reset of the block with the memory behind it
    task apply_reset(int length = 8);
      @(negedge sys.clk);
      sys.rst_n = 0;
      host.service_on = 0;
      dram.reset();
      source.flush();
      sink.flush();
      sb.drop_all();
      sk_model_reset();
      repeat (length) @(negedge sys.clk);
      sys.rst_n = 1;
      timer.restart(sys.cycle);
      host.service_on = 1;
    endtask

    // -------------------------------------------------------------------------
    // Jobs
    // -------------------------------------------------------------------------
    function longint unsigned new_buffer();
      return SB_BASE + 64'h1000 * next_buffer++;
    endfunction

    function tb_job from_vector(int index);
      tb_job j;
      int unsigned w[$] = vec[index];
      if (w.size() < 16 || w[0] != VEC_MAGIC) begin
        tb_error($sformatf("test vector %0d missing or malformed", index));
        j = new(next_id++, 2, 16);
        j.e = 32;
        repeat (32) j.llr.push_back(0);
        return j;
      end
      j = new(next_id++, w[1], w[2]);
      j.qm = w[3];
      j.e = w[4];
      j.rv = w[5];
      j.ncb = w[6];
      j.filler = w[7];
      j.crc_type = w[8];
      j.llr_scale = w[9];
      j.min_iter = w[11];
      j.max_iter = w[12];
      j.et_enable = w[13];
      for (int i = 0; i < j.e; i++) j.llr.push_back(byte'(w[16+i]));
      j.name = $sformatf("vec_%02d", index);
      j.sb_addr = new_buffer();
      return j;
    endfunction

    function int pick_zc();
      int sizes[$];
      for (int z = 2; z <= ZC_MAX; z++) if (sk_model_zc_set(z) >= 0) sizes.push_back(z);
      return sizes[rng.range(0, sizes.size() - 1)];
    endfunction

    function tb_job random_job(int zc = 0);
      tb_job j;
      int bg = rng.range(1, 2);
      int k, n, length;
      int qms[5] = '{1, 2, 4, 6, 8};
      if (zc == 0) zc = pick_zc();
      j = new(next_id++, bg, zc);
      k = j.k_full();
      n = (bg == 1 ? 66 : 50) * zc;
      j.qm = qms[rng.range(0, 4)];
      j.rv = rng.range(0, 3);
      j.filler = rng.chance(50) ? 0 : rng.range(0, (k - 2 * zc - 1) < 3 * zc ? k - 2 * zc - 1 : 3 * zc);
      j.ncb = rng.chance(60) ? n : rng.range(k - 2 * zc + 1, n);
      length = j.ncb - j.filler;
      j.e = j.qm * rng.range(1, (3 * length < E_MAX ? 3 * length : E_MAX) / j.qm);
      j.crc_type = rng.range(0, 3);
      j.llr_scale = rng.chance(50) ? 16 : rng.range(1, 255);
      j.max_iter = rng.range(1, 6);
      j.min_iter = rng.range(1, j.max_iter);
      j.et_enable = rng.chance(50);
      j.ofs_bank = rng.range(0, 1);
      for (int i = 0; i < j.e; i++) j.llr.push_back(byte'(rng.range(-128, 127)));
      j.name = "random";
      j.sb_addr = new_buffer();
      return j;
    endfunction

    // -------------------------------------------------------------------------
    // Offset tables
    // -------------------------------------------------------------------------
    function void table_image(string kind, int value, ref byte image[]);
      image = new[OFS_IMAGE_BYTES];
      for (int i = 0; i < OFS_IMAGE_BYTES; i++) begin
        if (i >= (20 * (EDGES_BG1 + EDGES_BG2) + 1) / 2) image[i] = 0;
        else if (kind == "zero") image[i] = 0;
        else if (kind == "uniform") image[i] = byte'((value << 4) | value);
        else image[i] = byte'(rng.range(0, 255));
      end
    endfunction

    task load_table(int bank, string kind, int value = 1, bit wait_done = 1, int slot = 0);
      byte image[];
      table_image(kind, value, image);
      host.load_offsets(bank, image, OFS_IMAGE_ADDR + 64'h2000 * slot, 0, wait_done);
    endtask

    // -------------------------------------------------------------------------
    // Completion
    // -------------------------------------------------------------------------
    task wait_records(int limit = 200000);
      int waited = 0;
      while (sb.outstanding() > 0 && waited < limit) begin
        @(posedge sys.clk);
        waited++;
      end
      cycles(3000);
      host.drain_completions();
      cycles(200);
    endtask

    task finish_test();
      sb.final_check();
      tb_note($sformatf("%s: %0d records, %0d APP writes compared, %0d checks, %0d errors",
                        test_name, sb.records, sb.app_writes, check_count, error_count));
    endtask

    // =========================================================================
    // Tests
    // =========================================================================
    task run_test(string name);
      test_name = name;
      case (name)
        "smoke_bg2":          t_smoke(V_SMOKE_BG2);
        "smoke_bg1":          t_smoke(V_SMOKE_BG1);
        "back_to_back":       t_back_to_back();
        "random_jobs":        t_random_jobs();
        "repetition":         t_repetition();
        "min_zc":             t_min_zc();
        "retx_outstanding":   t_retx_outstanding();
        "bank_swap":          t_bank_swap();
        "deadline_past":      t_deadline_past();
        "time_load":          t_time_load();
        "reset_mid":          t_reset_mid();
        "apb_first_cycle":    t_apb_first_cycle();
        "err_invalid":        t_err_invalid();
        "err_stray":          t_err_stray();
        "err_later_packet":   t_err_later_packet();
        "err_nodata":         t_err_nodata();
        "err_length":         t_err_length();
        "err_sb_read":        t_err_sb_read();
        "err_sb_write":       t_err_sb_write();
        "err_bank_invalid":   t_err_bank_invalid();
        "err_fetch":          t_err_fetch();
        default: tb_error($sformatf("unknown test %s", name));
      endcase
      finish_test();
    endtask

    task submit_and_send(tb_job j);
      host.submit(j);
      if (j.send_packet) source.send(j);
    endtask

    task t_smoke(int index);
      tb_job j;
      host.init();
      load_table(0, "zero");
      j = from_vector(index);
      submit_and_send(j);
      wait_records();
    endtask

    task t_back_to_back();
      int order[8] = '{V_SMOKE_BG2, V_SMOKE_BG1, V_BG2_ZC32, V_BG1_REP, V_ZC2, V_BG2_RV3,
                       V_BG1_E4096, V_BG1_ZC32};
      host.init();
      load_table(0, "uniform", 1);
      sink.ready_pct = 25;
      source.gap_pct = 5;
      foreach (order[i]) begin
        tb_job j = from_vector(order[i]);
        j.et_enable = i % 2;
        submit_and_send(j);
      end
      wait_records();
    endtask

    task t_random_jobs();
      int count = 12;
      void'($value$plusargs("jobs=%d", count));
      host.init();
      load_table(0, "random");
      load_table(1, "uniform", rng.range(0, 3), 1, 1);
      for (int i = 0; i < count; i++) begin
        tb_job j = random_job();
        sink.ready_pct = rng.range(20, 100);
        submit_and_send(j);
        if (rng.chance(30)) begin
          // retransmission on the same buffer and geometry
          tb_job r = random_job();
          r.bg = j.bg;
          r.zc = j.zc;
          r.ncb = j.ncb;
          r.filler = j.filler;
          r.sb_addr = j.sb_addr;
          r.new_data = 0;
          r.e = r.qm * rng.range(1, (3 * (r.ncb - r.filler) < E_MAX ? 3 * (r.ncb - r.filler) : E_MAX) / r.qm);
          r.llr.delete();
          for (int k = 0; k < r.e; k++) r.llr.push_back(byte'(rng.range(-128, 127)));
          submit_and_send(r);
          i++;
        end
      end
      wait_records();
    endtask

    // old +31 and three values of -20 give -29
    task t_repetition();
      tb_job a, b;
      host.init();
      load_table(0, "zero");
      a = new(next_id++, 2, 4);
      a.e = 200;
      a.sb_addr = new_buffer();
      a.name = "strong old";
      for (int i = 0; i < a.e; i++) a.llr.push_back(8'sd127);
      submit_and_send(a);
      b = new(next_id++, 2, 4);
      b.e = 600;
      b.new_data = 0;
      b.sb_addr = a.sb_addr;
      b.name = "three repeats";
      for (int i = 0; i < b.e; i++) b.llr.push_back(-8'sd20);
      submit_and_send(b);
      submit_and_send(from_vector(V_BG1_REP));
      wait_records();
    endtask

    task t_min_zc();
      host.init();
      load_table(0, "uniform", 1);
      submit_and_send(from_vector(V_ZC2));
      for (int i = 0; i < 4; i++) submit_and_send(random_job(2));
      wait_records();
    endtask

    task t_retx_outstanding();
      tb_job a, b;
      host.init();
      load_table(0, "zero");
      dram.lat_min = 150;
      dram.lat_max = 200;
      a = from_vector(V_HARQ_RV0);
      b = from_vector(V_HARQ_RV2);
      b.new_data = 0;
      b.sb_addr = a.sb_addr;
      submit_and_send(a);
      submit_and_send(b);
      wait_records();
    endtask

    task t_bank_swap();
      tb_job a, b;
      int waited = 0;
      host.init();
      load_table(0, "zero");
      a = from_vector(V_BG1_ZC32);
      a.et_enable = 0;
      submit_and_send(a);
      while (a.writes_seen == 0 && waited < 100000) begin
        @(posedge sys.clk);
        waited++;
      end
      tb_check(a.writes_seen > 0, "no APP write before the bank swap");
      load_table(0, "uniform", 2, 1, 1);
      b = from_vector(V_SMOKE_BG2);
      submit_and_send(b);
      wait_records();
    endtask

    task t_deadline_past();
      tb_job a, b, c;
      host.init();
      load_table(0, "zero");
      cycles(2000);
      a = from_vector(V_SMOKE_BG2);
      a.deadline = 100;
      submit_and_send(a);
      b = from_vector(V_BG2_ZC32);
      b.deadline = timer.time_at(sys.cycle) + 6000;
      b.max_iter = 8;
      b.et_enable = 0;
      submit_and_send(b);
      c = from_vector(V_SMOKE_BG1);
      submit_and_send(c);
      wait_records();
    endtask

    task t_time_load();
      tb_job a;
      int waited = 0;
      host.init();
      load_table(0, "zero");
      a = from_vector(V_BG1_ZC32);
      a.et_enable = 0;
      a.deadline = 64'd40000;
      submit_and_send(a);
      while (a.writes_seen == 0 && waited < 100000) begin
        @(posedge sys.clk);
        waited++;
      end
      // land two periods short of the deadline, so a later boundary stops the decode
      timer.request_load(sys.cycle + 5, a.deadline - 2 * sk_model_period(1 - (a.bg & 1),
                         sk_model_job_rows(a.handle)) - 10);
      wait_records();
    endtask

    task t_reset_mid();
      tb_job a;
      int waited = 0;
      host.init();
      load_table(0, "zero");
      for (int i = 0; i < 3; i++) submit_and_send(from_vector(i % 2 == 0 ? V_SMOKE_BG1 : V_BG2_ZC32));
      while (sb.app_writes < 200 && waited < 200000) begin
        @(posedge sys.clk);
        waited++;
      end
      apply_reset();
      apb_first_cycle_check();
      host.init();
      load_table(0, "zero");
      for (int i = 0; i < 2; i++) submit_and_send(from_vector(V_SMOKE_BG2));
      wait_records();
    endtask

    // an access phase in the first cycle after reset completes with reset values
    task apb_first_cycle_check();
      logic [31:0] value;
      while (host.apb_busy) @(posedge sys.clk);
      host.apb_busy = 1;
      @(negedge sys.clk);
      sys.rst_n = 0;
      host.apb.psel = 1;
      host.apb.penable = 0;
      host.apb.pwrite = 0;
      host.apb.paddr = REG_STATUS;
      @(negedge sys.clk);
      sys.rst_n = 1;
      timer.restart(sys.cycle);
      host.apb.penable = 1;
      @(posedge sys.clk);
      tb_check(host.apb.pready == 1, "APB access in the first cycle after reset not ready");
      tb_check(host.apb.prdata == 32'h1, $sformatf("STATUS after reset %h", host.apb.prdata));
      tb_check(host.apb.pslverr == 0, "PSLVERR in the first cycle after reset");
      @(negedge sys.clk);
      host.apb.psel = 0;
      host.apb.penable = 0;
      host.apb_busy = 0;
      host.read(REG_ID, value);
      tb_check(value == ID_VALUE, $sformatf("ID after reset %h", value));
    endtask

    task t_apb_first_cycle();
      apply_reset();
      apb_first_cycle_check();
      host.init();
      load_table(0, "zero");
      submit_and_send(from_vector(V_SMOKE_BG2));
      wait_records();
    endtask

    // -------------------------------------------------------------------------
    // Error table
    // -------------------------------------------------------------------------
    task t_err_invalid();
      tb_job bad;
      host.init();
      load_table(0, "zero");
      bad = from_vector(V_SMOKE_BG2);
      bad.zc = 17;
      bad.name = "Zc not a lifting size";
      submit_and_send(bad);
      bad = from_vector(V_SMOKE_BG2);
      bad.sb_addr = bad.sb_addr + 64;
      bad.name = "unaligned buffer";
      submit_and_send(bad);
      submit_and_send(from_vector(V_SMOKE_BG1));
      wait_records();
    endtask

    task t_err_stray();
      tb_job j;
      tb_packet stray;
      logic [31:0] value;
      int polls = 0;
      host.init();
      load_table(0, "zero");
      j = from_vector(V_SMOKE_BG2);
      host.submit(j);
      do begin
        cycles(100);
        host.read(REG_DRING_HEAD, value);
        polls++;
      end while (value != host.tail && polls < 100);
      stray = new();
      stray.tid = 16'hBEEF;
      for (int b = 0; b < 3; b++) begin
        stray.data.push_back({8{32'hA5A5_5A5A}});
        stray.last.push_back(b == 2);
      end
      source.send_raw(stray);
      source.send(j);
      wait_records();
      host.read(REG_STRAY_COUNT, value);
      tb_check(value == 1, $sformatf("STRAY_COUNT %0d, expected 1", value));
      tb_check(host.int_causes[INT_STRAY], "no stray interrupt");
    endtask

    task t_err_later_packet();
      tb_job a, b;
      host.init();
      load_table(0, "zero");
      a = from_vector(V_SMOKE_BG2);
      a.send_packet = 0;
      a.packet_outcome = PKT_NONE;
      b = from_vector(V_BG2_ZC32);
      host.submit(a);
      host.submit(b);
      source.send(b);
      wait_records();
    endtask

    task t_err_nodata();
      tb_job a, b;
      host.init(3000);
      load_table(0, "zero");
      a = from_vector(V_SMOKE_BG1);
      a.send_packet = 0;
      a.packet_outcome = PKT_NONE;
      host.submit(a);
      cycles(8000);
      b = from_vector(V_SMOKE_BG2);
      submit_and_send(b);
      wait_records();
    endtask

    task t_err_length();
      tb_job a, b;
      host.init();
      load_table(0, "zero");
      a = from_vector(V_SMOKE_BG1);
      a.beat_delta = -1;
      a.packet_outcome = PKT_LENGTH;
      submit_and_send(a);
      b = from_vector(V_BG2_ZC32);
      b.beat_delta = 1;
      b.packet_outcome = PKT_LENGTH;
      b.new_data = 0;
      submit_and_send(b);
      submit_and_send(from_vector(V_SMOKE_BG2));
      wait_records();
    endtask

    task t_err_sb_read();
      tb_job a, b;
      host.init();
      load_table(0, "zero");
      a = from_vector(V_HARQ_RV0);
      b = from_vector(V_HARQ_RV2);
      b.new_data = 0;
      b.sb_addr = a.sb_addr;
      b.read_error = 1;
      dram.error_at(a.sb_addr + 32 * 3, a.sb_addr + 32 * 3 + 31, 0, 1);
      submit_and_send(a);
      submit_and_send(b);
      wait_records();
    endtask

    task t_err_sb_write();
      tb_job a, b, c;
      host.init();
      load_table(0, "zero");
      a = from_vector(V_HARQ_RV0);
      a.write_error = WERR_DATA;
      dram.error_at(a.sb_addr + 32 * 2, a.sb_addr + 32 * 2 + 31, 1, 1);
      b = from_vector(V_HARQ_RV2);
      b.new_data = 0;
      b.sb_addr = a.sb_addr;
      c = from_vector(V_SMOKE_BG2);
      c.write_error = WERR_HEADER;
      dram.error_at(c.sb_addr, c.sb_addr + 31, 1, 1);
      submit_and_send(a);
      submit_and_send(b);
      submit_and_send(c);
      wait_records();
    endtask

    task t_err_bank_invalid();
      tb_job a, b;
      byte image[];
      host.init();
      load_table(0, "zero");
      table_image("uniform", 1, image);
      host.load_offsets(1, image, OFS_IMAGE_ADDR + 64'h2000, 1, 1);
      a = from_vector(V_SMOKE_BG2);
      a.ofs_bank = 1;
      submit_and_send(a);
      b = from_vector(V_SMOKE_BG1);
      submit_and_send(b);
      wait_records();
    endtask

    task t_err_fetch();
      tb_job a, b;
      logic [31:0] value;
      host.init();
      load_table(0, "zero");
      a = from_vector(V_SMOKE_BG2);
      b = from_vector(V_BG2_ZC32);
      b.expect_record = 0;
      b.send_packet = 0;
      dram.error_at(host.dring_base + 64, host.dring_base + 64 + 63, 0, 1);
      submit_and_send(a);
      host.submit(b);
      wait_records(60000);
      host.read(REG_STATUS, value);
      tb_check(value[STAT_FATAL] && value[STAT_FATAL_DESC],
               $sformatf("STATUS %h after a descriptor read error", value));
      tb_check(host.int_causes[INT_FATAL], "no fatal interrupt");
      host.read(REG_DRING_HEAD, value);
      tb_check(value == 1, $sformatf("DRING_HEAD %0d after the failed fetch, expected 1", value));
    endtask
  endclass

endpackage
