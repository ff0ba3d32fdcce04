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

  // transport blocks of dv/tests/cases/tb_cases.hex, by generator group
  localparam int TB_CASE_WORDS = 131072;
  localparam int TB_FILE_MAGIC = 32'h534B_5442;
  localparam int TB_HEADER_WORDS = 16;
  localparam int TBG_SINGLE = 1;
  localparam int TBG_MULTI = 2;
  localparam int TBG_LENGTHS = 3;
  localparam int TBG_POSITIONS = 4;
  localparam int TBG_FAIL = 5;
  localparam int TBG_GENERAL = 6;
  localparam int TBG_PAIR = 7;
  localparam int TBG_LONG = 8;
  localparam int TBG_SMALLEST = 9;
  localparam int TBG_PRODUCT = 10;

  // watchdog in cycles, longer for the 255-codeblock TB and the cross-feature
  // regression, whose soak runs set +max_cycles for their job count
  function automatic longint cycle_limit(string test);
    return test inside {"tb_multi", "xfeat_random"} ? 64'd4_000_000 : 64'd600_000;
  endfunction

  localparam longint unsigned OFS_IMAGE_ADDR = 40'h00_0003_0000;

  // format-1 images, apart from the format-0 slots and 16 KiB each
  localparam longint unsigned OFS_WEIGHT_ADDR = 40'h00_0004_0000;
  localparam longint unsigned OFS_WEIGHT_STRIDE = 64'h4000;
  localparam longint unsigned SB_BASE = 40'h00_0010_0000;

  // buffer spacing: a product buffer spans up to 793 beats
  localparam longint unsigned SB_STRIDE = ZC_MAX > 32 ? 64'h8000 : 64'h1000;

  // descriptor queue entries, Interface Specification section 6.1
  localparam int QUEUE_ENTRIES = 8;

  // marker byte of a trace area before its job
  localparam logic [7:0] TRACE_MARK = 8'hC3;

  // cycles by which BUSY_CYCLES follows a decode, Interface Specification,
  // section 20.5
  localparam int BUSY_LAG = 5;

  // a counter value as read, with the cycle of the last clear or reset before
  // it and the stray count the test knows then (-1 if it does not)
  typedef struct {
    longint      cycle;
    longint      since;
    int          index;
    logic [31:0] value;
    int          strays;
  } counter_read_t;

  class tb_env;
    virtual sk_tb_sys_if sys;
    tb_rng               rng;
    tb_timer             timer;
    tb_dram              dram;
    tb_llr_source        source;
    tb_hd_sink           sink;
    tb_scoreboard        sb;
    tb_host              host;
    tb_comb_probe        probe;
    int unsigned         vec[VEC_COUNT][$];
    int unsigned         tb_words[$];
    tb_transport         transports[$];
    int                  next_id = 1;
    int                  next_buffer = 0;
    string               test_name;

    // share of jobs from the builders below that get a 4-bit buffer, and
    // the shape of their level table
    int                  sb4_percent = 0;
    string               sb4_shape = "any";

    // trace areas handed out, 512-byte buffers packed into a buffer slot,
    // and counter reads kept for the check at the end of a test
    int                  next_trace = 0;
    longint unsigned     small_base = 0;
    int                  small_used = 0;
    longint              counter_since = 0;
    longint              counters_halted = -1;
    counter_read_t       counter_reads[$];
    tb_job               unrecorded[$];

    // a packet offered from the first cycle after reset, whose cycle
    // first_cycle_status_read() then checks with check_first_cycle_ports()
    tb_packet            first_cycle_packet;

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
      probe = new(sys, apb, axi, llr, hd, dram, sb);
      probe.on = $test$plusargs("comb_probe");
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
        probe.run();
      join_none
    endtask

    task collect();
      forever begin
        @(posedge sys.clk);
        sb.drain_write_events();
        if (sink.done.size() > 0) sb.take_packets(sink.done);
        watch_ingest();
      end
    endtask

    // The first beat of job j's packet at the ingest head, with j's
    // descriptor read 16 or more cycles before cycle since and no pending job
    // ahead of j that still waits for its packet, can only be waiting for a
    // deinterleave store.
    function bit head_waits_on_store(tb_job j, longint since);
      longint fetched;
      if (j.handle < 0 || !sk_model_job_valid(j.handle)) return 0;
      fetched = descriptor_read(j);
      if (fetched < 0 || since - fetched < 16) return 0;
      foreach (sb.pending[i]) begin
        if (sb.pending[i] == j) return 1;
        if (!sb.pending[i].send_packet && !sb.pending[i].stored) return 0;
      end
      return 0;
    endfunction

    // The ingest head's packet held for 16 cycles in a row from such a state
    function void watch_ingest();
      tb_packet p = source.current;
      tb_job j;
      longint from;
      if (p == null || p.job == null || source.current_beat != 0) return;
      if (!(out_of_reset(sys) && source.vif.tvalid)) begin
        p.held_run = 0;
        return;
      end
      j = p.job;
      if (source.vif.tready) begin
        if (j.accept_cycle < 0) j.accept_cycle = sys.cycle;
        p.held_run = 0;
        return;
      end
      p.held_cycles++;
      p.held_run++;
      from = sys.cycle - p.held_run;
      if (p.held_run < 16 || p.held_seen || !head_waits_on_store(j, from)) return;
      p.held_seen = 1;
      cover_hit("stores_full_packet_waits");
      tb_note($sformatf("%s packet held from cycle %0d, %0d cycles after its descriptor arrived",
                        j.describe(), from, from - descriptor_read(j)));
    endfunction

    task cycles(int n);
      repeat (n) @(posedge sys.clk);
    endtask

    // reset of the block with the memory behind it, rst_n low for length
    // cycles
    task apply_reset(int length = 8);
      assert_reset();
      repeat (length) @(negedge sys.clk);
      release_reset();
      host.service_on = 1;
    endtask

    // Called at a falling edge: rst_n rises in this cycle, b + 1, which is
    // still a reset cycle, and the time is 0 in the next one, the first cycle
    // after reset (Interface Specification, sections 3.1 and 3.2).
    function void release_reset();
      sys.rst_n = 1;
      reset_release_cycle = sys.cycle;
      timer.restart(sys.cycle + 1);
    endfunction

    // Every valid and ready output and irq is low in a reset cycle, so no port
    // offers or accepts a transfer. Checked at a rising edge, for the cycle
    // that ends there.
    function void check_ports_closed(string when);
      logic [8:0] ports = {host.apb.pready, dram.vif.awvalid, dram.vif.wvalid, dram.vif.bready,
                           dram.vif.arvalid, dram.vif.rready, source.vif.tready, sink.vif.tvalid,
                           sys.irq};
      tb_check(ports === '0,
               $sformatf("cycle %0d %s: pready, awvalid, wvalid, bready, arvalid, rready, s_llr_tready, m_hd_tvalid, irq %b, all must be 0",
                         sys.cycle, when, ports));
    endfunction

    // first reset cycle, with the models reset alongside. With keep_stream
    // set the source goes on offering its beat, and the caller flushes it.
    task assert_reset(bit keep_stream = 0);
      @(negedge sys.clk);
      if (sys.rst_n === 1'b1 && dram.outstanding() > 0) cover_hit("reset_axi_outstanding");
      sys.rst_n = 0;
      host.service_on = 0;
      dram.reset();
      if (!keep_stream) source.flush();
      sink.flush();
      sb.drop_all();
      sk_model_reset();
      sk_model_tb_reset();
    endtask

    // Called at the falling edge of cycle b, the last cycle with rst_n low,
    // with the APB port held. The STATUS read set up in cycle b has its access
    // phase from cycle b + 1, in which rst_n is high and the internal reset
    // still asserted: there it must wait with every port closed. In cycle
    // b + 2, the first cycle after reset, it must complete with the reset
    // value (Interface Specification, section 3.1).
    task first_cycle_status_read();
      host.apb.psel = 1;
      host.apb.penable = 0;
      host.apb.pwrite = 0;
      host.apb.paddr = REG_STATUS;
      @(negedge sys.clk);
      release_reset();
      host.apb.penable = 1;
      @(posedge sys.clk);
      check_ports_closed("(rst_n high, internal reset asserted)");
      tb_check(host.apb.pready === 1'b0,
               "APB access phase completed in the cycle after rst_n rose, a reset cycle");
      @(posedge sys.clk);
      tb_check(sys.cycle == reset_release_cycle + 1 && timer.time_at(sys.cycle) == 0,
               $sformatf("first cycle after reset %0d, rst_n rose in cycle %0d", sys.cycle,
                         reset_release_cycle));
      tb_check(host.apb.pready === 1'b1, "APB access in the first cycle after reset not ready");
      tb_check(host.apb.prdata === 32'h1, $sformatf("STATUS after reset %h", host.apb.prdata));
      tb_check(host.apb.pslverr === 1'b0, "PSLVERR in the first cycle after reset");
      if (first_cycle_packet != null) check_first_cycle_ports(first_cycle_packet);
      @(negedge sys.clk);
      host.apb.psel = 0;
      host.apb.penable = 0;
      host.apb_busy = 0;
      cover_hit("apb_first_cycle");
    endtask

    // The read-only registers after reset: ID, CONFIG (section 4.2) and
    // VERSION. A write to VERSION gives PSLVERR and changes nothing
    // (section 5).
    task check_id_registers(string when);
      logic [31:0] value;
      logic [31:0] rdata;
      logic [31:0] config_value;
      bit          err;
      // lanes in bits 9:0, zc_max in 19:10, e_max_log2 in 24:20
      config_value = (32'(LANES) << 0) | (32'(ZC_MAX) << 10) | (32'($clog2(E_MAX)) << 20);
      host.read(REG_ID, value);
      tb_check(value == ID_VALUE, $sformatf("ID %s %h", when, value));
      host.read(REG_CONFIG, value);
      tb_check(value == config_value && value == (LANES == 384 ? 32'h00F6_0180 : 32'h00C0_8020),
               $sformatf("CONFIG %s %h, expected %h", when, value, config_value));
      host.read(REG_VERSION, value);
      tb_check(value == VERSION_VALUE && value == 32'h0000_0101,
               $sformatf("VERSION %s %h, expected %h (release 1.1)", when, value, VERSION_VALUE));
      host.access(1, REG_VERSION, ~VERSION_VALUE, 4'hF, rdata, err);
      tb_check(err, $sformatf("write to VERSION %s without PSLVERR", when));
      host.read(REG_VERSION, value);
      tb_check(value == VERSION_VALUE, $sformatf("VERSION %s reads %h after a write", when, value));
    endtask

    // -------------------------------------------------------------------------
    // Jobs
    // -------------------------------------------------------------------------
    function longint unsigned new_buffer();
      return SB_BASE + SB_STRIDE * next_buffer++;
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
      draw_format(j);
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
      draw_format(j);
      return j;
    endfunction

    // -------------------------------------------------------------------------
    // Offset tables
    // -------------------------------------------------------------------------
    function void table_image(string kind, int value, ref byte image[]);
      image = new[OFS_IMAGE0_BYTES];
      for (int i = 0; i < OFS_IMAGE0_BYTES; i++) begin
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

    // Format-1 image, one byte an entry (weight code in bits 7:4, offset in
    // bits 3:0) and zero padding. Weight code v is the weight (v XOR 8)/8.
    //   zero        every entry 0, plain min-sum
    //   uniform     code and offset on every entry
    //   normalized  code on every entry, a weight below 1.0, offsets 0
    //   random      every code and offset, codes 8 and 7 on row 0
    //   mild        codes near 1.0 with a few 8 and 7, offsets 0 to 2
    function void weighted_image(string kind, int code, int offset, ref byte image[]);
      int close_codes[5] = '{14, 15, 0, 1, 2};
      image = new[OFS_IMAGE1_BYTES];
      if (kind == "normalized")
        tb_check(code > WEIGHT_ONE, $sformatf("normalized table with weight code %0d", code));
      for (int i = 0; i < OFS_IMAGE1_BYTES; i++) begin
        int v = 0, o = 0;
        if (i < OFS_ENTRIES) begin
          case (kind)
            "uniform": begin
              v = code;
              o = offset;
            end
            "normalized": v = code;
            "random": begin
              v = rng.range(0, 15);
              o = rng.chance(50) ? rng.range(0, 3) : rng.range(0, 15);
            end
            "mild": begin
              v = rng.chance(4) ? (rng.chance(50) ? 8 : 7) : close_codes[rng.range(0, 4)];
              o = rng.range(0, 2);
            end
            default: ;
          endcase
        end
        image[i] = byte'((v << 4) | o);
      end
      if (kind == "random" || kind == "mild") begin
        image[0] = byte'((8 << 4) | (image[0] & 15));
        image[1] = byte'((7 << 4) | (image[1] & 15));
        image[OFS_BG2_BASE] = byte'((8 << 4) | (image[OFS_BG2_BASE] & 15));
        image[OFS_BG2_BASE+1] = byte'((7 << 4) | (image[OFS_BG2_BASE+1] & 15));
      end
    endfunction

    // format-1 image with the offsets of a format-0 image and one weight code
    function void weighted_from(ref byte nibbles[], input int code, ref byte image[]);
      image = new[OFS_IMAGE1_BYTES];
      for (int i = 0; i < OFS_IMAGE1_BYTES; i++) begin
        int o = 0;
        if (i < OFS_ENTRIES) o = (i % 2 == 0) ? nibbles[i/2] & 15 : (nibbles[i/2] >> 4) & 15;
        image[i] = byte'((code << 4) | o);
      end
    endfunction

    function longint unsigned weighted_addr(int slot);
      return OFS_WEIGHT_ADDR + OFS_WEIGHT_STRIDE * slot;
    endfunction

    task load_weighted(int bank, string kind, int code = 0, int offset = 0, bit wait_done = 1,
                       int slot = 0);
      byte image[];
      weighted_image(kind, code, offset, image);
      host.load_offsets(bank, image, weighted_addr(slot), 0, wait_done, OFS_FORMAT_1);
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
      host.check_counters();
      sb.final_check();
      tb_note($sformatf("%s: %0d records, %0d APP writes compared, %0d checks, %0d errors",
                        test_name, sb.records, sb.app_writes, check_count, error_count));
      if (probe.on) probe.report();
      cover_report();
      if ($test$plusargs("axi_log")) dump_axi_log();
    endtask

    // diagnostic: every logged AXI event
    function void dump_axi_log();
      string kinds[5] = '{"AR", "AW", "B", "R error", "R last"};
      foreach (dram.log[i])
        $display("AXI %0d %s id %0d addr %h len %0d err %0b word0 %h", dram.log[i].cycle,
                 kinds[dram.log[i].kind], dram.log[i].id, dram.log[i].addr, dram.log[i].len + 1,
                 dram.log[i].err, dram.log[i].word0);
    endfunction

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
        "idle_until_record":  t_idle_until_record();
        "reset_stream_first_cycle": t_reset_stream_first_cycle();
        "hd_valid_one_cycle_reset": t_hd_valid_one_cycle_reset();
        "no_comb_path":       t_no_comb_path();
        "reset_cuts_decode":  t_reset_cuts_decode();
        "llr_withdraw_in_reset": t_llr_withdraw_in_reset();
        "withdraw_waiting_beat": t_withdraw_waiting_beat();
        "err_invalid":        t_err_invalid();
        "err_stray":          t_err_stray();
        "err_later_packet":   t_err_later_packet();
        "err_nodata":         t_err_nodata();
        "err_length":         t_err_length();
        "err_sb_read":        t_err_sb_read();
        "err_sb_write":       t_err_sb_write();
        "err_bank_invalid":   t_err_bank_invalid();
        "err_fetch":          t_err_fetch();
        "stray_full_queue":   t_stray_full_queue();
        "packet_before_fetch": t_packet_before_fetch();
        "hd_backpressure":    t_hd_backpressure();
        "clean_stop":         t_clean_stop();
        "flush_then_retx":    t_flush_then_retx();
        "early_term_cancel":  t_early_term_cancel();
        "pending_header_error": t_pending_header_error();
        "writeback_order":    t_writeback_order();
        "pending_header_order": t_pending_header_order();
        "stored_flush_order": t_stored_flush_order();
        "stored_newdata_order": t_stored_newdata_order();
        "reset_writeback":    t_reset_writeback();
        "err_sb_read_late":   t_err_sb_read_late();
        "hdr_read_error":     t_hdr_read_error();
        "sb4_hdr_read_error": t_hdr_read_error("spread");
        "final_header_error": t_final_header_error();
        "sb4_final_header_error": t_final_header_error("spread");
        "flush_header_error": t_flush_header_error();
        "sb4_flush_header_error": t_flush_header_error("spread");
        "err_ofs_read":       t_err_ofs_read();
        "err_cpl_write":      t_err_cpl_write();
        "deadline_cap_late":  t_deadline_cap_late();
        "throughput":         t_throughput(0);
        "smoke_zc384":        t_smoke_zc384();
        "all_zc":             t_all_zc();
        "cpl_backpressure":   t_cpl_backpressure();
        "bank_swap_start":    t_bank_swap_start();
        "pair_sizes":         t_pair_sizes();
        "pair_differ_bg":     t_pair_differ("bg");
        "pair_differ_zc":     t_pair_differ("zc");
        "pair_differ_rows":   t_pair_differ("rows");
        "pair_differ_bank":   t_pair_differ("bank");
        "pair_not_loaded":    t_pair_not_loaded();
        "pair_partner_invalid": t_pair_partner("invalid");
        "pair_partner_nodata": t_pair_partner("nodata");
        "pair_partner_length": t_pair_partner("length");
        "pair_bank_invalid":  t_pair_bank_invalid();
        "pair_off":           t_pair_off();
        "pair_ctrl_enable_only": t_pair_ctrl_enable_only();
        "pair_stop_term":     t_pair_stop_term();
        "pair_stop_cap":      t_pair_stop_cap();
        "pair_stop_time_load": t_pair_stop_time_load();
        "pair_skip_second":   t_pair_skip(0);
        "pair_skip_first":    t_pair_skip(1);
        "pair_early_first":   t_pair_early_first();
        "pair_upper_alone":   t_pair_upper_alone();
        "pair_full_behind":   t_pair_full_behind();
        "pair_mixed_random":  t_pair_mixed_random();
        "pair_load_overlap":  t_pair_load_overlap();
        "pair_bank_swap":     t_pair_bank_swap();
        "pair_retx_outstanding": t_pair_retx_outstanding();
        "pair_hd_backpressure": t_pair_hd_backpressure();
        "pair_reset_mid":     t_pair_reset_mid();
        "pair_throughput":    t_pair_throughput(0);
        "wgt_same_results":   t_wgt_same_results();
        "ofs_zero_fmt1":      t_ofs_zero_fmt1();
        "wgt_normalized":     t_wgt_normalized();
        "wgt_uniform":        t_wgt_uniform();
        "wgt_random":         t_wgt_random();
        "ofs_two_formats":    t_ofs_two_formats();
        "wgt_bank_swap":      t_wgt_bank_swap();
        "ofs_fmt_mismatch":   t_ofs_fmt_mismatch();
        "ofs_fmt1_crc_error": t_ofs_fmt1_crc_error();
        "ofs_fmt1_read_error": t_ofs_fmt1_read_error();
        "ofs_fmt1_reset":     t_ofs_fmt1_reset();
        "pair_weighted":      t_pair_weighted();
        "tb_single":          t_tb_single();
        "tb_multi":           t_tb_multi();
        "tb_share_lengths":   t_tb_share_lengths();
        "tb_crc_positions":   t_tb_crc_positions();
        "tb_crc_fail":        t_tb_crc_fail();
        "tb_not_decoded":     t_tb_not_decoded();
        "tb_invalid_inside":  t_tb_invalid_inside();
        "tb_out_of_order":    t_tb_out_of_order();
        "tb_orphan":          t_tb_orphan();
        "tb_missing_last":    t_tb_missing_last();
        "tb_two_contexts":    t_tb_two_contexts();
        "tb_interleaved":     t_tb_interleaved();
        "tb_abandon":         t_tb_abandon();
        "tb_back_to_back":    t_tb_back_to_back();
        "tb_pairs":           t_tb_pairs();
        "tb_subset_retx":     t_tb_subset_retx();
        "tb_backpressure":    t_tb_backpressure();
        "tb_reset_mid":       t_tb_reset_mid();
        "tb_long":            t_tb_long();
        "tb_invalid_marks":   t_tb_invalid_marks();
        "tb_3gpp":            t_tb_3gpp();
        "tb_abandon_crc_fail": t_tb_abandon_crc_fail();
        "throughput_tb":      t_throughput(1);
        "pair_throughput_tb": t_pair_throughput(1);
        "sb4_harq_process":   t_sb4_harq_process();
        "sb4_harq_product":   t_sb4_harq_product();
        "sb4_tables":         t_sb4_tables();
        "sb4_ties":           t_sb4_ties();
        "sb4_retx_outstanding": t_retx_outstanding("spread");
        "sb4_read_error":     t_sb4_read_error();
        "sb4_write_error":    t_err_sb_write("any");
        "sb4_reject_format":  t_sb4_reject_format();
        "sb4_reject_levels":  t_sb4_reject_levels();
        "sb4_byte_levels_ignored": t_sb4_byte_levels_ignored();
        "sb4_flush":          t_sb4_flush();
        "sb4_invalid_levels": t_sb4_invalid_levels();
        "sb4_mixed":          t_sb4_mixed();
        "sb4_pairs":          t_sb4_pairs();
        "sb4_tb":             t_sb4_tb();
        "sb4_backpressure":   t_sb4_backpressure();
        "sb4_reset_mid":      reset_in_writeback("spread", 1);
        "throughput_sb4":     t_throughput(0, "recommended");
        "sb4_read_ahead":     t_sb4_read_ahead();
        "pair_throughput_sb4": t_pair_throughput(0, "recommended");
        "et_layer_positions": t_et_layer_positions();
        "et_layer_min_iter":  t_et_layer_min_iter();
        "et_layer_cap":       t_et_layer_cap();
        "et_layer_without_enable": t_et_layer_without_enable();
        "et_layer_random":    t_et_layer_random();
        "et_layer_pairs":     t_et_layer_pairs();
        "et_layer_pair_mix":  t_et_layer_pair_mix();
        "et_layer_window":    t_et_layer_window();
        "et_layer_time_load": t_et_layer_time_load();
        "et_layer_deadline_skip": t_et_layer_deadline_skip();
        "all_zc_layer":       t_all_zc_layer();
        "et_time_load_test_pass": t_et_time_load_test_pass();
        "et_time_load_at_cap": t_et_time_load_at_cap();
        "bank_invalid_hd_wait": t_bank_invalid_hd_wait();
        "feature_mix":        t_feature_mix();
        "stored_writer_repeat": t_stored_writer_repeat();
        "stored_sb4_repeat":  t_stored_sb4_repeat();
        "stored_compare":     t_stored_compare();
        "stored_new_data":    t_stored_new_data();
        "stored_reject_header": t_stored_reject_header();
        "stored_reject_format": t_stored_reject_format();
        "stored_reject_levels": t_stored_reject_levels();
        "stored_read_error":  t_stored_read_error();
        "stored_matching":    t_stored_matching();
        "stored_timeout":     t_stored_timeout();
        "stored_packet_id":   t_stored_packet_id();
        "stored_behind_writeback": t_stored_behind_writeback();
        "stored_then_retx":   t_stored_then("retx");
        "stored_then_flush":  t_stored_then("flush");
        "stored_skipped_writers": t_stored_skipped_writers();
        "stored_skip":        t_stored_skip();
        "stored_pairs":       t_stored_pairs();
        "stored_no_buffer_pair": t_stored_no_buffer_pair();
        "stored_tb":          t_stored_tb();
        "stored_reset_mid":   t_stored_reset_mid();
        "stored_after_flush": t_stored_after_flush();
        "stored_write_error": t_stored_write_error();
        "stored_run_then_retx": t_stored_run_then_retx();
        "stored_odd_fields":  t_stored_odd_fields();
        "stored_min_max_iter": t_stored_min_max_iter();
        "stored_deadline_between": t_stored_deadline_between();
        "stored_pair_toggle": t_stored_pair_toggle();
        "stored_time_load":   t_stored_time_load();
        "stored_host_buffer": t_stored_host_buffer();
        "stored_sb4_extreme": t_stored_sb4_extreme();
        "stored_out_of_order": t_stored_out_of_order();
        "stored_slow_axi":    t_stored_slow_axi();
        "throughput_stored":  t_throughput_stored();
        "throughput_stored_sb4": t_throughput_stored("recommended");
        "trace_cap":          t_trace_cap();
        "trace_early_term":   t_trace_early_term();
        "trace_layer_stop":   t_trace_layer_stop();
        "trace_time_load":    t_trace_time_load();
        "trace_no_decode":    t_trace_no_decode();
        "trace_unaligned":    t_trace_unaligned();
        "trace_stored":       t_trace_stored();
        "trace_pairs":        t_trace_pairs();
        "trace_upper_alone":  t_trace_upper_alone();
        "trace_pair_partner_rows": t_trace_pair_partner_rows();
        "trace_bg1_r46":      t_trace_bg1_r46();
        "trace_one_beat":     t_trace_one_beat();
        "trace_slow_response": t_trace_slow_response();
        "trace_error_first":  t_trace_error(0);
        "trace_error_last":   t_trace_error(1);
        "trace_after_cpl_error": t_trace_after_cpl_error();
        "count_clear_mid":    t_count_clear_mid();
        "trace_reset_mid":    t_trace_reset_mid();
        "throughput_trace":   t_throughput(0, "", 1);
        "pair_throughput_trace": t_pair_throughput(0, "", 1);
        "throughput_stored_trace": t_throughput_stored("", 1);
        "trace_rate":         t_trace_rate(0);
        "trace_rate_stored":  t_trace_rate(1);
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
          same_table(r, j);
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

    // With shape given, both jobs keep 4-bit buffers with a table of that shape.
    task t_retx_outstanding(string shape = "");
      tb_job a, b;
      host.init();
      load_table(0, "zero");
      dram.lat_min = 150;
      dram.lat_max = 200;
      a = from_vector(V_HARQ_RV0);
      if (shape != "") set_sb4(a, shape);
      b = from_vector(V_HARQ_RV2);
      b.new_data = 0;
      b.sb_addr = a.sb_addr;
      same_table(b, a);
      submit_and_send(a);
      submit_and_send(b);
      wait_records();
      if (shape != "") check_retx_outstanding(a, b);
    endtask

    // the retransmission's descriptor arrived before the final header
    // response of the first job, and it combined with that buffer
    function void check_retx_outstanding(tb_job a, tb_job b);
      tb_axi_event_t responses[$];
      longint unsigned desc_addr = host.dring_base + 64 * b.ring_index;
      longint arrived = dram.desc_done.exists(desc_addr) ? dram.desc_done[desc_addr] : -1;
      log_at(LOG_B, a.sb_addr, a.sb_addr, responses);
      tb_check(responses.size() >= 2 && arrived >= 0 && arrived < responses[1].cycle,
               $sformatf("stimulus: %s descriptor in cycle %0d, final header response of %s in cycle %0d",
                         b.describe(), arrived, a.describe(),
                         responses.size() >= 2 ? responses[1].cycle : -1));
      expect_combined(b);
    endfunction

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

    // A reset with rst_n low in one cycle b, then an access phase that waits
    // in cycle b + 1 and completes in the first cycle after reset, b + 2, with
    // reset values
    task apb_first_cycle_check();
      while (host.apb_busy) @(posedge sys.clk);
      host.apb_busy = 1;
      @(negedge sys.clk);
      sys.rst_n = 0;
      first_cycle_status_read();
      check_id_registers("after reset");
    endtask

    // STATUS.idle read back to back from the descriptor fetch to the record:
    // idle may read 1 only once CRING_TAIL shows the record
    task t_idle_until_record();
      tb_job           j;
      logic     [31:0] status;
      logic     [31:0] tail;
      longint unsigned desc_addr;
      int              reads = 0;
      int              busy_reads = 0;
      host.init();
      load_table(0, "zero");
      source.gap_pct = 50;
      j = from_vector(V_SMOKE_BG1);
      submit_and_send(j);
      desc_addr = host.dring_base + 64 * j.ring_index;
      while (!dram.desc_done.exists(desc_addr)) @(posedge sys.clk);
      do begin
        host.read(REG_STATUS, status);
        host.read(REG_CRING_TAIL, tail);
        reads++;
        if (!status[STAT_IDLE]) busy_reads++;
        else tb_check(tail == 32'(j.ring_index + 1),
                      $sformatf("STATUS.idle read 1 before the record, CRING_TAIL %0d", tail));
      end while (!status[STAT_IDLE] && reads < 50000);
      wait_records();
      tb_note($sformatf("idle_until_record: %0d reads, %0d not idle", reads, busy_reads));
      tb_check(busy_reads > 0, "stimulus: STATUS.idle never read 0 after the fetch");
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
    // Stream port around a reset
    // -------------------------------------------------------------------------
    // A packet at full rate, a beat offered in every cycle with the sink always
    // ready, has rst_n asserted in its middle. The next packet offers its first
    // beat in the first cycle after reset, b + 2, in which an APB access phase
    // completes. No AXI response can be offered in b + 2: the reset abandoned
    // every transaction and reset the memory with the block, and a transaction
    // issued in b + 2 has its response later (Interface Specification,
    // section 3.1). The memory model therefore offers none, and m_axi_bready
    // and m_axi_rready are checked low in every reset cycle (with the other
    // ports) and high in b + 2. The second packet's job completes and is
    // checked like any other.
    task t_reset_stream_first_cycle();
      tb_job    a, b;
      tb_packet pb;
      int       run = 0;
      int       waited = 0;
      int       half;
      host.init();
      load_table(0, "zero");
      source.gap_pct = 0;
      sink.ready_pct = 100;
      a = from_vector(V_BG1_E4096);
      half = a.beats() / 2;
      submit_and_send(a);

      // half of the beats taken in a row, one in every cycle
      while (!(run >= half && !host.apb_busy) && waited < 200000) begin
        @(posedge sys.clk);
        waited++;
        if (source.current != null && source.current.job == a && source.vif.tvalid === 1'b1 &&
            source.vif.tready === 1'b1)
          run++;
        else if (run > 0 && run < half)
          run = 0;
      end
      tb_check(run >= half && source.current != null && source.current.job == a,
               $sformatf("stimulus: %0d beats of %s taken in a row before the reset, expected %0d of %0d",
                         run, a.describe(), half, a.beats()));
      tb_check(source.vif.tready === 1'b1,
               $sformatf("stimulus: s_llr_tready %b in the cycle before the reset", source.vif.tready));
      tb_note($sformatf("reset in cycle %0d after %0d beats of %s taken in a row", sys.cycle + 1,
                        run, a.describe()));

      // rst_n low in cycles a to b = a + 7: in cycles a and a + 1 the next
      // beat is still offered and must not be taken, then the source drops
      // the packet
      host.apb_busy = 1;
      b = from_vector(V_SMOKE_BG1);
      pb = source.build(b);
      assert_reset(1);
      for (int i = 0; i < 2; i++) begin
        if (i == 1) begin
          @(negedge sys.clk);
          source.flush();
        end
        @(posedge sys.clk);
        tb_check(source.vif.tvalid === 1'b1,
                 $sformatf("stimulus: no beat offered in reset cycle a + %0d", i));
        check_ports_closed($sformatf("(reset cycle a + %0d, rst_n low, a beat offered)", i));
      end
      repeat (6) @(negedge sys.clk);

      // The source offers the packet from the first cycle after reset on.
      // first_cycle_status_read() checks cycle b + 1 and the APB access in
      // b + 2, and first_cycle_packet the other ports in b + 2.
      source.send_raw(pb);
      first_cycle_packet = pb;
      first_cycle_status_read();
      first_cycle_packet = null;
      host.service_on = 1;
      tb_check(!a.recorded, $sformatf("%s recorded although reset", a.describe()));

      host.init();
      load_table(0, "zero");
      host.submit(b);
      wait_records();
      check_after_fetch(b, pb);
      expect_seen_code(b, ST_DECODED);
    endtask

    // Ports in the first cycle after reset, checked at its rising edge, with
    // packet p offered from that cycle on. No job awaits data, so the packet is
    // held (section 9.2). No requester has work after reset, and no AXI
    // response can be due.
    function void check_first_cycle_ports(tb_packet p);
      tb_check(source.vif.tvalid === 1'b1 && source.vif.tid === p.tid[15:0] &&
               source.vif.tdata === p.data[0] && source.vif.tlast === p.last[0],
               $sformatf("first beat of the packet with TID %0d not offered in the first cycle after reset (tvalid %b, TID %0d)",
                         p.tid, source.vif.tvalid, source.vif.tid));
      tb_check(source.vif.tready === 1'b0,
               $sformatf("s_llr_tready %b in the first cycle after reset with no job awaiting data",
                         source.vif.tready));
      tb_check({dram.vif.awvalid, dram.vif.wvalid, dram.vif.arvalid, sink.vif.tvalid, sys.irq} === '0,
               $sformatf("awvalid, wvalid, arvalid, m_hd_tvalid, irq %b in the first cycle after reset, all must be 0",
                         {dram.vif.awvalid, dram.vif.wvalid, dram.vif.arvalid, sink.vif.tvalid,
                          sys.irq}));
      tb_check({dram.vif.bvalid, dram.vif.rvalid} === 2'b00,
               "stimulus: the memory model offers an AXI response in the first cycle after reset");
      tb_check({dram.vif.bready, dram.vif.rready} === 2'b11,
               $sformatf("m_axi_bready, m_axi_rready %b in the first cycle after reset, both must be 1",
                         {dram.vif.bready, dram.vif.rready}));
    endfunction

    // -------------------------------------------------------------------------
    // Port timing and short resets
    // -------------------------------------------------------------------------
    // A decoded job's output packet waits with m_hd_tready low. rst_n is low in
    // cycle a alone and m_hd_tready is offered in a + 1, which is still a
    // reset cycle, so m_hd_tvalid must be 0 in a and a + 1 and no beat may be
    // taken (Interface Specification, section 3.1). The next job's packet
    // must then come whole.
    task t_hd_valid_one_cycle_reset();
      tb_job  a, b;
      longint first;
      int     held = 0;
      int     waited = 0;
      host.init();
      load_table(0, "zero");
      sink.hold_until = 64'h7FFF_FFFF_FFFF_FFFF;
      a = from_vector(V_SMOKE_BG2);
      submit_and_send(a);
      while (!(held >= 20 && !host.apb_busy) && waited < 200000) begin
        @(posedge sys.clk);
        waited++;
        if (sink.vif.tvalid === 1'b1 && sink.vif.tready === 1'b0) held++;
        else held = 0;
      end
      host.apb_busy = 1;
      tb_check(held >= 20 && sink.vif.tvalid === 1'b1,
               $sformatf("stimulus: output packet of %s waiting %0d cycles before the reset in cycle %0d, expected 20",
                         a.describe(), held, sys.cycle + 1));

      // rst_n low in cycle a only, m_hd_tready high in a + 1
      assert_reset();
      first = sys.cycle;
      sink.ready_cycle = first + 1;
      tb_note($sformatf("rst_n low in cycle %0d alone with the output packet of %s waiting", first,
                        a.describe()));
      @(posedge sys.clk);
      tb_check(sink.vif.tvalid === 1'b0,
               $sformatf("cycle %0d (reset cycle a, rst_n low): m_hd_tvalid %b, expected 0", sys.cycle,
                         sink.vif.tvalid));
      @(negedge sys.clk);
      release_reset();
      @(posedge sys.clk);
      tb_check(sys.cycle == first + 1 && sink.vif.tready === 1'b1,
               $sformatf("stimulus: m_hd_tready %b in cycle %0d, expected 1 in reset cycle a + 1 = %0d",
                         sink.vif.tready, sys.cycle, first + 1));
      tb_check(sink.vif.tvalid === 1'b0,
               $sformatf("cycle %0d (reset cycle a + 1, rst_n high, m_hd_tready 1): m_hd_tvalid %b, expected 0, a beat was offered in reset",
                         sys.cycle, sink.vif.tvalid));
      sink.ready_cycle = -1;
      sink.hold_until = 0;
      host.apb_busy = 0;
      host.service_on = 1;

      host.init();
      load_table(0, "zero");
      b = from_vector(V_SMOKE_BG1);
      submit_and_send(b);
      wait_records();
      tb_check(!a.recorded, $sformatf("%s recorded although reset", a.describe()));
      expect_seen_code(b, ST_DECODED);
      tb_check(b.tlast_cycle > first,
               $sformatf("output packet of %s after the reset: TLAST cycle %0d, expected one after cycle %0d",
                         b.describe(), b.tlast_cycle, first));
    endtask

    // Traffic for the combinational path probe (tb_comb_probe). A packet with
    // the TID of no job is offered while the block is idle and held, then
    // drained once jobs await data. Four new-data jobs write their buffers,
    // and their retransmissions follow with descriptors posted back to back
    // while the first decodes, so that descriptor beats (ID 0) and soft-buffer
    // read beats (ID 2) interleave. A second stray packet comes while those
    // jobs await data, the output is held and then throttled, and the
    // completion records get slow write responses.
    task t_no_comb_path();
      tb_job       firsts[$];
      tb_job       retx[$];
      tb_packet    stray;
      logic [31:0] value;
      int          polls = 0;
      probe.on = 1;
      host.init();
      load_table(0, "zero");
      dram.latency_at(host.cring_base, host.cring_base + 32 * host.cring_size - 1, 1, 400, 6);

      stray = stray_packet(16'hBEEF, 24);
      source.send_raw(stray);
      cycles(200);
      for (int i = 0; i < 4; i++) begin
        tb_job j = from_vector(i % 2 == 0 ? V_HARQ_RV0 : V_BG2_ZC32);
        firsts.push_back(j);
        submit_and_send(j);
      end
      wait_records();

      sink.hold_until = sys.cycle + 4000;
      for (int i = 0; i < 4; i++)
        retx.push_back(retransmission(firsts[i], i % 2 == 0 ? V_HARQ_RV2 : V_BG2_ZC32));
      for (int i = 0; i < 4; i++) begin
        int waited = 0;
        host.submit(retx[i]);
        if (i < 3) source.send(retx[i]);
        while (!soft_read_out() && waited < 5000) begin
          @(posedge sys.clk);
          waited++;
        end
      end
      do begin
        cycles(50);
        host.read(REG_DRING_HEAD, value);
        polls++;
      end while (value != host.tail && polls < 200);
      source.send_raw(stray_packet(16'hBEEE, 24));
      source.send(retx[3]);
      while (sys.cycle < sink.hold_until) @(posedge sys.clk);
      sink.ready_pct = 40;
      wait_records();
      host.read(REG_STRAY_COUNT, value);
      tb_check(value == 2, $sformatf("STRAY_COUNT %0d, expected 2", value));

      tb_check(probe.cycles > 10000, $sformatf("stimulus: %0d cycles probed", probe.cycles));
      tb_check(probe.rid2_desc_out > 0 && probe.rid0_offered > 0,
               $sformatf("stimulus: %0d cycles with m_axi_rid 2 offered while a descriptor read was out, %0d with rid 0, both must be nonzero",
                         probe.rid2_desc_out, probe.rid0_offered));
      tb_check(probe.stray_held > 0 && probe.stray_taken > 0,
               $sformatf("stimulus: packet with the TID of no queued job held in %0d cycles and drained in %0d, both must be nonzero",
                         probe.stray_held, probe.stray_taken));
      tb_check(probe.hd_held > 0 && probe.cpl_responses > 0,
               $sformatf("stimulus: m_hd_tvalid held in %0d cycles, %0d completion responses offered",
                         probe.hd_held, probe.cpl_responses));
    endtask

    function bit soft_read_out();
      foreach (dram.rd_q[i]) if (dram.rd_q[i].id == AXI_ID_SOFT) return 1;
      return 0;
    endfunction

    function tb_packet stray_packet(int tid, int beats);
      tb_packet p = new();
      p.tid = tid;
      for (int b = 0; b < beats; b++) begin
        p.data.push_back({8{32'hA5A5_5A5A}});
        p.last.push_back(b == beats - 1);
      end
      return p;
    endfunction

    // BG1 at Zc 8, every row active, 20 iterations without early termination
    function tb_job long_decode_job();
      tb_job j = new(next_id++, 1, 8);
      j.e = qm_multiple(j.ncb);
      j.qm = 2;
      j.min_iter = 1;
      j.max_iter = 20;
      j.et_enable = 0;
      j.name = "long decode";
      j.sb_addr = new_buffer();
      noisy_zero_codeword(j);
      return j;
    endfunction

    // A reset of one to three cycles cuts a running decode (Interface
    // Specification, section 3.1). The first three cases reset 300 cycles
    // after the final header's write response, the others halfway through the
    // decode and shortly before its end. Every counter must read 0 after the
    // reset, BUSY_CYCLES also 200 cycles later, and a later job must decode.
    task t_reset_cuts_decode();
      string       points[5] = '{"header", "header", "header", "half", "end"};
      int          lengths[5] = '{1, 2, 3, 1, 2};
      logic [31:0] values[TB_COUNTERS];
      logic [31:0] busy;
      host.init();
      load_table(0, "zero");
      foreach (points[c]) begin
        tb_job  j = long_decode_job();
        tb_job  later;
        longint at;
        longint decode;
        int     waited = 0;
        submit_and_send(j);
        while (!(dram.final_header_b.exists(j.sb_addr) && j.writes_seen > 0) && waited < 100000) begin
          @(posedge sys.clk);
          waited++;
        end
        decode = decode_time(j, j.max_iter);
        case (points[c])
          "header": at = dram.final_header_b[j.sb_addr] + 300;
          "half":   at = j.write_cycle[0] + decode / 2;
          default:  at = j.write_cycle[0] + decode - 300;
        endcase
        while (sys.cycle < at || host.apb_busy) @(posedge sys.clk);
        tb_check(j.writes_seen > 0 && !j.recorded && j.finish_cycle < 0,
                 $sformatf("stimulus: case %0d: reset in cycle %0d with %0d APP writes of %s, decode of %0d cycles from cycle %0d, recorded %0b, expected the decode running",
                           c, sys.cycle + 1, j.writes_seen, j.describe(), decode, j.write_cycle[0],
                           j.recorded));
        tb_note($sformatf("case %0d: rst_n low for %0d cycles from cycle %0d, %0d cycles into a decode of %0d, %0d APP writes",
                          c, lengths[c], sys.cycle + 1, sys.cycle + 1 - j.write_cycle[0], decode,
                          j.writes_seen));
        reset_first_access(lengths[c]);
        counter_since = reset_release_cycle;
        read_counters(values, 0);
        foreach (values[i])
          tb_check(values[i] == 0,
                   $sformatf("case %0d: %s %0d in cycle %0d after a reset in mid-decode, expected 0", c,
                             COUNTER_NAMES[i], values[i], host.access_cycle));
        cycles(200);
        host.read(REG_BUSY_CYCLES, busy);
        tb_check(busy == 0, $sformatf("case %0d: BUSY_CYCLES %0d in cycle %0d, expected 0", c, busy,
                                      host.access_cycle));

        host.init();
        load_table(0, "zero");
        later = from_vector(V_SMOKE_BG2);
        submit_and_send(later);
        wait_records();
        tb_check(!j.recorded, $sformatf("case %0d: %s recorded although reset", c, j.describe()));
        expect_seen_code(later, ST_DECODED);
      end
    endtask

    // A packet held at the port with no job queued is withdrawn in the first
    // reset cycle a, as by a demapper reset with the block, for resets of one,
    // two and three cycles. s_llr_tready is low in a (Interface
    // Specification, section 3.1), so no beat is lost. The job is then posted
    // and its packet offered again.
    task t_llr_withdraw_in_reset();
      host.init();
      load_table(0, "zero");
      source.gap_pct = 0;
      for (int length = 1; length <= 3; length++) begin
        tb_job  j = from_vector(V_SMOKE_BG2);
        longint first;
        int     held = 0;
        int     waited = 0;
        source.send(j);
        while (!(held >= 20 && !host.apb_busy) && waited < 20000) begin
          @(posedge sys.clk);
          waited++;
          if (source.waiting() && source.current_beat == 0)
            held++;
          tb_check(!(source.vif.tvalid === 1'b1 && source.vif.tready === 1'b1),
                   $sformatf("cycle %0d: s_llr_tready 1 with no job queued, expected 0", sys.cycle));
        end
        host.apb_busy = 1;
        tb_check(held >= 20 && source.vif.tvalid === 1'b1,
                 $sformatf("stimulus: packet of %s held %0d cycles before the reset, expected 20",
                           j.describe(), held));

        // TVALID withdrawn with rst_n low from cycle a
        assert_reset();
        source.withdraw();
        first = sys.cycle;
        tb_note($sformatf("rst_n low for %0d cycles from cycle %0d, the held packet withdrawn",
                          length, first));
        repeat (length) @(negedge sys.clk);
        release_reset();
        host.apb_busy = 0;
        host.service_on = 1;
        tb_check(source.vif.tvalid === 1'b0,
                 $sformatf("stimulus: s_llr_tvalid %b in cycle %0d, expected 0 from cycle %0d",
                           source.vif.tvalid, sys.cycle, first));

        host.init();
        load_table(0, "zero");
        submit_and_send(j);
        wait_records();
        expect_seen_code(j, ST_DECODED);
        tb_check(j.tlast_cycle > first,
                 $sformatf("output packet of %s after a reset of %0d cycles: TLAST cycle %0d, expected one after cycle %0d",
                           j.describe(), length, j.tlast_cycle, first));
      end
    endtask

    // Four stream jobs are queued with memory reads of 5 to 60 cycles, and
    // their packets then follow with gaps at the source. A first beat that
    // waits with s_llr_tready low in cycle a - 1 is withdrawn in the first
    // reset cycle a, as by a demapper reset with the block, with rst_n low
    // for one to three cycles. s_llr_tready is low in a (Interface
    // Specification, section 3.1), so no beat is lost, and fresh jobs must
    // decode after every reset.
    //
    // Rounds alternate between two reset points, both on first beats. A held
    // reset comes 16 to 40 cycles into the hold of a first beat that waits
    // for a deinterleave store (section 9.2). An accepting reset comes in one
    // of the last two cycles before the first packet's first beat is taken,
    // at the latency measured on the first packets of the held rounds. The
    // closing note also counts the cycles in which a later beat waited.
    task t_withdraw_waiting_beat();
      int rounds = 8;
      int held_resets = 0;
      int accepting_resets = 0;
      int later_waits = 0;
      int latency = -1;
      void'($value$plusargs("rounds=%d", rounds));
      dram.lat_min = 5;
      dram.lat_max = 60;
      host.init();
      load_table(0, "zero");
      for (int round = 0; round < rounds; round++) begin
        tb_job    jobs[$];
        tb_job    fresh[2];
        tb_packet p;
        bit       accepting = round % 2 == 1 && latency > 0;
        int       hold_target = rng.range(16, 40);
        int       length = rng.range(1, 3);
        int       hold = 0;
        int       waited = 0;
        bit       found = 0;
        longint   offered = -1;
        longint   target = -1;
        longint   first;

        // four jobs queued, then their packets
        for (int i = 0; i < 4; i++) begin
          tb_job j = random_job(pick_small_zc());
          j.ofs_bank = 0;
          jobs.push_back(j);
          host.submit(j);
        end
        wait_head(host.tail);
        host.service_on = 0;
        while (host.apb_busy) @(posedge sys.clk);
        source.gap_pct = rng.range(0, 30);
        foreach (jobs[i]) source.send(jobs[i]);

        // cycle a - 1
        while (!found && (source.queue.size() > 0 || source.current != null) && waited < 200000) begin
          bit waiting;
          @(posedge sys.clk);
          waited++;
          p = source.current;
          if (p == null || p.job == null || source.vif.tvalid !== 1'b1) continue;
          waiting = source.waiting();
          if (waiting && source.current_beat > 0) later_waits++;
          if (source.current_beat != 0) continue;
          if (p.job == jobs[0]) begin
            if (offered < 0) begin
              offered = sys.cycle;
              if (accepting) target = offered + latency - 1 - rng.range(0, 1);
            end
            if (!waiting && !accepting) begin
              if (latency < 0 || sys.cycle - offered < latency) latency = sys.cycle - offered;
            end
            if (accepting) begin
              tb_check(waiting || sys.cycle > target,
                       $sformatf("stimulus: round %0d: first beat of %s offered from cycle %0d taken in cycle %0d, expected after cycle %0d",
                                 round, p.job.describe(), offered, sys.cycle, target));
              if (sys.cycle == target) found = waiting;
              if (!waiting) break;
            end
          end else if (!accepting) begin
            hold = waiting ? hold + 1 : 0;
            found = hold == hold_target;
          end
        end
        if (!found) begin
          tb_note($sformatf("round %0d: no %s reset point before the packets went in", round,
                            accepting ? "accepting" : "held"));
          host.service_on = 1;
          wait_records();
          continue;
        end
        host.apb_busy = 1;
        tb_check(source.waiting() && source.current_beat == 0,
                 $sformatf("stimulus: round %0d: in cycle %0d beat %0d, s_llr_tvalid %b, s_llr_tready %b, expected a first beat waiting",
                           round, sys.cycle, source.current_beat, source.vif.tvalid,
                           source.vif.tready));
        foreach (jobs[i])
          tb_check(descriptor_read(jobs[i]) >= 0,
                   $sformatf("stimulus: round %0d: descriptor of %s not read by cycle %0d", round,
                             jobs[i].describe(), sys.cycle));
        if (accepting) accepting_resets++;
        else held_resets++;
        tb_note($sformatf("round %0d: first beat of %s waits in cycle %0d, %s, rst_n low for %0d cycles from cycle %0d",
                          round, p.job.describe(), sys.cycle,
                          accepting ? $sformatf("offered from cycle %0d, taken %0d cycles on", offered, latency) :
                                   $sformatf("held %0d cycles", hold),
                          length, sys.cycle + 1));

        // TVALID withdrawn with rst_n low from cycle a
        assert_reset();
        source.withdraw();
        first = sys.cycle;
        for (int i = 0; i <= length; i++) begin
          if (i == length) release_reset();
          @(posedge sys.clk);
          tb_check(source.vif.tvalid === 1'b0,
                   $sformatf("stimulus: s_llr_tvalid %b in cycle %0d, expected 0 from cycle %0d",
                             source.vif.tvalid, sys.cycle, first));
          @(negedge sys.clk);
        end
        host.apb_busy = 0;
        host.service_on = 1;

        // fresh jobs after the reset
        host.init();
        load_table(0, "zero");
        fresh[0] = from_vector(V_SMOKE_BG2);
        fresh[1] = from_vector(round % 2 == 0 ? V_BG2_ZC32 : V_SMOKE_BG1);
        foreach (fresh[i]) submit_and_send(fresh[i]);
        wait_records();
        foreach (jobs[i])
          tb_check(!jobs[i].recorded || jobs[i].record_cycle < first,
                   $sformatf("round %0d: %s recorded in cycle %0d after the reset in cycle %0d",
                             round, jobs[i].describe(), jobs[i].record_cycle, first));
        foreach (fresh[i]) expect_seen_code(fresh[i], ST_DECODED);
      end
      tb_note($sformatf("resets: %0d held, %0d accepting, first beat taken %0d cycles after its offer, later beats waited in %0d cycles",
                        held_resets, accepting_resets, latency, later_waits));
      tb_check(held_resets > 0, "stimulus: no reset in the hold of a first beat");
      tb_check(accepting_resets > 0, "stimulus: no reset just before a first beat was taken");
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

    // With shape given, every job keeps a 4-bit buffer, and a retransmission
    // follows the failed pending header as well.
    task t_err_sb_write(string shape = "");
      tb_job a, b, c, d;
      host.init();
      load_table(0, "zero");
      a = from_vector(V_HARQ_RV0);
      if (shape != "") set_sb4(a, shape);
      a.write_error = WERR_DATA;
      dram.error_at(a.sb_addr + 32 * 2, a.sb_addr + 32 * 2 + 31, 1, 1);
      b = from_vector(V_HARQ_RV2);
      b.new_data = 0;
      b.sb_addr = a.sb_addr;
      same_table(b, a);
      c = from_vector(V_SMOKE_BG2);
      if (shape != "") set_sb4(c, shape);
      c.write_error = WERR_HEADER;
      dram.error_at(c.sb_addr, c.sb_addr + 31, 1, 1);
      submit_and_send(a);
      submit_and_send(b);
      submit_and_send(c);
      if (shape != "") begin
        d = retransmission(c, V_SMOKE_BG2);
        submit_and_send(d);
      end
      wait_records();
      if (shape == "") return;
      expect_flags(a, 1 << FL_WRITE_ERROR, 0);
      expect_flags(c, 1 << FL_WRITE_ERROR, 0);
      expect_rejected(b);
      expect_rejected(d);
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

    // -------------------------------------------------------------------------
    // Helpers of the directed tests
    // -------------------------------------------------------------------------
    function tb_job retransmission(tb_job first, int index);
      tb_job r = from_vector(index);
      r.sb_addr = first.sb_addr;
      r.new_data = 0;
      same_table(r, first);
      r.name = {r.name, " retx"};
      return r;
    endfunction

    function longint unsigned buffer_span(tb_job j);
      return j.sb_span();
    endfunction

    // AXI log entries of one kind with an address in lo to hi, in order
    function void log_at(int kind, longint unsigned lo, longint unsigned hi,
                         output tb_axi_event_t found[$]);
      found.delete();
      foreach (dram.log[i])
        if (dram.log[i].kind == kind && dram.log[i].addr >= lo && dram.log[i].addr <= hi)
          found.push_back(dram.log[i]);
    endfunction

    // data write addresses of a buffer issued in cycles first to last
    function int data_writes_between(tb_job j, longint first, longint last);
      tb_axi_event_t writes[$];
      int n = 0;
      log_at(LOG_AW, j.sb_addr + 32, j.sb_addr + buffer_span(j) - 1, writes);
      foreach (writes[i]) if (writes[i].cycle >= first && writes[i].cycle <= last) n++;
      return n;
    endfunction

    task wait_head(int count, int limit = 20000);
      logic [31:0] value;
      int polls = 0;
      do begin
        cycles(20);
        host.read(REG_DRING_HEAD, value);
        polls++;
      end while (value != count && polls < limit / 20);
      tb_check(value == count, $sformatf("DRING_HEAD %0d, expected %0d", value, count));
    endtask

    task wait_idle(int limit = 200000);
      logic [31:0] value;
      int polls = 0;
      do begin
        cycles(100);
        host.read(REG_STATUS, value);
        polls++;
      end while (!value[STAT_IDLE] && polls < limit / 100);
      tb_check(value[STAT_IDLE], $sformatf("STATUS.idle never set (STATUS %h)", value));
    endtask

    function void check_after_fetch(tb_job j, tb_packet p);
      longint unsigned desc_addr = host.dring_base + 64 * j.ring_index;
      longint fetched = dram.desc_done.exists(desc_addr) ? dram.desc_done[desc_addr] : -1;
      tb_note($sformatf("%s: packet held %0d cycles, descriptor in cycle %0d, first beat taken in cycle %0d",
                        j.describe(), p.held_cycles, fetched, j.accept_cycle));
      tb_check(p.held_cycles > 0, $sformatf("%s packet presented before its fetch was never held",
                                            j.describe()));
      tb_check(fetched >= 0 && j.accept_cycle > fetched,
               $sformatf("%s first beat taken in cycle %0d, descriptor arrived in cycle %0d",
                         j.describe(), j.accept_cycle, fetched));
    endfunction

    // all-zero codeword over a noisy channel: mostly positive LLRs
    function void noisy_zero_codeword(tb_job j);
      j.llr.delete();
      for (int i = 0; i < j.e; i++) begin
        int v = rng.range(4, 40);
        if (rng.chance(4)) v = -v;
        j.llr.push_back(byte'(v));
      end
    endfunction

    function tb_job large_job(int bg, int qm, int e, int rv, int ncb, int filler, int crc_type);
      tb_job j = new(next_id++, bg, ZC_MAX);
      j.qm = qm;
      j.e = e;
      j.rv = rv;
      j.ncb = ncb;
      j.filler = filler;
      j.crc_type = crc_type;
      j.name = $sformatf("Zc %0d", ZC_MAX);
      j.sb_addr = new_buffer();
      noisy_zero_codeword(j);
      return j;
    endfunction

    // -------------------------------------------------------------------------
    // Packet matching and flow control
    // -------------------------------------------------------------------------
    // A full queue of jobs waits for data while the next job's packet, whose
    // descriptor cannot be fetched yet, is held at the port.
    task t_stray_full_queue();
      tb_job waiting[QUEUE_ENTRIES];
      tb_job last;
      logic [31:0] value;
      longint presented;
      host.dring_size = 16;
      host.init(2000);
      load_table(0, "zero");
      foreach (waiting[i]) begin
        waiting[i] = from_vector(i % 2 == 0 ? V_SMOKE_BG2 : V_BG2_ZC32);
        waiting[i].send_packet = 0;
        waiting[i].packet_outcome = PKT_NONE;
        waiting[i].name = "no packet";
        host.submit(waiting[i]);
      end
      wait_head(QUEUE_ENTRIES);
      host.read(REG_JOB_COUNT, value);
      tb_check(value == 0, $sformatf("JOB_COUNT %0d when the queue filled, expected 0 with %0d jobs queued at once",
                                     value, QUEUE_ENTRIES));
      last = from_vector(V_SMOKE_BG1);
      host.submit(last);
      source.send(last);
      presented = sys.cycle;
      wait_records();
      foreach (waiting[i])
        tb_note($sformatf("%s record read %0d cycles after the held packet was queued",
                          waiting[i].describe(), waiting[i].record_cycle - presented));
      tb_note($sformatf("%s record read %0d cycles after its packet was queued", last.describe(),
                        last.record_cycle - presented));
      host.read(REG_STRAY_COUNT, value);
      tb_check(value == 0, $sformatf("STRAY_COUNT %0d, expected 0", value));
    endtask

    task t_packet_before_fetch();
      tb_job a, b, c;
      tb_packet pa, pc;
      logic [31:0] value;
      host.init();
      load_table(0, "zero");
      dram.lat_min = 150;
      dram.lat_max = 200;

      // empty queue: the packet waits for its descriptor
      a = from_vector(V_SMOKE_BG2);
      pa = source.build(a);
      host.submit(a);
      source.send_raw(pa);
      wait_records();
      check_after_fetch(a, pa);

      // a job awaits data while the next descriptor is still being fetched
      b = from_vector(V_BG2_ZC32);
      b.send_packet = 0;
      b.packet_outcome = PKT_NONE;
      host.submit(b);
      wait_head(2);
      c = from_vector(V_SMOKE_BG1);
      pc = source.build(c);
      host.submit(c);
      cycles(2);
      source.send_raw(pc);
      wait_records();
      check_after_fetch(c, pc);
      host.read(REG_STRAY_COUNT, value);
      tb_check(value == 0, $sformatf("STRAY_COUNT %0d, expected 0", value));
    endtask

    task t_hd_backpressure();
      int order[6] = '{V_SMOKE_BG1, V_BG2_ZC32, V_SMOKE_BG2, V_BG1_ZC32, V_BG2_RV3, V_BG1_REP};
      tb_job jobs[$];
      longint release_cycle;
      int late = 0;
      host.init();
      load_table(0, "uniform", 1);
      source.gap_pct = 5;
      sink.hold_until = sys.cycle + 30000;
      release_cycle = sink.hold_until;
      foreach (order[i]) begin
        tb_job j = from_vector(order[i]);
        j.et_enable = i % 2;
        jobs.push_back(j);
        submit_and_send(j);
      end
      while (sys.cycle < release_cycle + 3000) @(posedge sys.clk);
      sink.ready_pct = 30;
      sink.hold_until = sys.cycle + 6000;
      wait_records();
      foreach (jobs[i]) begin
        tb_note($sformatf("%s decode %0d to %0d, TLAST in cycle %0d", jobs[i].describe(),
                          jobs[i].decode_cycle, jobs[i].finish_cycle, jobs[i].tlast_cycle));
        if (jobs[i].decode_cycle > release_cycle) late++;
      end
      tb_check(late > 0, "no decode waited for the output backpressure to end");
    endtask

    // -------------------------------------------------------------------------
    // Clean stop and reset
    // -------------------------------------------------------------------------
    task t_clean_stop();
      int order[7] = '{V_HARQ_RV0, V_SMOKE_BG2, V_BG2_ZC32, V_SMOKE_BG1, V_BG1_ZC32, V_BG2_RV3,
                       V_BG1_REP};
      tb_job jobs[$];
      tb_job retx;
      logic [31:0] head;
      int waited = 0;
      int log_size;
      host.init();
      load_table(0, "zero");
      foreach (order[i]) begin
        tb_job j = from_vector(order[i]);
        jobs.push_back(j);
        submit_and_send(j);
      end
      while (sb.records < 2 && waited < 100000) begin
        @(posedge sys.clk);
        waited++;
      end
      host.write(REG_CTRL, 32'h0);
      wait_idle();
      host.read(REG_DRING_HEAD, head);
      tb_note($sformatf("clean stop: %0d of %0d descriptors fetched", head, jobs.size()));
      tb_check(dram.outstanding() == 0,
               $sformatf("%0d AXI transactions outstanding at STATUS.idle", dram.outstanding()));
      log_size = dram.log.size();
      cycles(2000);
      tb_check(dram.log.size() == log_size, "AXI traffic after STATUS.idle with CTRL.enable clear");
      host.drain_completions();
      sb.drain_write_events();
      foreach (jobs[i]) begin
        if (jobs[i].ring_index < head) begin
          tb_check(jobs[i].recorded, $sformatf("%s fetched but no record at STATUS.idle",
                                               jobs[i].describe()));
          if (sk_model_job_sb_mode(jobs[i].handle) != SB_UNTOUCHED)
            tb_check(jobs[i].sb_checked, $sformatf("%s write-back not finished at STATUS.idle",
                                                   jobs[i].describe()));
        end else begin
          jobs[i].expect_record = 0;
        end
      end
      sb.final_check();

      reset_first_access();
      host.init();
      load_table(0, "zero");
      retx = retransmission(jobs[0], V_HARQ_RV2);
      submit_and_send(retx);
      foreach (order[i]) if (i >= head) submit_and_send(from_vector(order[i]));
      wait_records();
      tb_check(!retx.final_status[4+FL_HDR_REJECT],
               "retransmission after a clean stop did not combine with the written buffer");
    endtask

    // a reset lands after the retransmission's first data write, with an APB
    // access in the first cycle after it
    task t_reset_writeback();
      reset_in_writeback("", 1);
    endtask

    // A reset lands after a retransmission's data write to the first beat of
    // the second half, with shape given on 4-bit buffers, and with
    // first_access an APB access in the first cycle after it. A usable header
    // must lie over unchanged data.
    task reset_in_writeback(string shape, bit first_access);
      tb_job p, b, c;
      logic [7:0] old_image[$];
      logic [255:0] header;
      longint unsigned x, span;
      bit usable, intact;
      int waited = 0;
      host.init();
      load_table(0, "zero");
      p = from_vector(V_HARQ_RV0);
      if (shape != "") set_sb4(p, shape);
      x = p.sb_addr;
      span = buffer_span(p);
      submit_and_send(p);
      wait_records();
      for (int i = 0; i < span; i++) old_image.push_back(dram.read_byte(x + i));

      b = retransmission(p, V_HARQ_RV2);
      dram.watch_lo = shape == "" ? x + 32 : x + 32 * (span / 64);
      dram.watch_hi = x + span;
      dram.watch_hits = 0;
      submit_and_send(b);
      while (dram.watch_hits == 0 && waited < 100000) begin
        @(posedge sys.clk);
        waited++;
      end
      tb_check(dram.watch_hits > 0, "no data write of the retransmission landed");
      if (shape != "")
        tb_check(b.writes_seen == 0 && dram.outstanding() > 0,
                 $sformatf("stimulus: reset with %0d APP writes of %s and %0d transactions out",
                           b.writes_seen, b.describe(), dram.outstanding()));
      if (first_access) reset_first_access();
      else apply_reset();

      header = dram.read_beat(x);
      usable = p.header_verdict(header) == HDR_USABLE;
      intact = 1;
      for (int i = 32; i < span; i++) if (dram.read_byte(x + i) !== old_image[i]) intact = 0;
      tb_note($sformatf("after the reset the header is %s and the data %s",
                        usable ? "usable" : "rejected", intact ? "intact" : "changed"));
      tb_check(!usable || intact, "usable header over changed data after a reset in a write-back");

      // the model takes the buffer as left in memory
      for (int i = 0; i < span; i++) sk_model_sb_set(x, i, dram.read_byte(x + i));
      sb.adopt_buffer(x, span);
      host.init();
      load_table(0, "zero");
      c = retransmission(p, V_HARQ_RV2);
      submit_and_send(c);
      wait_records();
    endtask

    // -------------------------------------------------------------------------
    // Soft-buffer ordering
    // -------------------------------------------------------------------------
    task t_flush_then_retx();
      host.init();
      load_table(0, "zero");
      flush_then_retx("", 0);
    endtask

    // A new-data job without usable data between a write-back and a
    // retransmission: no packet, or with length_error a short one. With shape
    // given, the jobs keep 4-bit buffers.
    task flush_then_retx(string shape, bit length_error);
      tb_job p, a, r;
      tb_axi_event_t headers[$], responses[$];
      p = from_vector(V_HARQ_RV0);
      if (shape != "") set_sb4(p, shape);
      a = from_vector(V_HARQ_RV0);
      if (shape != "") set_sb4(a, shape);
      a.sb_addr = p.sb_addr;
      if (length_error) begin
        a.beat_delta = -1;
        a.packet_outcome = PKT_LENGTH;
        a.name = "new data, short packet";
      end else begin
        a.send_packet = 0;
        a.packet_outcome = PKT_NONE;
        a.name = "new data, no packet";
      end
      r = retransmission(p, V_HARQ_RV2);
      submit_and_send(p);
      submit_and_send(a);
      submit_and_send(r);
      wait_records();
      if (shape != "") begin
        expect_code(a, length_error ? ST_LENGTH_ERROR : ST_NO_DATA);
        tb_check(a.sb_checked, $sformatf("%s flush header not seen", a.describe()));
      end

      // header writes: p pending, p final, flush, r pending, r final
      log_at(LOG_AW, p.sb_addr, p.sb_addr, headers);
      log_at(LOG_B, p.sb_addr, p.sb_addr, responses);
      tb_check(headers.size() == 5 && responses.size() == 5,
               $sformatf("%0d header writes and %0d responses, expected 5", headers.size(),
                         responses.size()));
      if (headers.size() >= 3 && responses.size() >= 3) begin
        tb_check(headers[2].cycle > responses[1].cycle,
                 "flush header issued before the previous final header's response");
        tb_check(responses[2].word0[17] == 1, "flush header without the pending bit");
      end
      tb_check(r.final_status[4+FL_HDR_REJECT],
               "retransmission after a flush took the old buffer as usable");
    endtask

    task t_pending_header_error();
      tb_job p, a, r;
      tb_axi_event_t headers[$];
      longint unsigned x;
      host.init();
      load_table(0, "zero");
      p = from_vector(V_HARQ_RV0);
      x = p.sb_addr;
      a = retransmission(p, V_HARQ_RV2);
      a.write_error = WERR_HEADER;
      r = retransmission(p, V_HARQ_RV2);
      // the third header write is the pending header of a
      dram.error_at(x, x + 31, 1, 1, 2);
      submit_and_send(p);
      submit_and_send(a);
      submit_and_send(r);
      wait_records();
      log_at(LOG_AW, x, x, headers);
      tb_check(headers.size() == 6, $sformatf("%0d header writes, expected 6", headers.size()));
      if (headers.size() >= 4)
        tb_check(data_writes_between(a, headers[2].cycle, headers[3].cycle) == 0,
                 "data written after a failed pending header");
      tb_check(r.final_status[4+FL_HDR_REJECT],
               "job after a failed pending header took the old buffer as usable");
    endtask

    // data responses at once, final header response held
    task t_writeback_order();
      tb_job a, b;
      tb_axi_event_t responses[$], reads[$];
      longint unsigned x;
      host.init();
      load_table(0, "zero");
      a = from_vector(V_HARQ_RV0);
      x = a.sb_addr;
      b = retransmission(a, V_HARQ_RV2);
      dram.latency_at(x + 32, x + buffer_span(a) - 1, 1, 1, 1000);
      dram.latency_at(x, x + 31, 1, 600, 1, 1);
      submit_and_send(a);
      submit_and_send(b);
      wait_records();
      log_at(LOG_B, x, x, responses);
      log_at(LOG_AR, x, x, reads);
      tb_check(responses.size() >= 2 && reads.size() >= 1, "header writes or read missing");
      if (responses.size() >= 2 && reads.size() >= 1) begin
        tb_note($sformatf("final header response in cycle %0d, header read in cycle %0d",
                          responses[1].cycle, reads[0].cycle));
        tb_check(reads[0].cycle > responses[1].cycle,
                 "header read before the previous final header's response");
      end
    endtask

    // pending header responses held, data responses at once
    task t_pending_header_order();
      tb_job a, b;
      tb_axi_event_t headers[$], responses[$];
      longint unsigned x;
      host.init();
      load_table(0, "zero");
      a = from_vector(V_HARQ_RV0);
      x = a.sb_addr;
      b = retransmission(a, V_HARQ_RV2);
      dram.latency_at(x, x + 31, 1, 600, 1, 0);
      dram.latency_at(x, x + 31, 1, 600, 1, 1);
      dram.latency_at(x + 32, x + buffer_span(a) - 1, 1, 1, 1000);
      submit_and_send(a);
      submit_and_send(b);
      wait_records();
      log_at(LOG_AW, x, x, headers);
      log_at(LOG_B, x, x, responses);
      tb_check(headers.size() == 4 && responses.size() == 4,
               $sformatf("%0d header writes and %0d responses, expected 4", headers.size(),
                         responses.size()));
      for (int k = 0; k + 1 < headers.size() && k + 1 < responses.size(); k += 2) begin
        tb_note($sformatf("pending header %0d issued in cycle %0d, response in cycle %0d", k / 2,
                          headers[k].cycle, responses[k].cycle));
        tb_check(data_writes_between(a, headers[k].cycle, responses[k].cycle) == 0,
                 "data write issued before the pending header's response");
      end
    endtask

    // -------------------------------------------------------------------------
    // Write after a stored job's reads
    // -------------------------------------------------------------------------
    // Cycles of a stored job's header read, of the last data beat of its
    // bursts and of the first write address to its buffer after the header
    // read. The last beat is taken from every burst, also one that a write
    // overtook.
    function void stored_read_span(tb_job s, output longint header_read, output longint last_beat,
                                   output longint first_write);
      longint unsigned x = s.sb_addr;
      longint unsigned top = x + s.sb_span();
      void'(stored_reads(s, header_read, last_beat));
      first_write = -1;
      foreach (dram.log[i]) begin
        tb_axi_event_t ev = dram.log[i];
        if (ev.id != AXI_ID_SOFT || ev.addr < x || ev.addr >= top || ev.cycle < header_read) continue;
        if (ev.kind == LOG_AW && header_read >= 0) begin
          first_write = ev.cycle;
          break;
        end
      end
    endfunction

    // The stored job S and the new-data job N after it on one buffer, with
    // the cycle from which N could have written and S's reads held late.
    // Without the write-after-read rule N's first write would reach memory
    // before S's last read beat. S must decode the old buffer, N must follow.
    function void check_write_after_stored(tb_job s, tb_job n, longint n_ready, string ready_what);
      longint header_read, last_beat, first_write;
      stored_read_span(s, header_read, last_beat, first_write);
      tb_note($sformatf("%s header read in cycle %0d, last read beat in cycle %0d; %s in cycle %0d; first write in cycle %0d",
                        s.describe(), header_read, last_beat, ready_what, n_ready, first_write));
      tb_check(header_read >= 0 && last_beat > header_read && first_write >= 0,
               "stored job's reads or the next job's write missing from the AXI log");
      tb_check(n_ready >= 0 && n_ready + 200 < last_beat,
               $sformatf("premise: %s in cycle %0d, not 200 cycles before the stored job's last read beat in cycle %0d",
                         ready_what, n_ready, last_beat));
      tb_check(first_write > last_beat,
               $sformatf("first write in cycle %0d, before the stored job's last read beat in cycle %0d",
                         first_write, last_beat));
      expect_seen_code(s, ST_DECODED);
      tb_check(s.writes_seen > 0, $sformatf("%s decoded without APP writes", s.describe()));
      tb_check(n.sb_checked, $sformatf("%s buffer not checked after its write-back", n.describe()));
    endfunction

    // every read burst of the stored job returned 600 cycles after its
    // address and the last one 1,200 cycles after it, a flush on the buffer
    // behind it, in each format. The late last burst stalls the stored walk
    // with a read still open, so a flush that did not wait would be seen.
    task t_stored_flush_order();
      string shapes[2] = '{"", "recommended"};
      int    timeout = 100;
      host.init(timeout);
      load_table(0, "zero");
      foreach (shapes[f]) begin
        tb_job           w, s, n;
        longint unsigned x;
        longint unsigned last_burst;
        longint unsigned desc_addr;
        longint          n_ready = -1;
        w = from_vector(V_HARQ_RV0);
        if (shapes[f] != "") set_sb4(w, shapes[f]);
        x = w.sb_addr;
        submit_and_send(w);
        wait_records();
        s = stored_job(w);
        n = from_vector(V_HARQ_RV2);
        n.sb_addr = x;
        same_table(n, w);
        n.send_packet = 0;
        n.packet_outcome = PKT_NONE;
        n.name = "flush";
        last_burst = x + 512 * ((s.sb_span() - 1) / 512);
        tb_check(last_burst > x, $sformatf("stimulus: %s reads one burst", s.describe()));
        dram.latency_at(last_burst, last_burst + 31, 0, 1200, 1);
        dram.latency_at(x, x + s.sb_span() - 1, 0, 600, (s.sb_span() - 1) / 512);
        host.submit(s);
        host.submit(n);
        wait_records();
        expect_seen_code(n, ST_NO_DATA);
        desc_addr = host.dring_base + 64 * n.ring_index;
        if (dram.desc_done.exists(desc_addr)) n_ready = dram.desc_done[desc_addr] + timeout;
        check_write_after_stored(s, n, n_ready, "flush's descriptor read and timeout over");
      end
    endtask

    // the stored job's header burst returned at once and its later bursts
    // 600 cycles after their addresses, write responses in one cycle, and
    // a new-data job with its packet on the buffer behind it, in each format
    task t_stored_newdata_order();
      string shapes[2] = '{"", "recommended"};
      host.init();
      load_table(0, "zero");
      foreach (shapes[f]) begin
        tb_job           w, s, n;
        longint unsigned x;
        w = from_vector(V_HARQ_RV0);
        if (shapes[f] != "") set_sb4(w, shapes[f]);
        x = w.sb_addr;
        submit_and_send(w);
        wait_records();
        s = stored_job(w);
        tb_check(s.sb_span() > 512, $sformatf("stimulus: %s reads one burst", s.describe()));
        n = from_vector(V_HARQ_RV2);
        n.sb_addr = x;
        same_table(n, w);
        n.name = "new data";
        dram.latency_at(x, x + 31, 0, 1, 1);
        dram.latency_at(x + 512, x + s.sb_span() - 1, 0, 600, (s.sb_span() - 1) / 512);
        dram.latency_at(x, x + w.byte_span() - 1, 1, 1, 64);
        host.submit(s);
        submit_and_send(n);
        wait_records();
        expect_seen_code(n, ST_DECODED);
        check_write_after_stored(s, n, n.accept_cycle + n.beats(), "new-data packet accepted");
      end
    endtask

    // read error on the last burst, after the data writes of earlier bursts
    task t_err_sb_read_late();
      tb_job a, b;
      longint unsigned x, last_burst;
      host.init();
      load_table(0, "zero");
      a = from_vector(V_BG1_ZC32);
      x = a.sb_addr;
      b = retransmission(a, V_BG1_ZC32);
      b.rv = 2;
      b.read_error = 1;
      last_burst = x + 512 * ((buffer_span(a) - 1) / 512);
      dram.latency_at(last_burst, last_burst + 31, 0, 1500, 1);
      dram.error_at(last_burst + 32, last_burst + 63, 0, 1);
      submit_and_send(a);
      submit_and_send(b);
      wait_records();
    endtask

    // -------------------------------------------------------------------------
    // Error responses on soft-buffer headers
    // -------------------------------------------------------------------------
    // stored value of every position as the next job reads it
    function void buffer_values(tb_job j, output int values[]);
      values = new[j.ncb];
      for (int p = 0; p < j.ncb; p++)
        values[p] = j.nibbles() ? sb_level_of(sb.nibble_at(j.sb_addr, p), j.sb_levels) :
                    int'(byte'(dram.read_byte(j.sb_addr + 32 + p)));
    endfunction

    // Every position holds old plus the job's new sum, in the job's format.
    // An empty old stands for an old buffer taken as zero.
    function void expect_buffer_sum(tb_job j, int old[]);
      int sums[], values[];
      bit covered[];
      int wrong = 0;
      j.new_sums(sums, covered);
      buffer_values(j, values);
      for (int p = 0; p < j.ncb; p++) begin
        int expected = j.filler_at(p) ? MAG_MAX : sat31((old.size() > 0 ? old[p] : 0) + sums[p]);
        if (j.nibbles()) expected = sb_level_of(sb_code_of(expected, j.sb_levels), j.sb_levels);
        if (values[p] != expected) begin
          wrong++;
          if (wrong <= 3)
            tb_error($sformatf("%s position %0d holds %0d, expected %0d (old %0d, new sum %0d)",
                               j.describe(), p, values[p], expected,
                               old.size() > 0 ? old[p] : 0, sums[p]));
        end
      end
      tb_check(wrong == 0, $sformatf("%s %0d positions differ from %s plus the new sums",
                                     j.describe(), wrong,
                                     old.size() > 0 ? "the old buffer" : "zero"));
    endfunction

    // header beat of the buffer against the bits a test expects
    function void expect_header(tb_job j, tb_job writer, bit pending, bit write_error,
                                bit zero_old);
      logic [255:0] header = dram.read_beat(j.sb_addr);
      tb_check(header[15:0] == HDR_MAGIC && header[17] == pending && header[18] == write_error &&
               header[19] == zero_old && header[111:96] == writer.job_id[15:0],
               $sformatf("header at %h is %h, expected writer %0d with pending %0b, write_error %0b, zero_old %0b",
                         j.sb_addr, header[127:0], writer.job_id, pending, write_error, zero_old));
    endfunction

    // beats written to the buffer over the whole test
    function int beats_written(tb_job j);
      tb_axi_event_t writes[$];
      int n = 0;
      log_at(LOG_AW, j.sb_addr, j.sb_addr + buffer_span(j) - 1, writes);
      foreach (writes[i]) n += writes[i].len + 1;
      return n;
    endfunction

    // An error response on the header beat takes the old buffer as zero
    // before the walk starts, so no second pass is needed. The retransmission
    // after it combines with what the failed read left.
    task t_hdr_read_error(string shape = "");
      tb_job a, b, c;
      tb_axi_event_t errors[$];
      int none[], old[];
      int data;
      longint unsigned x;
      host.init();
      load_table(0, "zero");
      a = from_vector(V_HARQ_RV0);
      if (shape != "") set_sb4(a, shape);
      x = a.sb_addr;
      b = retransmission(a, V_HARQ_RV2);
      b.read_error = RERR_HEADER;
      c = retransmission(a, V_HARQ_RV2);
      c.rv = 3;
      data = a.nibbles() ? (a.walk_beats() + 1) / 2 : a.walk_beats();
      // a has new data, so the first read of the header beat is b's
      dram.error_at(x, x + 31, 0, 1);
      submit_and_send(a);
      wait_records();
      submit_and_send(b);
      wait_records();

      expect_flags(b, (1 << FL_READ_ERROR) | (1 << FL_ZERO_OLD),
                   (1 << FL_HDR_REJECT) | (1 << FL_WRITE_ERROR));
      log_at(LOG_R_ERROR, x, x + buffer_span(b) - 1, errors);
      tb_check(errors.size() == 1 && errors[0].addr == x,
               $sformatf("stimulus: %0d read errors in the buffer, the first at %h",
                         errors.size(), errors.size() > 0 ? errors[0].addr : 0));
      expect_header(b, b, 0, 0, 1);
      expect_buffer_sum(b, none);
      tb_check(beats_written(b) == 2 * (data + 2),
               $sformatf("%0d beats written by two walks of %0d data beats, expected %0d",
                         beats_written(b), data, 2 * (data + 2)));

      buffer_values(b, old);
      submit_and_send(c);
      wait_records();
      expect_combined(c);
      expect_flags(c, 0, (1 << FL_READ_ERROR) | (1 << FL_WRITE_ERROR));
      expect_header(c, c, 0, 0, 0);
      expect_buffer_sum(c, old);
    endtask

    // An error response on the final header leaves the pending header over
    // the new data. The next job rejects it and writes a usable buffer again.
    task t_final_header_error(string shape = "");
      tb_job a, b, c;
      int none[], old[];
      longint unsigned x;
      host.init();
      load_table(0, "zero");
      a = from_vector(V_HARQ_RV0);
      if (shape != "") set_sb4(a, shape);
      x = a.sb_addr;
      a.write_error = WERR_FINAL;
      b = retransmission(a, V_HARQ_RV2);
      c = retransmission(a, V_HARQ_RV2);
      c.rv = 3;
      // the second header write is the final header of a
      dram.error_at(x, x + 31, 1, 1, 1);
      submit_and_send(a);
      wait_records();

      expect_flags(a, 1 << FL_WRITE_ERROR,
                   (1 << FL_READ_ERROR) | (1 << FL_ZERO_OLD) | (1 << FL_HDR_REJECT));
      expect_header(a, a, 1, 0, 0);
      expect_buffer_sum(a, none);
      tb_check(b.header_verdict(dram.read_beat(x)) == HDR_BASE,
               "header left by the failed final header is usable");

      submit_and_send(b);
      wait_records();
      expect_rejected(b);
      expect_flags(b, 0, (1 << FL_READ_ERROR) | (1 << FL_WRITE_ERROR));
      expect_header(b, b, 0, 0, 1);
      expect_buffer_sum(b, none);

      buffer_values(b, old);
      submit_and_send(c);
      wait_records();
      expect_combined(c);
      expect_header(c, c, 0, 0, 0);
      expect_buffer_sum(c, old);
    endtask

    // A flush header with an error response is the flush's only write, so
    // the buffer keeps the earlier job's header and data, and the
    // retransmission after it combines with them.
    task t_flush_header_error(string shape = "");
      tb_job p, a, r;
      tb_axi_event_t responses[$];
      int old[];
      longint unsigned x;
      host.init();
      load_table(0, "zero");
      p = from_vector(V_HARQ_RV0);
      if (shape != "") set_sb4(p, shape);
      x = p.sb_addr;
      a = from_vector(V_HARQ_RV0);
      same_table(a, p);
      a.sb_addr = x;
      a.send_packet = 0;
      a.packet_outcome = PKT_NONE;
      a.write_error = WERR_HEADER;
      a.name = "new data, no packet";
      r = retransmission(p, V_HARQ_RV2);
      // the third header write is the flush header of a
      dram.error_at(x, x + 31, 1, 1, 2);
      submit_and_send(p);
      wait_records();
      buffer_values(p, old);

      submit_and_send(a);
      submit_and_send(r);
      wait_records();
      expect_code(a, ST_NO_DATA);
      expect_flags(a, 1 << FL_WRITE_ERROR,
                   (1 << FL_READ_ERROR) | (1 << FL_ZERO_OLD) | (1 << FL_HDR_REJECT));
      log_at(LOG_B, x, x, responses);
      tb_check(responses.size() == 5 && responses[2].err && responses[2].word0[17],
               $sformatf("stimulus: %0d header responses, the third with error %0b and word 0 %h",
                         responses.size(), responses.size() > 2 ? responses[2].err : 0,
                         responses.size() > 2 ? responses[2].word0 : 0));
      expect_combined(r);
      expect_flags(r, 0, (1 << FL_READ_ERROR) | (1 << FL_WRITE_ERROR));
      expect_header(r, r, 0, 0, 0);
      expect_buffer_sum(r, old);
    endtask

    // -------------------------------------------------------------------------
    // Error responses of the offset loader and the completion writer
    // -------------------------------------------------------------------------
    task t_err_ofs_read();
      tb_job a, b;
      byte image[];
      logic [31:0] value;
      longint unsigned image_addr = OFS_IMAGE_ADDR + 64'h2000;
      host.init();
      load_table(0, "zero");
      cycles(3000);
      host.int_causes = 0;
      table_image("uniform", 2, image);
      dram.error_at(image_addr + 32 * 100, image_addr + 32 * 100 + 31, 0, 1);
      host.load_offsets(1, image, image_addr, 0, 0);
      host.wait_offsets();
      sk_model_ofs_invalidate(1);
      host.check_bank(1, 0);
      host.read(REG_STATUS, value);
      tb_check(!value[STAT_FATAL], $sformatf("STATUS %h fatal after an offset read error", value));
      cycles(3000);
      tb_check(host.int_causes[INT_OFS_DONE], "no ofs_done interrupt after a failed load");
      a = from_vector(V_SMOKE_BG2);
      a.ofs_bank = 1;
      submit_and_send(a);
      wait_records();
      load_table(1, "uniform", 2, 1, 1);
      b = from_vector(V_SMOKE_BG2);
      b.ofs_bank = 1;
      submit_and_send(b);
      wait_records();
    endtask

    task t_err_cpl_write();
      tb_job a, b, c, d;
      logic [31:0] value;
      int waited = 0;
      host.init();
      load_table(0, "zero");
      a = from_vector(V_SMOKE_BG2);
      b = from_vector(V_BG2_ZC32);
      b.expect_record = 0;
      c = from_vector(V_SMOKE_BG1);
      c.expect_record = 0;
      dram.error_on_txn(AXI_ID_CPL, 1, 2);
      submit_and_send(a);
      submit_and_send(b);
      submit_and_send(c);
      wait_records();
      while (sb.packets.size() < 2 && waited < 100000) begin
        @(posedge sys.clk);
        waited++;
      end
      sb.finish_unrecorded(b);
      sb.finish_unrecorded(c);
      cycles(3000);

      host.read(REG_STATUS, value);
      tb_check(value[STAT_FATAL] && value[STAT_FATAL_CPL] && !value[STAT_FATAL_DESC],
               $sformatf("STATUS %h after a completion write error", value));
      tb_check(host.int_causes[INT_FATAL], "no fatal interrupt");
      host.read(REG_JOB_COUNT, value);
      tb_check(value == 1, $sformatf("JOB_COUNT %0d, expected 1", value));
      host.read(REG_CRING_TAIL, value);
      tb_check(value == 1, $sformatf("CRING_TAIL %0d, expected 1", value));

      d = from_vector(V_SMOKE_BG2);
      d.expect_record = 0;
      d.send_packet = 0;
      host.submit(d);
      cycles(3000);
      host.read(REG_DRING_HEAD, value);
      tb_check(value == 3, $sformatf("DRING_HEAD %0d after the fatal error, expected 3", value));
    endtask

    // -------------------------------------------------------------------------
    // Iteration cap below max_iter, and a time load in the last iteration
    // -------------------------------------------------------------------------
    task t_deadline_cap_late();
      tb_job a, b;
      longint tsc;
      int bgi, rows, waited = 0;
      host.init();
      load_table(0, "zero");

      // 6,000 cycles fit far fewer than 32 iterations, whatever the start
      a = from_vector(V_BG1_ZC32);
      a.et_enable = 0;
      a.max_iter = 32;
      a.deadline = timer.time_at(sys.cycle) + 6000;
      submit_and_send(a);
      wait_records();
      tb_check(a.final_status[4+FL_CAPPED], "job with a tight deadline not capped");

      // the load lands after the last boundary, so the finish is late
      b = from_vector(V_BG1_ZC32);
      b.et_enable = 0;
      b.max_iter = 4;
      b.deadline = 64'd1_000_000;
      submit_and_send(b);
      while (b.writes_seen == 0 && waited < 100000) begin
        @(posedge sys.clk);
        waited++;
      end
      bgi = b.bg - 1;
      rows = sk_model_job_rows(b.handle);
      tsc = b.write_cycle[0] - sk_model_job_write_cycle(b.handle, 0);
      timer.request_load(tsc + sk_model_decode_time(bgi, rows, 3) + 10, b.deadline + 1000);
      wait_records();
      tb_check(b.final_status[4+FL_LATE], "finish after a time load past the deadline not LATE");
    endtask

    // -------------------------------------------------------------------------
    // Early termination with reads of the next iteration issued
    // -------------------------------------------------------------------------
    task t_early_term_cancel();
      int order[5] = '{V_SMOKE_BG1, V_BG1_REP, V_SMOKE_BG2, V_BG2_RV3, V_BG1_ZC32};
      tb_job jobs[$];
      int early = 0;
      host.init();
      load_table(0, "uniform", 1);
      foreach (order[i]) begin
        tb_job j = from_vector(order[i]);
        j.et_enable = 1;
        j.min_iter = 1 + i % 3;
        j.max_iter = 8;
        jobs.push_back(j);
        submit_and_send(j);
      end
      wait_records();
      foreach (jobs[i]) begin
        int bgi = jobs[i].bg - 1;
        int rows = sk_model_job_rows(jobs[i].handle);
        int k = sk_model_job_iters(jobs[i].handle);
        int next_read = sk_model_t_start() + k * sk_model_period(bgi, rows);
        if (!jobs[i].final_status[4+FL_EARLY_TERM]) continue;
        early++;
        tb_note($sformatf("%s stopped after %0d iterations: next iteration's first read at t_s + %0d, finish at t_s + %0d",
                          jobs[i].describe(), k, next_read, sk_model_job_cycles(jobs[i].handle)));
        tb_check(next_read < sk_model_job_cycles(jobs[i].handle),
                 $sformatf("%s no read of the next iteration before the finish", jobs[i].describe()));
      end
      tb_check(early >= 2, $sformatf("%0d early terminations, expected at least 2", early));
    endtask

    // -------------------------------------------------------------------------
    // Product build: throughput and largest lifting size
    // -------------------------------------------------------------------------
    // With marked set, the jobs are the codeblocks of one all-zero TB. With
    // shape given, every job keeps a 4-bit buffer, and from the third on each
    // is a retransmission on the buffer of the job two before it. With traced
    // set, every job is traced.
    task t_throughput(bit marked, string shape = "", bit traced = 0);
      tb_transport zero;
      tb_job jobs[$];
      tb_axi_event_t records[$];
      int count = 6;
      int period_min = 1 << 30;
      int period_max = 0;
      longint gap_max = 0;
      if (ZC_MAX < 384) begin
        tb_error("throughput runs on the product build");
        return;
      end
      void'($value$plusargs("jobs=%d", count));
      zero = zero_transport(1, ZC_MAX, count);
      host.init();
      load_table(0, "uniform", 1);
      source.gap_pct = 0;
      sink.ready_pct = 100;
      for (int i = 0; i < count; i++) begin
        tb_job j = large_job(1, i % 2 == 0 ? 2 : 8, 25344, 0, 66 * 384, 0, 0);
        j.et_enable = 0;
        j.min_iter = 1;
        j.max_iter = 8;
        if (marked) mark_job(j, zero, i, 0);
        if (shape != "") sb4_stream_job(j, jobs, 2, shape);
        if (traced) trace_on(j);
        jobs.push_back(j);
        submit_and_send(j);
      end
      if (marked) sb.add_posting(jobs);
      wait_records();
      if (shape != "") foreach (jobs[i]) if (!jobs[i].new_data) expect_combined(jobs[i]);
      if (traced) check_traces(jobs);

      // completion spacing against T + 64
      for (int i = 1; i < jobs.size(); i++) begin
        longint gap = jobs[i].finish_cycle - jobs[i-1].finish_cycle;
        int decode_time = sk_model_job_cycles(jobs[i].handle);
        tb_note($sformatf("THROUGHPUT job %0d (Qm %0d): finish %0d cycles after the previous, T = %0d, start %0d cycles after the previous finish",
                          jobs[i].job_id, jobs[i].qm, gap, decode_time,
                          jobs[i].decode_cycle - jobs[i-1].finish_cycle));
        tb_check(gap <= decode_time + 64,
                 $sformatf("job %0d finished %0d cycles after the previous, limit T + 64 = %0d",
                           jobs[i].job_id, gap, decode_time + 64));
        if (gap > gap_max) gap_max = gap;
      end

      // iteration period from the APP write cycles
      foreach (jobs[i]) begin
        int per_iteration = sk_model_job_writes_upto(jobs[i].handle, 1);
        for (int n = 0; n + per_iteration < jobs[i].write_cycle.size(); n++) begin
          int period = int'(jobs[i].write_cycle[n+per_iteration] - jobs[i].write_cycle[n]);
          if (period < period_min) period_min = period;
          if (period > period_max) period_max = period;
        end
      end
      tb_note($sformatf("THROUGHPUT largest completion spacing %0d cycles, limit T + 64 = %0d",
                        gap_max, sk_model_decode_time(0, 46, 8) + 64));
      tb_note($sformatf("THROUGHPUT BG1 iteration at R = 46: %0d to %0d cycles for %0d edges, %0d.%03d cycles per edge, budget 363 (1.15 per edge)",
                        period_min, period_max, EDGES_BG1, period_max / EDGES_BG1,
                        (period_max % EDGES_BG1) * 1000 / EDGES_BG1));
      tb_check(period_max > 0 && period_max <= 363,
               $sformatf("BG1 iteration of %0d cycles, budget 363", period_max));

      // record write responses, for information
      foreach (dram.log[i])
        if (dram.log[i].kind == LOG_B && dram.log[i].id == AXI_ID_CPL) records.push_back(dram.log[i]);
      for (int i = 1; i < records.size(); i++)
        tb_note($sformatf("THROUGHPUT record %0d written %0d cycles after the previous", i,
                          records[i].cycle - records[i-1].cycle));
    endtask

    // both graphs at the largest lifting size, zero and random per-edge tables
    task t_smoke_zc384();
      tb_job j;
      if (ZC_MAX < 384) begin
        tb_error("smoke_zc384 runs on the product build");
        return;
      end
      host.init();
      load_table(0, "zero");
      load_table(1, "random", 0, 1, 1);
      for (int bank = 0; bank < 2; bank++) begin
        if (bank == 0) j = large_job(1, 2, 25344, 0, 66 * 384, 200, 1);
        else j = large_job(1, 8, 30000, 2, 66 * 384, 0, 2);
        j.ofs_bank = bank;
        j.et_enable = 1;
        j.min_iter = 2;
        submit_and_send(j);
        if (bank == 0) j = large_job(2, 6, 21000, 1, 50 * 384, 0, 2);
        else j = large_job(2, 4, 9600, 3, 12000, 100, 3);
        j.ofs_bank = bank;
        j.et_enable = 1;
        j.min_iter = 2;
        submit_and_send(j);
      end
      wait_records();
    endtask

    // -------------------------------------------------------------------------
    // Product build: every lifting size above 32 on both graphs
    // -------------------------------------------------------------------------
    // 3GPP TS 38.212 Table 5.3.2-1: set iLS holds a x 2^j for its base a
    function void lifting_sizes_above(int floor, ref int sizes[$], ref int sets[$]);
      int bases[8] = '{2, 3, 5, 7, 9, 11, 13, 15};
      sizes.delete();
      sets.delete();
      for (int s = 0; s < 8; s++) begin
        for (int z = bases[s]; z <= 384; z = 2 * z) begin
          if (z <= floor) continue;
          sizes.push_back(z);
          sets.push_back(s);
        end
      end
    endfunction

    // one transmission: Qm, rv, E, scale, iterations, bank and LLRs
    function void all_zc_transmission(tb_job j, bit zero_codeword);
      int qms[5] = '{1, 2, 4, 6, 8};
      int length = j.ncb - j.filler;
      int e_top = length + length / 2;
      int e_low;
      if (e_top > E_MAX) e_top = E_MAX;
      j.qm = qms[rng.range(0, 4)];
      j.rv = rng.range(0, 3);
      e_low = rng.chance(15) ? 1 : (length / 3) / j.qm;
      if (e_low < 1) e_low = 1;
      j.e = j.qm * rng.range(e_low, e_top / j.qm);
      j.llr_scale = rng.chance(60) ? 16 : rng.range(1, 255);
      j.max_iter = rng.chance(5) ? rng.range(21, 24) : rng.range(1, 4);
      j.min_iter = rng.range(1, j.max_iter);
      j.et_enable = rng.chance(50);
      if (all_zc_layer) begin
        j.et_enable = 1;
        j.et_layer = 1;
      end
      j.ofs_bank = rng.range(0, 1);
      // A flipped bit is kept weak, because a strong one on a degree-1 column
      // outweighs any C2V less its offset and the parity never holds.
      j.llr.delete();
      for (int i = 0; i < j.e; i++) begin
        if (!zero_codeword) j.llr.push_back(byte'(rng.range(-128, 127)));
        else if (rng.chance(4)) j.llr.push_back(byte'(-rng.range(1, 8)));
        else j.llr.push_back(byte'(rng.range(6, 40)));
      end
    endfunction

    // new-data job with a full or limited buffer and optional fillers
    function tb_job all_zc_job(int bg, int zc, bit limited, bit fillers, bit zero_codeword);
      tb_job j = new(next_id++, bg, zc);
      int k = j.k_full();
      int n = (bg == 1 ? 66 : 50) * zc;
      int filler_top = k - 2 * zc - 1 < 3 * zc ? k - 2 * zc - 1 : 3 * zc;
      j.ncb = limited || rng.chance(20) ? rng.range(k - 2 * zc + 1, n - 1) : n;
      j.filler = fillers || rng.chance(30) ? rng.range(1, filler_top) : 0;
      j.crc_type = rng.range(0, 3);
      all_zc_transmission(j, zero_codeword);
      j.name = zero_codeword ? "all_zc codeword" : "all_zc random";
      j.sb_addr = new_buffer();
      if (all_zc_layer && zero_codeword) all_zc_layer_redraw(j);
      return j;
    endfunction

    // retransmission on the first job's buffer and geometry
    function tb_job all_zc_retx(tb_job first, bit zero_codeword);
      tb_job r = new(next_id++, first.bg, first.zc);
      r.ncb = first.ncb;
      r.filler = first.filler;
      r.crc_type = first.crc_type;
      r.sb_addr = first.sb_addr;
      r.new_data = 0;
      all_zc_transmission(r, zero_codeword);
      r.name = zero_codeword ? "all_zc codeword retx" : "all_zc random retx";
      return r;
    endfunction

    task t_all_zc();
      int     sizes[$];
      int     sets[$];
      int     order[$];
      tb_job  jobs[$];
      int     limited_pick[2];
      int     filler_pick[2];
      int     model_sizes = 0;
      int     reached[2][int];
      int     set_hits[8];
      int     qm_hits[int];
      int     rv_hits[4];
      int     retx = 0;
      int     limited = 0;
      int     with_fillers = 0;
      int     repeated = 0;
      int     early = 0;
      int     confirmed = 0;
      int     count;
      longint start_cycle;

      if (ZC_MAX < 384) begin
        tb_error("all_zc runs on the product build");
        return;
      end

      // the 28 sizes above 32, in the model's sets as well
      lifting_sizes_above(32, sizes, sets);
      tb_check(sizes.size() == 28, $sformatf("%0d lifting sizes above 32, expected 28",
                                             sizes.size()));
      foreach (sizes[i])
        tb_check(sk_model_zc_set(sizes[i]) == sets[i],
                 $sformatf("Zc %0d in model set %0d, expected %0d", sizes[i],
                           sk_model_zc_set(sizes[i]), sets[i]));
      for (int z = 33; z <= ZC_MAX; z++) if (sk_model_zc_set(z) >= 0) model_sizes++;
      tb_check(model_sizes == sizes.size(),
               $sformatf("model knows %0d sizes above 32, the table %0d", model_sizes,
                         sizes.size()));
      for (int s = 0; s < 8; s++) begin
        cover_names.push_back($sformatf("zc_set%0d_above_32", s));
        set_hits[s] = 0;
      end
      for (int i = 0; i < 4; i++) rv_hits[i] = 0;

      // weighted tables: bank 0 every weight and offset, bank 1 weights near
      // 1.0 and offsets up to 2
      host.init();
      load_weighted(0, "random");
      load_weighted(1, "mild", 0, 0, 1, 1);

      // every size on both graphs, in an order drawn from the seed
      for (int i = 0; i < 2 * sizes.size(); i++) order.push_back(i);
      for (int i = order.size() - 1; i > 0; i--) begin
        int pick = rng.range(0, i);
        int held = order[i];
        order[i] = order[pick];
        order[pick] = held;
      end
      for (int b = 0; b < 2; b++) begin
        limited_pick[b] = rng.range(0, sizes.size() - 1);
        filler_pick[b] = rng.range(0, sizes.size() - 1);
      end

      start_cycle = sys.cycle;
      foreach (order[p]) begin
        int    bgi = order[p] / sizes.size();
        int    zi = order[p] % sizes.size();
        bit    zero_codeword = rng.chance(50);
        tb_job j = all_zc_job(bgi + 1, sizes[zi], zi == limited_pick[bgi],
                              zi == filler_pick[bgi], zero_codeword);
        sink.ready_pct = rng.range(30, 100);
        jobs.push_back(j);
        submit_and_send(j);
        if (rng.chance(25)) begin
          tb_job r = all_zc_retx(j, zero_codeword);
          jobs.push_back(r);
          submit_and_send(r);
        end
      end
      wait_records();

      // every job decoded, recorded and streamed
      foreach (jobs[i]) begin
        tb_job j = jobs[i];
        bit decoded = j.recorded && (j.final_status & 15) == ST_DECODED;
        tb_check(decoded, $sformatf("%s not decoded: recorded %0b, status %h", j.describe(),
                                    j.recorded, j.final_status));
        tb_check(j.tlast_cycle >= 0, $sformatf("%s no output packet", j.describe()));
        if (!decoded) continue;
        count = reached[j.bg-1].exists(j.zc) ? reached[j.bg-1][j.zc] : 0;
        reached[j.bg-1][j.zc] = count + 1;
        set_hits[sk_model_zc_set(j.zc)]++;
        cover_hit($sformatf("zc_set%0d_above_32", sk_model_zc_set(j.zc)));
        qm_hits[j.qm] = qm_hits.exists(j.qm) ? qm_hits[j.qm] + 1 : 1;
        rv_hits[j.rv]++;
        if (!j.new_data) retx++;
        if (j.ncb < (j.bg == 1 ? 66 : 50) * j.zc) limited++;
        if (j.filler > 0) with_fillers++;
        if (j.e > j.ncb - j.filler) repeated++;
        if (j.final_status[4+FL_EARLY_TERM]) early++;
        if (!j.final_status[4+FL_CRC_FAIL] && !j.final_status[4+FL_NOT_CONFIRMED])
          confirmed++;
      end
      foreach (sizes[i])
        for (int b = 0; b < 2; b++)
          tb_check(reached[b].exists(sizes[i]),
                   $sformatf("BG%0d Zc %0d never decoded", b + 1, sizes[i]));
      tb_check(limited > 0 && with_fillers > 0,
               $sformatf("%0d limited-buffer and %0d filler jobs decoded", limited, with_fillers));

      tb_note($sformatf("ALL_ZC %0d jobs in %0d cycles: BG1 at %0d sizes, BG2 at %0d sizes above Zc 32",
                        jobs.size(), sys.cycle - start_cycle, reached[0].num(),
                        reached[1].num()));
      tb_note($sformatf("ALL_ZC %0d retransmissions, %0d limited buffers, %0d with fillers, %0d with repetition, %0d early terminations, %0d confirmed",
                        retx, limited, with_fillers, repeated, early, confirmed));
      tb_note($sformatf("ALL_ZC Qm 1/2/4/6/8: %0d/%0d/%0d/%0d/%0d, rv 0/1/2/3: %0d/%0d/%0d/%0d",
                        qm_hits.exists(1) ? qm_hits[1] : 0, qm_hits.exists(2) ? qm_hits[2] : 0,
                        qm_hits.exists(4) ? qm_hits[4] : 0, qm_hits.exists(6) ? qm_hits[6] : 0,
                        qm_hits.exists(8) ? qm_hits[8] : 0, rv_hits[0], rv_hits[1], rv_hits[2],
                        rv_hits[3]));
      tb_note($sformatf("ALL_ZC jobs per set iLS 0 to 7: %0d %0d %0d %0d %0d %0d %0d %0d",
                        set_hits[0], set_hits[1], set_hits[2], set_hits[3], set_hits[4],
                        set_hits[5], set_hits[6], set_hits[7]));
    endtask

    // -------------------------------------------------------------------------
    // Completion side held: ring full, record responses held, record AW held
    // -------------------------------------------------------------------------
    // Queue entries and record writes in flight, from the AXI log. A response
    // is counted before a read of the same cycle.
    function void check_queue_limits(output int max_entries, output int max_records);
      int reads = 0, writes = 0, responses = 0;
      int i = 0;
      max_entries = 0;
      max_records = 0;
      while (i < dram.log.size()) begin
        longint cycle = dram.log[i].cycle;
        int first = i;
        while (i < dram.log.size() && dram.log[i].cycle == cycle) begin
          if (dram.log[i].kind == LOG_B && dram.log[i].id == AXI_ID_CPL) responses++;
          i++;
        end
        for (int k = first; k < i; k++) begin
          if (dram.log[k].kind == LOG_AR && dram.log[k].id == AXI_ID_DESC) reads++;
          if (dram.log[k].kind == LOG_AW && dram.log[k].id == AXI_ID_CPL) writes++;
        end
        if (reads - responses > max_entries) max_entries = reads - responses;
        if (writes - responses > max_records) max_records = writes - responses;
        tb_check(reads - responses <= QUEUE_ENTRIES,
                 $sformatf("cycle %0d: %0d descriptor reads issued against %0d record responses, more than %0d queue entries",
                           cycle, reads, responses, QUEUE_ENTRIES));
        tb_check(writes - responses <= 4,
                 $sformatf("cycle %0d: %0d record writes outstanding", cycle, writes - responses));
      end
    endfunction

    task t_cpl_backpressure();
      int order[18] = '{V_SMOKE_BG2, V_ZC2, V_BG2_RV3, V_BG2_ZC32, V_SMOKE_BG2, V_ZC2, V_BG2_RV3,
                        V_SMOKE_BG1, V_BG2_ZC32, V_SMOKE_BG2, V_ZC2, V_BG2_RV3, V_SMOKE_BG1,
                        V_ZC2, V_BG2_RV3, V_SMOKE_BG2, V_ZC2, V_BG2_ZC32};
      int held = 3 + QUEUE_ENTRIES;
      tb_job jobs[$];
      tb_axi_event_t records[$];
      logic [31:0] value;
      longint unsigned ring_hi;
      longint hold_start, release_cycle;
      int finished_in_hold = 0, sent_in_hold = 0;
      int max_entries, max_records;
      host.dring_size = 32;
      host.cring_size = 4;
      ring_hi = host.cring_base + 32 * host.cring_size - 1;
      host.init();
      load_table(0, "uniform", 1);
      source.gap_pct = 5;

      // ring of four entries, never read: three records, then a full queue behind
      host.service_on = 0;
      cycles(200);
      for (int i = 0; i < held + 1; i++) begin
        tb_job j = from_vector(order[i]);
        j.et_enable = i % 2;
        jobs.push_back(j);
        submit_and_send(j);
      end
      wait_head(held, 60000);
      hold_start = sys.cycle;
      cycles(6000);
      host.read(REG_CRING_TAIL, value);
      tb_check(value == 3, $sformatf("CRING_TAIL %0d with the ring full, expected 3", value));
      host.read(REG_JOB_COUNT, value);
      tb_check(value == 3, $sformatf("JOB_COUNT %0d with the ring full, expected 3", value));
      host.read(REG_DRING_HEAD, value);
      tb_check(value == held, $sformatf("DRING_HEAD %0d with %0d jobs queued behind a full ring, expected %0d",
                                        value, QUEUE_ENTRIES, held));
      host.read(REG_STATUS, value);
      tb_check(!value[STAT_IDLE], "STATUS.idle set with a record waiting for ring space");
      log_at(LOG_AW, host.cring_base, ring_hi, records);
      tb_check(records.size() == 3, $sformatf("%0d record writes with CRING_HEAD at 0, expected 3",
                                              records.size()));
      foreach (records[i])
        tb_check(records[i].addr != host.cring_base + 32 * 3,
                 $sformatf("record written to entry 3 in cycle %0d with CRING_HEAD at 0",
                           records[i].cycle));
      sent_in_hold = sb.packets.size() + sink.done.size();
      release_cycle = sys.cycle;
      tb_note($sformatf("ring full from cycle %0d or earlier to %0d, %0d output packets waiting for their records",
                        hold_start, release_cycle, sent_in_hold));
      host.service_on = 1;

      // record responses held for 2,500 cycles, four jobs queued behind
      dram.latency_at(host.cring_base, ring_hi, 1, 2500, 4);
      for (int i = held + 1; i < held + 4; i++) begin
        tb_job j = from_vector(order[i]);
        jobs.push_back(j);
        submit_and_send(j);
      end
      cycles(4000);

      // record AW of ID 3 refused for 2,000 cycles
      dram.aw_hold_id = AXI_ID_CPL;
      dram.aw_hold_until = sys.cycle + 2000;
      for (int i = held + 4; i < held + 7; i++) begin
        tb_job j = from_vector(order[i]);
        j.et_enable = 1;
        jobs.push_back(j);
        submit_and_send(j);
      end
      wait_records(300000);

      foreach (jobs[i]) begin
        tb_note($sformatf("%s ring entry %0d: decode %0d to %0d, TLAST in cycle %0d, record read in cycle %0d",
                          jobs[i].describe(), jobs[i].ring_index, jobs[i].decode_cycle,
                          jobs[i].finish_cycle, jobs[i].tlast_cycle, jobs[i].record_cycle));
        if (jobs[i].finish_cycle >= 0 && jobs[i].finish_cycle < release_cycle &&
            jobs[i].ring_index >= 3)
          finished_in_hold++;
      end
      tb_note($sformatf("%0d decodes finished behind the full ring", finished_in_hold));
      tb_check(finished_in_hold > 0, "no decode finished while the ring was full");
      check_queue_limits(max_entries, max_records);
      tb_note($sformatf("queue entries in use at most %0d, record writes outstanding at most %0d",
                        max_entries, max_records));
      tb_check(max_records >= 2, "record responses never held with two or more records outstanding");
      host.read(REG_JOB_COUNT, value);
      tb_check(value == jobs.size(), $sformatf("JOB_COUNT %0d, expected %0d", value, jobs.size()));
      host.read(REG_CRING_TAIL, value);
      tb_check(value == jobs.size() % host.cring_size,
               $sformatf("CRING_TAIL %0d, expected %0d", value, jobs.size() % host.cring_size));
    endtask

    // -------------------------------------------------------------------------
    // Offset loads requested around the decode start of a job on that bank
    // -------------------------------------------------------------------------
    function void stage_image(ref byte image[]);
      sk_model_ofs_clear();
      foreach (image[i]) sk_model_ofs_byte(i, int'(image[i]) & 255);
    endfunction

    // staged image committed to a model bank, with its own CRC
    function void commit_image(int bank, ref byte image[], input int format = OFS_FORMAT_0);
      stage_image(image);
      void'(sk_model_ofs_commit(bank, sk_model_ofs_crc(format), format));
    endfunction

    function tb_job swap_job();
      tb_job j = new(next_id++, 2, 16);
      j.e = 800;
      j.ncb = 800;
      j.max_iter = 3;
      j.min_iter = 1;
      j.et_enable = 0;
      j.name = "swap";
      j.sb_addr = new_buffer();
      for (int i = 0; i < j.e; i++) j.llr.push_back(byte'(rng.range(-60, 60)));
      return j;
    endfunction

    // model runs with the old and the new table of bank 0
    function void prepare_both(tb_job j, ref byte old_image[], ref byte new_image[],
                               input int old_format = OFS_FORMAT_0,
                               input int new_format = OFS_FORMAT_0);
      int differ = 0;
      commit_image(j.ofs_bank, old_image, old_format);
      j.prepare();
      j.swap_tables();
      commit_image(j.ofs_bank, new_image, new_format);
      j.prepare();
      j.swap_tables();
      for (int n = 0; n < sk_model_job_writes(j.handle) && n < sk_model_job_writes(j.alt_handle);
           n++)
        for (int l = 0; l < j.zc; l++)
          if (sk_model_job_write_lane(j.handle, n, l) != sk_model_job_write_lane(j.alt_handle, n, l))
            differ++;
      tb_check(sk_model_job_write_cycle(j.handle, 0) == sk_model_job_write_cycle(j.alt_handle, 0),
               "first APP write cycle differs between the two tables");
      tb_check(differ > 0, $sformatf("%s decodes alike with both tables", j.describe()));
    endfunction

    // First descriptor read to decode start, with no load requested
    task swap_calibrate(ref byte image[], output longint delay);
      tb_job j = swap_job();
      commit_image(0, image);
      host.service_on = 0;
      cycles(200);
      host.submit(j);
      delay = -host.access_cycle;
      source.send(j);
      host.service_on = 1;
      while (!j.recorded && sys.cycle < j.submit_cycle + 60000) @(posedge sys.clk);
      tb_check(j.decode_cycle >= 0, $sformatf("%s not decoded", j.describe()));
      delay += j.decode_cycle;
    endtask

    task t_bank_swap_start();
      byte images[2][];
      longint unsigned image_addr[2];
      int unsigned crc[2];
      int offsets[$] = '{-300, -40, -8, -7, -6, -5, -4, -3, -2, -1, 0, 1, 2, 3, 4, 5, 6, 7, 8, 40,
                         300};
      int current = 0;
      longint delay, delay_again;
      int old_used = 0, new_used = 0, same_cycle = 0, cycle_before = 0;
      host.init();
      dram.lat_min = 80;
      dram.lat_max = 80;
      dram.ready_pct = 100;
      dram.gap_pct = 0;
      source.gap_pct = 0;
      sink.ready_pct = 100;
      for (int t = 0; t < 2; t++) begin
        table_image("random", 0, images[t]);
        image_addr[t] = OFS_IMAGE_ADDR + 64'h2000 * t;
        stage_image(images[t]);
        crc[t] = sk_model_ofs_crc(OFS_FORMAT_0);
      end
      host.load_offsets(0, images[1], image_addr[1]);
      host.load_offsets(0, images[0], image_addr[0]);

      // the same job twice without a load gives the decode start
      swap_calibrate(images[0], delay);
      swap_calibrate(images[0], delay_again);
      tb_note($sformatf("BANK_SWAP_START decode start %0d and %0d cycles after the doorbell",
                        delay, delay_again));
      tb_check(delay == delay_again && delay > 0,
               "decode start after the doorbell differs between two identical jobs");

      foreach (offsets[k]) begin
        tb_job j = swap_job();
        int next = 1 - current;
        longint doorbell, target, request, last_beat, first_read;
        tb_axi_event_t reads[$];
        tb_axi_event_t lasts[$];

        prepare_both(j, images[current], images[next]);
        host.write(REG_OFS_ADDR_LO, image_addr[next][31:0]);
        host.write(REG_OFS_ADDR_HI, 32'(image_addr[next][39:32]));
        host.write(REG_OFS_CRC, crc[next]);
        host.service_on = 0;
        cycles(200);
        host.submit(j);
        doorbell = host.access_cycle;
        source.send(j);
        target = doorbell + delay + offsets[k];

        // the access phase is two cycles after the call
        do @(posedge sys.clk); while (sys.cycle < target - 2);
        host.write(REG_OFS_CTRL, 32'(1 << OFS_CTRL_START));
        request = host.access_cycle;
        j.alt_load_cycle = request;
        sb.ofs_load_cycle.push_back(request);
        sb.ofs_load_bank.push_back(0);
        host.service_on = 1;
        tb_check(request == target, $sformatf("load requested in cycle %0d, aimed at %0d", request,
                                              target));

        while (!j.recorded && sys.cycle < request + 60000) @(posedge sys.clk);
        host.wait_offsets();
        host.check_bank(0, 1);
        current = next;
        if (j.decode_cycle < 0) begin
          tb_error($sformatf("%s not decoded", j.describe()));
          continue;
        end

        // load bursts after the request
        log_at(LOG_AR, image_addr[next], image_addr[next] + OFS_IMAGE0_BYTES - 1, reads);
        log_at(LOG_R_LAST, image_addr[next], image_addr[next] + OFS_IMAGE0_BYTES - 1, lasts);
        first_read = -1;
        last_beat = -1;
        foreach (reads[i]) if (reads[i].cycle > request && first_read < 0) first_read = reads[i].cycle;
        foreach (lasts[i]) if (lasts[i].cycle > request) last_beat = lasts[i].cycle;

        tb_note($sformatf("BANK_SWAP_START request at t_s(no load) %s%0d: decode %0d to %0d, request %0d, load reads %0d to %0d, table %s",
                          offsets[k] >= 0 ? "+" : "", offsets[k], j.decode_cycle, j.finish_cycle,
                          request, first_read, last_beat, j.alt_taken ? "new" : "old"));
        if (request < j.decode_cycle) begin
          new_used++;
          if (offsets[k] == -1) cycle_before++;
          tb_check(last_beat >= 0 && j.decode_cycle > last_beat,
                   $sformatf("%s decode start in cycle %0d, load requested in cycle %0d ended in cycle %0d",
                             j.describe(), j.decode_cycle, request, last_beat));
        end else begin
          old_used++;
          if (request == j.decode_cycle) same_cycle++;
          tb_check(first_read >= j.finish_cycle,
                   $sformatf("%s decode %0d to %0d: load requested in cycle %0d read its image from cycle %0d",
                             j.describe(), j.decode_cycle, j.finish_cycle, request, first_read));
          tb_check(j.decode_cycle == doorbell + delay,
                   $sformatf("%s decode start in cycle %0d, expected %0d with the load requested in cycle %0d",
                             j.describe(), j.decode_cycle, doorbell + delay, request));
        end
        if (offsets[k] < 0)
          tb_check(request < j.decode_cycle,
                   $sformatf("%s decode started in cycle %0d, after a load requested %0d cycles before its start",
                             j.describe(), j.decode_cycle, -offsets[k]));
      end
      tb_note($sformatf("BANK_SWAP_START %0d decodes with the old table, %0d with the new, %0d loads in the start cycle, %0d in the cycle before",
                        old_used, new_used, same_cycle, cycle_before));
      tb_check(same_cycle > 0 && cycle_before > 0,
               "no load requested in the decode start cycle or the cycle before");
      wait_records();
    endtask

    // =========================================================================
    // Pair decoding
    // =========================================================================
    // E as a multiple of 24, so that every Qm divides it
    function int qm_multiple(int length);
      int e = 24 * ((length + 23) / 24);
      return e > E_MAX ? 24 * (E_MAX / 24) : e;
    endfunction

    // every row active: E covers the whole circular buffer
    function tb_job half_job(int bg, int zc, int bank = 0);
      tb_job j = new(next_id++, bg, zc);
      int qms[5] = '{1, 2, 4, 6, 8};
      j.e = qm_multiple(j.ncb + j.ncb / 8);
      j.qm = qms[rng.range(0, 4)];
      j.crc_type = rng.range(0, 3);
      j.llr_scale = rng.chance(50) ? 16 : rng.range(8, 40);
      j.min_iter = 1;
      j.max_iter = rng.range(5, 8);
      j.et_enable = 0;
      j.ofs_bank = bank;
      j.name = "half";
      j.sb_addr = new_buffer();
      noisy_zero_codeword(j);
      draw_format(j);
      return j;
    endfunction

    // same bg, zc, coverage and bank as first, so the model gives the same R
    function tb_job partner(tb_job first);
      tb_job j = half_job(first.bg, first.zc, first.ofs_bank);
      j.e = first.e;
      j.rv = first.rv;
      j.ncb = first.ncb;
      j.filler = first.filler;
      if (j.e % j.qm != 0) j.qm = first.qm;
      j.name = "partner";
      noisy_zero_codeword(j);
      return j;
    endfunction

    function tb_job full_job(int bg, int iterations);
      int sizes[$];
      tb_job j;
      for (int z = HALF_LANES + 1; z <= ZC_MAX; z++) if (sk_model_zc_set(z) >= 0) sizes.push_back(z);
      j = new(next_id++, bg, sizes[rng.range(0, sizes.size() - 1)]);
      j.e = qm_multiple(j.ncb);
      j.qm = 2;
      j.min_iter = 1;
      j.max_iter = iterations;
      j.et_enable = 0;
      j.name = "full";
      j.sb_addr = new_buffer();
      noisy_zero_codeword(j);
      draw_format(j);
      return j;
    endfunction

    // A long full decode in front, so that the half jobs behind it load in
    // its shadow and the first of them can find its partner loaded.
    function tb_job leader_job(int iterations = 10);
      tb_job j = new(next_id++, 1, ZC_MAX);
      j.e = qm_multiple(j.ncb);
      j.qm = 2;
      j.min_iter = 1;
      j.max_iter = iterations;
      j.et_enable = 0;
      j.name = "leader";
      j.sb_addr = new_buffer();
      noisy_zero_codeword(j);
      draw_format(j);
      return j;
    endfunction

    // every LLR strong and right, so the termination test passes at once
    function void clean_codeword(tb_job j);
      j.llr.delete();
      for (int i = 0; i < j.e; i++) j.llr.push_back(byte'(rng.range(20, 40)));
    endfunction

    task pair_setup(int nodata_timeout = 0);
      host.dring_size = 32;
      host.init(nodata_timeout);
      load_table(0, "zero");
      load_table(1, "uniform", 1, 1, 1);
    endtask

    task pair_disable(bit off);
      logic [31:0] value;
      host.set_pair_disable(off);
      host.read(REG_CTRL, value);
      tb_check(value[CTRL_PAIR_DISABLE] == off,
               $sformatf("CTRL %h after writing pair_disable %0b", value, off));
    endtask

    task pair_submit(tb_job j, bit send = 1);
      if (j.handle < 0) j.prepare();
      host.submit(j);
      if (send && j.send_packet) source.send(j);
    endtask

    function void expect_pair(tb_job first, tb_job second);
      sb.expect_partners(first, second);
      tb_check(first.handle >= 0 && second.handle >= 0 &&
               sk_model_job_rows(first.handle) == sk_model_job_rows(second.handle),
               $sformatf("stimulus: %s and %s meant to pair differ in R", first.describe(),
                         second.describe()));
    endfunction

    function void expect_alone(tb_job j);
      tb_job one[$] = '{j};
      sb.expect_paired(one, 0);
    endfunction

    // decode start of a job, from its first APP write
    task wait_decoding(tb_job j, output longint start, input int limit = 100000);
      int waited = 0;
      while (j.writes_seen == 0 && waited < limit) begin
        @(posedge sys.clk);
        waited++;
      end
      tb_check(j.writes_seen > 0, $sformatf("%s no APP write within %0d cycles", j.describe(),
                                            limit));
      if (j.writes_seen > 0) start = j.write_cycle[0] - sk_model_job_write_cycle(j.handle, 0);
      else start = sys.cycle;
    endtask

    function longint decode_time(tb_job j, int iterations);
      return sk_model_decode_time(j.bg - 1, sk_model_job_rows(j.handle), iterations);
    endfunction

    // cycle of the last soft-buffer header write response of a job
    function longint header_response(tb_job j);
      tb_axi_event_t responses[$];
      log_at(LOG_B, j.sb_addr, j.sb_addr, responses);
      return responses.size() > 0 ? responses[responses.size()-1].cycle : -1;
    endfunction

    // cycle of the write response of a job's completion record
    function longint record_response(tb_job j);
      foreach (dram.log[i])
        if (dram.log[i].kind == LOG_B && dram.log[i].id == AXI_ID_CPL &&
            dram.log[i].word0[15:0] == j.job_id[15:0])
          return dram.log[i].cycle;
      return -1;
    endfunction

    // -------------------------------------------------------------------------
    // Pairs at several sizes and tables
    // -------------------------------------------------------------------------
    // With lead_iterations set, every pair stands behind a leader of that
    // many iterations, because at product half sizes two loads can outlast
    // the decode of the pair before them.
    task pair_group(int bgs[], int sizes[], int banks[], int lead_iterations = 0);
      tb_job lead = leader_job();
      tb_job pairs[$];
      pair_submit(lead);
      expect_alone(lead);
      foreach (sizes[k]) begin
        tb_job a, b;
        if (lead_iterations > 0 && k > 0) begin
          lead = leader_job(lead_iterations);
          pair_submit(lead);
          expect_alone(lead);
        end
        a = half_job(bgs[k], sizes[k], banks[k]);
        b = partner(a);
        pair_submit(a);
        pair_submit(b);
        expect_pair(a, b);
        pairs.push_back(a);
        pairs.push_back(b);
      end
      wait_records();
      for (int k = 0; k + 1 < pairs.size(); k += 2)
        tb_note($sformatf("pair %s and %s: second packet accepted in cycle %0d, its final header response in cycle %0d, decode start in cycle %0d",
                          pairs[k].describe(), pairs[k+1].describe(), pairs[k+1].accept_cycle,
                          header_response(pairs[k+1]), pairs[k].decode_cycle));
    endtask

    task t_pair_sizes();
      pair_setup();
      if (HALF_LANES >= 192) begin
        pair_sizes_product();
        return;
      end
      pair_group('{1, 2, 1, 2, 1}, '{2, HALF_LANES, HALF_LANES, 2, 12}, '{0, 1, 0, 1, 1});
      load_table(0, "random");
      pair_group('{2, 1, 2, 1}, '{5, 8, HALF_LANES, 2}, '{0, 0, 0, 1});
      wait_records(300000);
    endtask

    // Product build: half sizes from every set of TS 38.212 Table 5.3.2-1,
    // each on both graphs, first on the zero and uniform tables, then on the
    // random one.
    task pair_sizes_product();
      int sizes[] = '{36, 96, 144, 176, HALF_LANES, 128, 160, 112, 104, 120};
      int bgs[] = new[sizes.size()];
      int banks[] = new[sizes.size()];
      foreach (sizes[k]) begin
        bgs[k] = 1 + k % 2;
        banks[k] = k % 3 == 2 ? 1 : 0;
      end
      pair_group(bgs, sizes, banks, 16);
      load_table(0, "random");
      foreach (sizes[k]) begin
        bgs[k] = 2 - k % 2;
        banks[k] = k % 4 == 3 ? 1 : 0;
      end
      pair_group(bgs, sizes, banks, 16);
      wait_records(300000);
    endtask

    // -------------------------------------------------------------------------
    // Adjacent half jobs that must not pair
    // -------------------------------------------------------------------------
    // A decodes alone, then B pairs with C behind it
    task t_pair_differ(string what);
      tb_job a, b, c;
      pair_setup();
      pair_submit(leader_job());
      a = half_job(1, 8);
      case (what)
        "bg": b = half_job(2, 8);
        "zc": b = half_job(1, 4);
        "bank": begin
          b = partner(a);
          b.ofs_bank = 1;
        end
        default: begin
          b = partner(a);
          b.e = qm_multiple(b.ncb / 3);
          noisy_zero_codeword(b);
        end
      endcase
      b.name = $sformatf("differs in %s", what);
      c = partner(b);
      pair_submit(a);
      pair_submit(b);
      pair_submit(c);
      tb_check(sk_model_job_rows(a.handle) != sk_model_job_rows(b.handle) || what != "rows",
               "stimulus: rows of the two jobs alike");
      expect_alone(a);
      expect_pair(b, c);
      wait_records(300000);
    endtask

    // The partner's packet comes only once A decodes. B then pairs with C.
    task t_pair_not_loaded();
      tb_job a, b, c;
      longint start, response;
      pair_setup();
      pair_submit(leader_job());
      a = half_job(1, 8);
      b = partner(a);
      b.name = "late packet";
      c = partner(b);
      pair_submit(a);
      pair_submit(b, 0);
      pair_submit(c, 0);
      wait_decoding(a, start);
      source.send(b);
      source.send(c);
      expect_alone(a);
      expect_pair(b, c);
      wait_records(300000);
      response = header_response(b);
      tb_note($sformatf("%s decode start in cycle %0d, partner's final header response in cycle %0d",
                        a.describe(), a.decode_cycle, response));
      tb_check(a.decode_cycle >= 0 && a.decode_cycle < response,
               $sformatf("%s decode start in cycle %0d, not before the partner's final header response in cycle %0d",
                         a.describe(), a.decode_cycle, response));
    endtask

    // A job that ends before its load breaks the adjacency of A and C
    task t_pair_partner(string what);
      tb_job a, x, c, d;
      pair_setup();
      pair_submit(leader_job());
      a = half_job(1, 8);
      x = partner(a);
      case (what)
        "invalid": begin
          x.zc = 17;
          x.name = "Zc not a lifting size";
        end
        "nodata": begin
          x.send_packet = 0;
          x.packet_outcome = PKT_NONE;
          x.name = "no packet";
        end
        default: begin
          x.beat_delta = -1;
          x.packet_outcome = PKT_LENGTH;
          x.name = "short packet";
        end
      endcase
      c = partner(a);
      d = partner(a);
      pair_submit(a);
      pair_submit(x);
      pair_submit(c);
      pair_submit(d);
      expect_alone(a);
      expect_pair(c, d);
      wait_records(300000);
    endtask

    task t_pair_bank_invalid();
      tb_job a, b, c, d;
      byte image[];
      host.dring_size = 32;
      host.init();
      load_table(0, "zero");
      table_image("uniform", 1, image);
      host.load_offsets(1, image, OFS_IMAGE_ADDR + 64'h2000, 1, 1);
      pair_submit(leader_job());
      a = half_job(1, 8, 1);
      b = partner(a);
      pair_submit(a);
      pair_submit(b);
      pair_submit(leader_job());
      c = half_job(1, 8, 0);
      d = partner(c);
      pair_submit(c);
      pair_submit(d);
      expect_alone(a);
      expect_alone(b);
      expect_pair(c, d);
      wait_records(300000);
      tb_check((a.final_status & 15) == ST_BANK_INVALID && (b.final_status & 15) == ST_BANK_INVALID,
               "jobs on the invalid bank not BANK_INVALID");
    endtask

    task t_pair_off();
      tb_job a, b, c, d;
      pair_setup();
      pair_disable(1);
      pair_submit(leader_job());
      a = half_job(1, 8);
      b = partner(a);
      pair_submit(a);
      pair_submit(b);
      expect_alone(a);
      expect_alone(b);
      wait_records();
      pair_disable(0);
      pair_submit(leader_job());
      c = half_job(2, 4);
      d = partner(c);
      pair_submit(c);
      pair_submit(d);
      expect_pair(c, d);
      wait_records(300000);
    endtask

    // the host's CTRL write of enable alone keeps pairing on
    task t_pair_ctrl_enable_only();
      tb_job a, b;
      logic [31:0] value;
      pair_setup();
      host.read(REG_CTRL, value);
      tb_check(!value[CTRL_PAIR_DISABLE], $sformatf("CTRL %h after a write of 1", value));
      pair_submit(leader_job());
      a = half_job(2, HALF_LANES);
      b = partner(a);
      pair_submit(a);
      pair_submit(b);
      expect_pair(a, b);
      wait_records(300000);
    endtask

    // -------------------------------------------------------------------------
    // One job of a pair stopping while the other runs on
    // -------------------------------------------------------------------------
    task t_pair_stop_term();
      tb_job a, b, c, d;
      pair_setup();
      pair_submit(leader_job());
      a = half_job(1, 8);
      b = partner(a);
      c = partner(a);
      d = partner(a);
      a.et_enable = 1;
      a.max_iter = 20;
      clean_codeword(a);
      b.max_iter = 12;
      c.max_iter = 12;
      d.et_enable = 1;
      d.max_iter = 20;
      d.min_iter = 2;
      clean_codeword(d);
      pair_submit(a);
      pair_submit(b);
      pair_submit(c);
      pair_submit(d);
      expect_pair(a, b);
      expect_pair(c, d);
      wait_records(300000);
      tb_check(a.final_status[4+FL_EARLY_TERM] && d.final_status[4+FL_EARLY_TERM],
               "stimulus: a clean codeword did not terminate early");
      tb_check(sk_model_job_iters(a.handle) < sk_model_job_iters(b.handle) &&
               sk_model_job_iters(d.handle) < sk_model_job_iters(c.handle),
               "stimulus: the terminating job ran as long as its partner");
    endtask

    // deadlines leave about 5,000 cycles of decode to the capped job
    task t_pair_stop_cap();
      tb_job lead, a, b, c, d;
      longint start;
      pair_setup();
      lead = leader_job();
      pair_submit(lead);
      wait_decoding(lead, start);
      a = half_job(1, 8);
      b = partner(a);
      a.max_iter = 32;
      a.deadline = timer.time_at(start + decode_time(lead, lead.max_iter)) + 5000;
      b.max_iter = 20;
      pair_submit(a);
      pair_submit(b);
      expect_pair(a, b);
      wait_decoding(b, start);
      c = partner(a);
      d = partner(a);
      c.max_iter = 20;
      d.max_iter = 32;
      d.deadline = timer.time_at(start + decode_time(b, b.max_iter)) + 5000;
      pair_submit(c);
      pair_submit(d);
      expect_pair(c, d);
      wait_records(300000);
      tb_check(a.final_status[4+FL_CAPPED] && d.final_status[4+FL_CAPPED],
               "stimulus: a job with a near deadline not capped");
      tb_check(sk_model_job_iters(a.handle) < sk_model_job_iters(b.handle) &&
               sk_model_job_iters(d.handle) < sk_model_job_iters(c.handle),
               "stimulus: the capped job ran as long as its partner");
    endtask

    // A load two periods short of the deadline stops the job with that deadline
    // while its partner runs on, first A of the pair and then B. Each deadline
    // is set from the time after the earlier load, so every load moves the
    // time forward and lands while the pair decodes.
    task t_pair_stop_time_load();
      tb_job lead, a, b, c, d;
      longint start, load_cycle;
      int period;
      pair_setup();
      lead = leader_job();
      pair_submit(lead);
      wait_decoding(lead, start);
      a = half_job(1, 8);
      b = partner(a);
      a.max_iter = 24;
      a.deadline = timer.time_at(sys.cycle) + 200000;
      b.max_iter = 24;
      pair_submit(a);
      pair_submit(b);
      expect_pair(a, b);
      period = sk_model_period(a.bg - 1, sk_model_job_rows(a.handle));
      wait_decoding(a, start);
      load_cycle = start + decode_time(a, 3);
      timer.request_load(load_cycle, a.deadline - 2 * period - 10);
      while (sys.cycle <= load_cycle + 1) @(posedge sys.clk);
      check_time_load(load_cycle, start, start + decode_time(b, b.max_iter));

      c = partner(a);
      d = partner(a);
      c.max_iter = 24;
      d.max_iter = 24;
      d.deadline = timer.time_at(sys.cycle) + 200000;
      pair_submit(c);
      pair_submit(d);
      expect_pair(c, d);
      wait_decoding(c, start);
      load_cycle = start + decode_time(c, 3);
      timer.request_load(load_cycle, d.deadline - 2 * period - 10);
      while (sys.cycle <= load_cycle + 1) @(posedge sys.clk);
      check_time_load(load_cycle, start, start + decode_time(c, c.max_iter));
      wait_records(300000);

      tb_check(a.final_status[4+FL_CAPPED] == 0 && d.final_status[4+FL_CAPPED] == 0,
               "stimulus: a job meant to stop on the boundary check was capped at its start");
      tb_check(a.decode_cycle >= 0 && a.decode_cycle == b.decode_cycle &&
               c.decode_cycle >= 0 && c.decode_cycle == d.decode_cycle,
               "stimulus: the jobs of a pair did not start together");
      tb_check(sk_model_job_iters(a.handle) < sk_model_job_iters(b.handle) &&
               sk_model_job_iters(d.handle) < sk_model_job_iters(c.handle),
               "stimulus: the time load did not stop the job with the deadline");
    endtask

    // A time load meant for a running pair moves the time forward and lands
    // after the start and before the end of the longer decode.
    function void check_time_load(longint load_cycle, longint start, longint finish);
      longint unsigned old_time = timer.time_at(load_cycle);
      longint unsigned new_time = timer.time_at(load_cycle + 1);
      tb_note($sformatf("time load in cycle %0d: time %0d to %0d, decode from cycle %0d to %0d",
                        load_cycle, old_time, new_time, start, finish));
      tb_check(timer.loaded_between(load_cycle, load_cycle + 1) && new_time > old_time,
               $sformatf("stimulus: time load in cycle %0d moves the time from %0d to %0d",
                         load_cycle, old_time, new_time));
      tb_check(load_cycle > start && load_cycle < finish,
               $sformatf("stimulus: time load in cycle %0d outside the decode, cycles %0d to %0d",
                         load_cycle, start, finish));
    endfunction

    // -------------------------------------------------------------------------
    // Skipped jobs of a pair
    // -------------------------------------------------------------------------
    task t_pair_skip(bit first);
      tb_job jobs[$];
      pair_setup();
      pair_submit(leader_job());
      for (int k = 0; k < 2; k++) begin
        tb_job a = half_job(1, 8);
        tb_job b = partner(a);
        if (first) a.deadline = 100;
        else b.deadline = 100;
        pair_submit(a);
        pair_submit(b);
        expect_pair(a, b);
        jobs.push_back(first ? a : b);
      end
      for (int k = 0; k < 2; k++) begin
        tb_job a = half_job(2, 4);
        tb_job b = partner(a);
        pair_submit(a);
        pair_submit(b);
        expect_pair(a, b);
      end
      pair_submit(full_job(1, 4));
      pair_submit(half_job(2, 8));
      wait_records(300000);
      foreach (jobs[k])
        tb_check((jobs[k].final_status & 15) == ST_DEADLINE,
                 $sformatf("%s with a deadline past at start not skipped", jobs[k].describe()));
    endtask

    // -------------------------------------------------------------------------
    // First job of a pair handed on before the second finishes
    // -------------------------------------------------------------------------
    function void check_early_first(tb_job a, tb_job b, tb_job alone);
      longint paired_delay = a.tlast_cycle - a.finish_cycle;
      longint alone_delay = alone.tlast_cycle - alone.finish_cycle;
      longint response = record_response(a);
      tb_note($sformatf("%s finish %0d, TLAST %0d cycles later, record response %0d; partner finish %0d; alone TLAST %0d cycles after finish",
                        a.describe(), a.finish_cycle, paired_delay, response, b.finish_cycle,
                        alone_delay));
      tb_check(a.tlast_cycle >= 0 && alone.tlast_cycle >= 0 && paired_delay <= alone_delay,
               $sformatf("%s TLAST %0d cycles after its finish, an unpaired job's %0d",
                         a.describe(), paired_delay, alone_delay));
      tb_check(a.tlast_cycle >= 0 && a.tlast_cycle < b.finish_cycle,
               $sformatf("%s TLAST in cycle %0d, partner finish in cycle %0d", a.describe(),
                         a.tlast_cycle, b.finish_cycle));
      tb_check(response >= 0 && response < b.finish_cycle,
               $sformatf("%s record response in cycle %0d, partner finish in cycle %0d",
                         a.describe(), response, b.finish_cycle));
    endfunction

    // Each early job is compared with an unpaired job stopped the same way,
    // by its cap or by the termination test.
    task t_pair_early_first();
      tb_job a, b, c, d, u, v;
      pair_setup();
      sink.ready_pct = 100;
      pair_submit(leader_job());
      a = half_job(1, HALF_LANES);
      a.crc_type = 0;
      a.max_iter = 2;
      b = partner(a);
      b.max_iter = 32;
      c = partner(a);
      c.crc_type = 0;
      c.et_enable = 1;
      c.min_iter = 2;
      c.max_iter = 32;
      clean_codeword(c);
      d = partner(a);
      d.max_iter = 32;
      u = partner(a);
      u.crc_type = 0;
      u.max_iter = 2;
      u.name = "alone, capped";
      v = partner(a);
      v.crc_type = 0;
      v.et_enable = 1;
      v.min_iter = 2;
      v.max_iter = 32;
      clean_codeword(v);
      v.name = "alone, terminated";
      pair_submit(a);
      pair_submit(b);
      pair_submit(c);
      pair_submit(d);
      pair_submit(u);
      pair_submit(full_job(2, 4));
      pair_submit(v);
      pair_submit(full_job(1, 3));
      expect_pair(a, b);
      expect_pair(c, d);
      expect_alone(u);
      expect_alone(v);
      wait_records(300000);
      tb_check(sk_model_job_iters(c.handle) == 2 && c.final_status[4+FL_EARLY_TERM] &&
               sk_model_job_iters(v.handle) == 2 && v.final_status[4+FL_EARLY_TERM],
               "stimulus: a clean codeword did not stop at iteration 2");
      check_early_first(a, b, u);
      check_early_first(c, d, v);
    endtask

    // -------------------------------------------------------------------------
    // Sides: upper half alone, full jobs behind half jobs, random mixes
    // -------------------------------------------------------------------------
    task t_pair_upper_alone();
      tb_job x, y;
      pair_setup();
      pair_submit(leader_job());
      x = half_job(1, 8);
      y = half_job(1, 4);
      y.name = "upper alone";
      pair_submit(x);
      pair_submit(y);
      pair_submit(full_job(1, 4));
      expect_alone(x);
      expect_alone(y);
      wait_records(300000);
    endtask

    task t_pair_full_behind();
      tb_job a, b, x, y, f, g;
      pair_setup();
      pair_submit(leader_job());
      a = half_job(2, 8);
      b = partner(a);
      f = full_job(1, 5);
      pair_submit(a);
      pair_submit(b);
      pair_submit(f);
      x = half_job(1, 8);
      y = half_job(1, 4);
      g = full_job(2, 5);
      pair_submit(x);
      pair_submit(y);
      pair_submit(g);
      pair_submit(half_job(2, HALF_LANES));
      expect_pair(a, b);
      expect_alone(x);
      expect_alone(y);
      expect_alone(f);
      expect_alone(g);
      wait_records(300000);
    endtask

    // Random full and half jobs, with planted pairs among them. A planted pair
    // A, B stands right behind a leader of 12 iterations. B enters the load
    // stage at the latest when the leader starts, and A cannot start before
    // the leader ends, so B is loaded in time and the pair is required. Any
    // other pair depends on when the packets arrive, so only the scoreboard's
    // own rules apply to it.
    task t_pair_mixed_random();
      int count = 18;
      int candidates = 0;
      int formed = 0;
      tb_job previous;
      tb_job planted[$];
      void'($value$plusargs("jobs=%d", count));
      host.dring_size = 32;
      host.init();
      load_table(0, "random");
      load_table(1, "uniform", rng.range(0, 3), 1, 1);
      for (int k = 0; k < count; k++) begin
        tb_job j;
        int zc;
        sink.ready_pct = rng.range(20, 100);
        source.gap_pct = rng.range(0, 30);

        // planted pair, at least one a run
        if (k == count / 3 || rng.chance(15)) begin
          tb_job a, b;
          zc = pick_half_zc();
          a = half_job(rng.range(1, 2), zc, rng.range(0, 1));
          b = partner(a);
          mixed_iterations(a);
          mixed_iterations(b);
          pair_submit(leader_job(12));
          pair_submit(a);
          pair_submit(b);
          expect_pair(a, b);
          planted.push_back(a);
          planted.push_back(b);
          previous = b;
          continue;
        end

        if (rng.chance(25)) begin
          j = full_job(rng.range(1, 2), rng.range(1, 6));
          j.et_enable = rng.chance(50);
          j.ofs_bank = rng.range(0, 1);
        end else if (previous != null && previous.half() && rng.chance(60)) begin
          j = partner(previous);
          mixed_iterations(j);
        end else begin
          zc = pick_half_zc();
          j = random_job(zc);
        end
        pair_submit(j);
        if (previous != null && previous.half() && j.half() && previous.bg == j.bg &&
            previous.zc == j.zc && previous.ofs_bank == j.ofs_bank &&
            sk_model_job_rows(previous.handle) == sk_model_job_rows(j.handle))
          candidates++;
        previous = j;
      end
      wait_records(300000);
      formed = sb.paired_count();
      tb_note($sformatf("PAIR_MIXED %0d jobs, %0d planted pairs, %0d other adjacent matching half jobs, %0d paired records",
                        count, planted.size() / 2, candidates, formed));
      for (int k = 0; k + 1 < planted.size(); k += 2)
        tb_note($sformatf("planted pair %s and %s: second packet accepted in cycle %0d, its final header response in cycle %0d, decode start in cycle %0d",
                          planted[k].describe(), planted[k+1].describe(),
                          planted[k+1].accept_cycle, header_response(planted[k+1]),
                          planted[k].decode_cycle));
    endtask

    // On the product build three in four half jobs take a Zc above 32, which
    // no layout run reaches. The layout build draws as before.
    function int pick_half_zc();
      int zc;
      if (ZC_MAX > 32 && rng.chance(75)) begin
        do zc = pick_zc(); while (zc <= 32 || zc > HALF_LANES);
      end else begin
        do zc = pick_zc(); while (zc > HALF_LANES);
      end
      return zc;
    endfunction

    // iterations of a half job in the mix, one in five skipped at its start
    function void mixed_iterations(tb_job j);
      j.max_iter = rng.range(1, 6);
      j.min_iter = rng.range(1, j.max_iter);
      j.et_enable = rng.chance(50);
      if (rng.chance(20)) j.deadline = 100;
    endfunction

    // A half job decodes alone in the upper half while two matching half jobs
    // load back to back, the second entering while the first still loads.
    task t_pair_load_overlap();
      tb_job x, y, a, b;
      int waited = 0;
      pair_setup();
      sink.ready_pct = 100;
      pair_submit(leader_job());
      x = half_job(1, 8);
      x.max_iter = 4;
      y = half_job(1, 4);
      y.max_iter = 12;
      y.name = "upper alone";
      pair_submit(x);
      pair_submit(y);
      while (!x.recorded && waited < 100000) begin
        @(posedge sys.clk);
        waited++;
      end
      tb_check(x.recorded, "first half job never recorded");
      a = half_job(2, HALF_LANES);
      b = partner(a);
      source.gap_pct = 0;
      pair_submit(a, 0);
      pair_submit(b, 0);
      source.send(a);
      source.send(b);
      expect_alone(x);
      expect_alone(y);
      expect_pair(a, b);
      wait_records(300000);
      tb_check(a.decode_cycle > y.decode_cycle,
               $sformatf("pair start in cycle %0d, not after the upper job's start in cycle %0d",
                         a.decode_cycle, y.decode_cycle));
    endtask

    // -------------------------------------------------------------------------
    // Offset bank swap, retransmission, backpressure and reset with pairs
    // -------------------------------------------------------------------------
    task t_pair_bank_swap();
      byte old_image[], new_image[];
      longint unsigned new_addr = OFS_IMAGE_ADDR + 64'h2000;
      int unsigned new_crc;
      tb_job lead, a, b, c, d;
      tb_axi_event_t reads[$];
      longint start, request, first_read = -1;
      host.dring_size = 32;
      host.init();
      table_image("zero", 0, old_image);
      table_image("uniform", 2, new_image);
      host.load_offsets(0, old_image, OFS_IMAGE_ADDR);
      stage_image(new_image);
      new_crc = sk_model_ofs_crc(OFS_FORMAT_0);

      lead = leader_job();
      lead.prepare();
      a = half_job(1, 8);
      a.max_iter = 3;
      b = partner(a);
      b.max_iter = 8;
      prepare_both(a, old_image, new_image);
      prepare_both(b, old_image, new_image);
      pair_submit(lead);
      pair_submit(a);
      pair_submit(b);
      expect_pair(a, b);

      wait_decoding(a, start);
      cycles(100);
      host.write(REG_OFS_ADDR_LO, new_addr[31:0]);
      host.write(REG_OFS_ADDR_HI, 32'(new_addr[39:32]));
      host.write(REG_OFS_CRC, new_crc);
      for (int i = 0; i < new_image.size(); i++) dram.write_byte(new_addr + i, new_image[i]);
      host.write(REG_OFS_CTRL, 32'(1 << OFS_CTRL_START));
      request = host.access_cycle;
      a.alt_load_cycle = request;
      b.alt_load_cycle = request;
      sb.ofs_load_cycle.push_back(request);
      sb.ofs_load_bank.push_back(0);
      host.wait_offsets();
      host.check_bank(0, 1);

      c = half_job(1, 8);
      d = partner(c);
      pair_submit(leader_job());
      pair_submit(c);
      pair_submit(d);
      expect_pair(c, d);
      wait_records(300000);

      log_at(LOG_AR, new_addr, new_addr + OFS_IMAGE0_BYTES - 1, reads);
      foreach (reads[i]) if (reads[i].cycle > request && first_read < 0) first_read = reads[i].cycle;
      tb_note($sformatf("load requested in cycle %0d, first image read in cycle %0d, pair finishes %0d and %0d",
                        request, first_read, a.finish_cycle, b.finish_cycle));
      tb_check(!a.alt_taken && !b.alt_taken,
               $sformatf("pair decoded with the table loaded after its start (%0b, %0b)",
                         a.alt_taken, b.alt_taken));
      tb_check(first_read >= a.finish_cycle && first_read >= b.finish_cycle,
               $sformatf("image read in cycle %0d, before the later finish of the pair (%0d, %0d)",
                         first_read, a.finish_cycle, b.finish_cycle));
    endtask

    task t_pair_retx_outstanding();
      tb_job a, b, r, s;
      pair_setup();
      dram.lat_min = 150;
      dram.lat_max = 200;
      pair_submit(leader_job());
      a = half_job(1, 8);
      b = partner(a);
      r = partner(a);
      r.sb_addr = a.sb_addr;
      r.new_data = 0;
      r.rv = 2;
      r.name = "retx";
      s = partner(r);
      s.new_data = 1;
      s.rv = 2;
      pair_submit(a);
      pair_submit(b);
      pair_submit(r);
      pair_submit(s);
      expect_pair(a, b);
      wait_records(300000);
    endtask

    task t_pair_hd_backpressure();
      tb_job jobs[$];
      longint release_cycle;
      int late = 0;
      pair_setup();
      source.gap_pct = 5;
      sink.hold_until = sys.cycle + 25000;
      release_cycle = sink.hold_until;
      pair_submit(leader_job());
      for (int k = 0; k < 3; k++) begin
        tb_job a = half_job(k == 1 ? 2 : 1, 8);
        tb_job b = partner(a);
        pair_submit(a);
        pair_submit(b);
        expect_pair(a, b);
        jobs.push_back(a);
      end
      while (sys.cycle < release_cycle + 3000) @(posedge sys.clk);
      sink.ready_pct = 30;
      wait_records(300000);
      foreach (jobs[k]) if (jobs[k].decode_cycle > release_cycle) late++;
      tb_check(late > 0, "no pair start waited for the output backpressure to end");
    endtask

    task t_pair_reset_mid();
      tb_job a, b, c, d;
      longint start;
      logic [31:0] value;
      pair_setup();
      pair_submit(leader_job());
      a = half_job(1, 8);
      a.max_iter = 2;
      b = partner(a);
      b.max_iter = 20;
      pair_submit(a);
      pair_submit(b);
      wait_decoding(a, start);
      while (sys.cycle < start + decode_time(a, 2) + 2000) @(posedge sys.clk);
      apply_reset();
      apb_first_cycle_check();
      host.read(REG_CTRL, value);
      tb_check(value == 0, $sformatf("CTRL %h after reset", value));
      pair_setup();
      pair_submit(leader_job());
      c = half_job(1, 8);
      d = partner(c);
      pair_submit(c);
      pair_submit(d);
      expect_pair(c, d);
      wait_records(300000);
    endtask

    // -------------------------------------------------------------------------
    // Pair throughput at Zc = H
    // -------------------------------------------------------------------------
    // With marked set, the jobs are the codeblocks of one all-zero TB. With
    // shape given, the jobs keep 4-bit buffers as in t_throughput.
    task t_pair_throughput(bit marked, string shape = "", bit traced = 0);
      tb_transport zero;
      tb_job jobs[$];
      int count = ZC_MAX > 32 ? 7 : 9;
      longint gap_max = 0;
      int decode_time = 0;
      void'($value$plusargs("jobs=%d", count));
      host.dring_size = 32;
      host.init();
      load_table(0, "uniform", 1);
      source.gap_pct = 0;
      sink.ready_pct = 100;
      zero = zero_transport(1, HALF_LANES, count);
      for (int k = 0; k < count; k++) begin
        tb_job j = new(next_id++, 1, HALF_LANES);
        j.e = j.ncb;
        j.qm = k % 2 == 0 ? 2 : 8;
        j.min_iter = 1;
        j.max_iter = 8;
        j.et_enable = 0;
        j.name = $sformatf("Zc %0d", HALF_LANES);
        j.sb_addr = new_buffer();
        noisy_zero_codeword(j);
        if (marked) mark_job(j, zero, k, 0);
        if (shape != "") sb4_stream_job(j, jobs, 2, shape);
        if (traced) trace_on(j);
        jobs.push_back(j);
        pair_submit(j);
      end
      if (marked) sb.add_posting(jobs);
      for (int k = 1; k + 1 < count; k += 2) expect_pair(jobs[k], jobs[k+1]);
      wait_records(300000);
      if (shape != "") foreach (jobs[k]) if (!jobs[k].new_data) expect_combined(jobs[k]);
      if (traced) check_traces(jobs);

      for (int k = 3; k + 1 < count; k += 2) begin
        longint previous = jobs[k-2].finish_cycle > jobs[k-1].finish_cycle ?
                           jobs[k-2].finish_cycle : jobs[k-1].finish_cycle;
        longint current = jobs[k].finish_cycle > jobs[k+1].finish_cycle ?
                          jobs[k].finish_cycle : jobs[k+1].finish_cycle;
        longint gap = current - previous;
        decode_time = sk_model_job_cycles(jobs[k].handle);
        tb_note($sformatf("THROUGHPUT pair of jobs %0d and %0d: finish %0d cycles after the previous pair, T = %0d",
                          jobs[k].job_id, jobs[k+1].job_id, gap, decode_time));
        tb_check(jobs[k].finish_cycle >= 0 && jobs[k+1].finish_cycle >= 0 &&
                 previous >= 0 && gap <= decode_time + 64,
                 $sformatf("pair of jobs %0d and %0d finished %0d cycles after the previous pair, limit T + 64 = %0d",
                           jobs[k].job_id, jobs[k+1].job_id, gap, decode_time + 64));
        if (gap > gap_max) gap_max = gap;
      end
      tb_note($sformatf("THROUGHPUT largest pair completion spacing %0d cycles at Zc %0d, limit T + 64 = %0d",
                        gap_max, HALF_LANES, sk_model_decode_time(0, 46, 8) + 64));
    endtask

    // =========================================================================
    // Per-edge weights and the two image formats
    // =========================================================================
    // the same descriptor and LLRs on a bank of choice, with a buffer of its own
    function tb_job copy_job(tb_job original, int bank);
      tb_job j = new(next_id++, original.bg, original.zc);
      j.qm = original.qm;
      j.e = original.e;
      j.rv = original.rv;
      j.ncb = original.ncb;
      j.filler = original.filler;
      j.crc_type = original.crc_type;
      j.llr_scale = original.llr_scale;
      j.et_enable = original.et_enable;
      j.min_iter = original.min_iter;
      j.max_iter = original.max_iter;
      j.deadline = original.deadline;
      j.ofs_bank = bank;
      j.llr = original.llr;
      j.name = {original.name, " copy"};
      j.sb_addr = new_buffer();
      return j;
    endfunction

    // vectors of both graphs, then random new-data jobs, all on one bank
    function void compare_jobs(int bank, int count, ref tb_job jobs[$]);
      int vectors[4] = '{V_SMOKE_BG2, V_SMOKE_BG1, V_BG2_ZC32, V_BG1_ZC32};
      jobs.delete();
      foreach (vectors[i]) begin
        tb_job j = from_vector(vectors[i]);
        j.et_enable = i % 2;
        j.ofs_bank = bank;
        jobs.push_back(j);
      end
      for (int i = 0; i < count; i++) begin
        tb_job j = random_job();
        j.max_iter = rng.range(4, 12);
        j.min_iter = rng.range(1, j.max_iter);
        j.ofs_bank = bank;
        if (rng.chance(50)) noisy_zero_codeword(j);
        jobs.push_back(j);
      end
    endfunction

    // a random job of the given graph
    function tb_job graph_job(int bg);
      tb_job j;
      do j = random_job(); while (j.bg != bg);
      return j;
    endfunction

    // both model banks hold the same offsets and weight codes
    function void check_tables_equal(int first, int second);
      int differ = 0;
      for (int bgi = 0; bgi < 2; bgi++)
        for (int k = 1; k <= OFS_ITERS; k++)
          for (int e = 0; e < (bgi == 0 ? EDGES_BG1 : EDGES_BG2); e++)
            if (sk_model_ofs_get(first, bgi, k, e) != sk_model_ofs_get(second, bgi, k, e))
              differ++;
      tb_check(differ == 0, $sformatf("model banks %0d and %0d differ in %0d entries", first,
                                      second, differ));
    endfunction

    // The block must give two runs of the same jobs the same status,
    // iterations, cap, rows, decode time and output bits. The pair bit,
    // IDs and times may differ.
    function void compare_runs(tb_job first[$], tb_job second[$]);
      int same = 0;
      foreach (first[i]) begin
        tb_job        a = first[i];
        tb_job        b = second[i];
        logic [255:0] ra = a.record_raw;
        logic [255:0] rb = b.record_raw;
        string        names = $sformatf("%s on bank %0d and %s on bank %0d", a.describe(),
                                        a.ofs_bank, b.describe(), b.ofs_bank);
        if (!a.recorded || !b.recorded) begin
          tb_error($sformatf("%s: records %0b and %0b", names, a.recorded, b.recorded));
          continue;
        end
        tb_check(sk_model_job_status(a.handle) == sk_model_job_status(b.handle) &&
                 sk_model_job_iters(a.handle) == sk_model_job_iters(b.handle),
                 $sformatf("%s: the model gives status %h and %h, iterations %0d and %0d", names,
                           sk_model_job_status(a.handle), sk_model_job_status(b.handle),
                           sk_model_job_iters(a.handle), sk_model_job_iters(b.handle)));
        if (!same_writes(a, b)) continue;
        tb_check(ra[31:16] == rb[31:16] && ra[53:32] == rb[53:32] && ra[56] == rb[56],
                 $sformatf("%s: records %h and %h", names, ra[127:0], rb[127:0]));
        tb_check(ra[255:192] - ra[191:128] == rb[255:192] - rb[191:128],
                 $sformatf("%s: decode times %0d and %0d", names, ra[255:192] - ra[191:128],
                           rb[255:192] - rb[191:128]));
        if ((a.out_packet == null) != (b.out_packet == null)) begin
          tb_error($sformatf("%s: output packet on one run only", names));
          continue;
        end
        if (a.out_packet != null) begin
          tb_check(a.out_packet.data.size() == b.out_packet.data.size() &&
                   a.out_packet.status == b.out_packet.status,
                   $sformatf("%s: packets of %0d and %0d beats, status %h and %h", names,
                             a.out_packet.data.size(), b.out_packet.data.size(),
                             a.out_packet.status, b.out_packet.status));
          foreach (a.out_packet.data[n]) begin
            if (n >= b.out_packet.data.size()) break;
            if (a.out_packet.data[n] !== b.out_packet.data[n]) begin
              tb_error($sformatf("%s: output beat %0d is %h and %h", names, n,
                                 a.out_packet.data[n], b.out_packet.data[n]));
              break;
            end
          end
        end
        same++;
      end
      tb_note($sformatf("SAME_RESULTS %0d of %0d job pairs compared", same, first.size()));
    endfunction

    // The model runs of both jobs write the same values, and the block wrote
    // them in the same cycles after the decode start.
    function bit same_writes(tb_job a, tb_job b);
      int writes = sk_model_job_writes(a.handle);
      if (writes != sk_model_job_writes(b.handle)) begin
        tb_error($sformatf("%s and %s: the model writes the APP %0d and %0d times", a.describe(),
                           b.describe(), writes, sk_model_job_writes(b.handle)));
        return 0;
      end
      for (int n = 0; n < writes; n++)
        for (int lane = 0; lane < a.zc; lane++)
          if (sk_model_job_write_lane(a.handle, n, lane) != sk_model_job_write_lane(b.handle, n, lane)) begin
            tb_error($sformatf("%s and %s: the model's APP write %0d differs in lane %0d",
                               a.describe(), b.describe(), n, lane));
            return 0;
          end
      if (a.write_cycle.size() == writes && b.write_cycle.size() == writes)
        for (int n = 1; n < writes; n++)
          if (a.write_cycle[n] - a.write_cycle[0] != b.write_cycle[n] - b.write_cycle[0]) begin
            tb_error($sformatf("%s and %s: APP write %0d in cycle %0d and %0d after the first",
                               a.describe(), b.describe(), n, a.write_cycle[n] - a.write_cycle[0],
                               b.write_cycle[n] - b.write_cycle[0]));
            return 0;
          end
      check_count++;
      return 1;
    endfunction

    // every job, then a copy of each on the other bank
    task same_results(tb_job first[$], int other_bank);
      tb_job second[$];
      foreach (first[i]) submit_and_send(first[i]);
      foreach (first[i]) second.push_back(copy_job(first[i], other_bank));
      foreach (second[i]) submit_and_send(second[i]);
      wait_records(400000);
      compare_runs(first, second);
    endtask

    // format-0 image of offsets 0 to top
    function void offset_image(int top, ref byte image[]);
      image = new[OFS_IMAGE0_BYTES];
      for (int i = 0; i < OFS_IMAGE0_BYTES; i++) begin
        if (i >= (OFS_ENTRIES + 1) / 2) image[i] = 0;
        else image[i] = byte'((rng.range(0, top) << 4) | rng.range(0, top));
      end
    endfunction

    // STATUS format bits of both banks, with both banks valid
    task check_formats(logic [1:0] formats);
      logic [31:0] value;
      host.read(REG_STATUS, value);
      tb_check(value[STAT_BANK1_VALID:STAT_BANK0_VALID] == 2'b11 &&
               value[STAT_BANK1_FORMAT:STAT_BANK0_FORMAT] == formats,
               $sformatf("STATUS %h, expected both banks valid with formats %b", value, formats));
    endtask

    // Offset image reads of the load started after cycle after: one pass
    // over the image in address order, bursts ending on 512-byte boundaries
    function void check_load_reads(longint unsigned addr, longint after, int format);
      longint unsigned next = addr;
      int              bursts = 0;
      foreach (dram.log[i]) begin
        tb_axi_event_t ev = dram.log[i];
        if (ev.kind != LOG_AR || ev.id != AXI_ID_OFS || ev.cycle <= after) continue;
        bursts++;
        tb_check(ev.addr == next, $sformatf("offset image read at %h, expected %h", ev.addr, next));
        tb_check((ev.addr % 512) + 32 * (ev.len + 1) <= 512,
                 $sformatf("offset image burst at %h of %0d beats crosses 512 bytes", ev.addr,
                           ev.len + 1));
        next = ev.addr + 32 * (ev.len + 1);
      end
      tb_note($sformatf("format %0d load at %h read %0d beats in %0d bursts", format, addr,
                        (next - addr) / 32, bursts));
      tb_check(next - addr == ofs_image_bytes(format),
               $sformatf("format %0d load at %h read %0d beats, expected %0d", format, addr,
                         (next - addr) / 32, ofs_image_bytes(format) / 32));
    endfunction

    // job on a bank, with its expected status code checked after the record
    function void expect_code(tb_job j, int code);
      tb_check(j.recorded && (j.final_status & 15) == code,
               $sformatf("%s on bank %0d: recorded %0b, status %h, expected code %0d",
                         j.describe(), j.ofs_bank, j.recorded, j.final_status, code));
    endfunction

    function tb_job bank_job(int index, int bank);
      tb_job j = from_vector(index);
      j.ofs_bank = bank;
      return j;
    endfunction

    // -------------------------------------------------------------------------
    // Weighted tables that must equal format-0 results
    // -------------------------------------------------------------------------
    // Offsets 0 to 3, then every offset, in both formats with code 0. Each
    // round runs first on one format, then on the other.
    task t_wgt_same_results();
      byte   nibbles[];
      byte   image[];
      tb_job jobs[$];
      host.init();
      offset_image(3, nibbles);
      weighted_from(nibbles, 0, image);
      host.load_offsets(0, nibbles, OFS_IMAGE_ADDR);
      host.load_offsets(1, image, weighted_addr(0), 0, 1, OFS_FORMAT_1);
      check_tables_equal(0, 1);
      compare_jobs(0, 4, jobs);
      same_results(jobs, 1);

      table_image("random", 0, nibbles);
      weighted_from(nibbles, 0, image);
      host.load_offsets(0, nibbles, OFS_IMAGE_ADDR + 64'h2000);
      host.load_offsets(1, image, weighted_addr(1), 0, 1, OFS_FORMAT_1);
      check_tables_equal(0, 1);
      compare_jobs(1, 3, jobs);
      same_results(jobs, 0);
    endtask

    // an all-zero image of either format is plain min-sum
    task t_ofs_zero_fmt1();
      tb_job jobs[$];
      byte   zero[];
      zero = new[OFS_IMAGE1_BYTES];
      foreach (zero[i]) zero[i] = 0;
      stage_image(zero);
      tb_check(sk_model_ofs_crc(OFS_FORMAT_0) == 32'h3E0F2DC7 &&
               crc32_image(zero, OFS_IMAGE0_BYTES) == 32'h3E0F2DC7,
               $sformatf("CRC of the all-zero format-0 image %h, model %h",
                         crc32_image(zero, OFS_IMAGE0_BYTES), sk_model_ofs_crc(OFS_FORMAT_0)));
      tb_check(sk_model_ofs_crc(OFS_FORMAT_1) == 32'h7D327B1C &&
               crc32_image(zero, OFS_IMAGE1_BYTES, 1, 8'h01) == 32'h7D327B1C,
               $sformatf("CRC of the all-zero format-1 image %h, model %h",
                         crc32_image(zero, OFS_IMAGE1_BYTES, 1, 8'h01),
                         sk_model_ofs_crc(OFS_FORMAT_1)));
      host.init();
      load_table(0, "zero");
      load_weighted(1, "zero");
      check_tables_equal(0, 1);
      compare_jobs(1, 5, jobs);
      same_results(jobs, 0);
    endtask

    // -------------------------------------------------------------------------
    // Weighted tables against the model
    // -------------------------------------------------------------------------
    // A first job that the model decodes differently on the weighted table
    // and on the zero table, so the weights are known to act.
    task premise_job(int index, int bank, ref byte image[]);
      byte   zero[];
      tb_job j = bank_job(index, bank);
      table_image("zero", 0, zero);
      prepare_both(j, zero, image, OFS_FORMAT_0, OFS_FORMAT_1);
      j.swap_tables();
      tb_check(j.table_format == OFS_FORMAT_1, $sformatf("%s prepared on format %0d",
                                                        j.describe(), j.table_format));
      submit_and_send(j);
    endtask

    // weights 0.75 and 0.625 with zero offsets
    task t_wgt_normalized();
      byte images[2][];
      host.init();
      weighted_image("normalized", 14, 0, images[0]);
      weighted_image("normalized", 13, 0, images[1]);
      host.load_offsets(1, images[1], weighted_addr(1), 0, 1, OFS_FORMAT_1);
      host.load_offsets(0, images[0], weighted_addr(0), 0, 1, OFS_FORMAT_1);
      premise_job(V_BG2_ZC32, 0, images[0]);
      for (int i = 0; i < 8; i++) begin
        tb_job j = i < 3 ? from_vector(i % 2 == 0 ? V_SMOKE_BG1 : V_BG1_ZC32) :
                           graph_job(1 + i % 2);
        j.ofs_bank = i % 2;
        j.max_iter = rng.range(4, 10);
        j.min_iter = rng.range(1, j.max_iter);
        j.et_enable = rng.chance(50);
        if (i >= 3 && rng.chance(60)) noisy_zero_codeword(j);
        sink.ready_pct = rng.range(30, 100);
        submit_and_send(j);
      end
      wait_records(400000);
    endtask

    // Uniform weight and offset: 9/8 with 1 and 7/8 with 2, then 15/8 with
    // 0, whose weighted minima pass 31 and never give 31 exactly, and weight
    // 0, which leaves every C2V 0
    task t_wgt_uniform();
      byte images[4][];
      int  codes[4] = '{1, 15, 7, 8};
      int  offsets[4] = '{1, 2, 0, 0};
      foreach (codes[t]) weighted_image("uniform", codes[t], offsets[t], images[t]);
      host.init();
      host.load_offsets(1, images[1], weighted_addr(1), 0, 1, OFS_FORMAT_1);
      host.load_offsets(0, images[0], weighted_addr(0), 0, 1, OFS_FORMAT_1);
      premise_job(V_SMOKE_BG1, 0, images[0]);
      for (int round = 0; round < 2; round++) begin
        if (round == 1) begin
          host.load_offsets(0, images[2], weighted_addr(2), 0, 1, OFS_FORMAT_1);
          host.load_offsets(1, images[3], weighted_addr(3), 0, 1, OFS_FORMAT_1);
          premise_job(V_BG2_ZC32, 0, images[2]);
        end
        for (int i = 0; i < 5; i++) begin
          tb_job j = i == 0 ? from_vector(V_BG2_RV3) : graph_job(1 + i % 2);
          j.ofs_bank = (i + round) % 2;
          j.max_iter = rng.range(3, 8);
          j.min_iter = 1;
          j.et_enable = i % 2;
          if (i > 0 && rng.chance(50)) noisy_zero_codeword(j);
          submit_and_send(j);
        end
        wait_records(400000);
      end
      tb_check(sb.clamps_proven > 0, "no weighted magnitude seen clamped at 31");
    endtask

    // Random per-edge weights and offsets on both graphs, some jobs running
    // past iteration 20, where the table's iteration 20 is reused
    task t_wgt_random();
      byte   image[];
      tb_job jobs[$];
      int    long_runs = 0;
      host.init();
      weighted_image("random", 0, 0, image);
      host.load_offsets(0, image, weighted_addr(0), 0, 1, OFS_FORMAT_1);
      premise_job(V_BG1_ZC32, 0, image);
      load_weighted(1, "mild", 0, 0, 1, 1);
      for (int i = 0; i < 14; i++) begin
        tb_job j;
        if (i == 10) begin
          wait_records(400000);
          load_weighted(0, "random", 0, 0, 1, 2);
        end
        j = graph_job(1 + i % 2);
        j.ofs_bank = (i / 2) % 2;
        if (i % 3 == 0) begin
          j.max_iter = rng.range(24, 32);
          j.min_iter = rng.range(1, 4);
          j.et_enable = 0;
        end else begin
          j.max_iter = rng.range(2, 12);
          j.min_iter = rng.range(1, j.max_iter);
          j.et_enable = rng.chance(60);
        end
        if (rng.chance(50)) noisy_zero_codeword(j);
        sink.ready_pct = rng.range(30, 100);
        jobs.push_back(j);
        submit_and_send(j);
      end
      wait_records(600000);
      foreach (jobs[i])
        if (jobs[i].recorded && sk_model_job_iters(jobs[i].handle) > OFS_ITERS) long_runs++;
      tb_note($sformatf("WGT_RANDOM %0d of %0d jobs ran past iteration %0d", long_runs,
                        jobs.size(), OFS_ITERS));
      tb_check(long_runs >= 2, $sformatf("%0d jobs ran past iteration %0d", long_runs,
                                         OFS_ITERS));
      tb_check(codes_in(image, 8) > 0 && codes_in(image, 7) > 0,
               $sformatf("image holds %0d entries of code 8 and %0d of code 7", codes_in(image, 8),
                         codes_in(image, 7)));
      tb_note($sformatf("WGT_RANDOM %0d decodes with a magnitude clamped at 31", sb.clamps_proven));
      tb_check(sb.clamps_proven > 0, "no weighted magnitude seen clamped at 31");
    endtask

    function int codes_in(ref byte image[], input int code);
      int n = 0;
      for (int i = 0; i < OFS_ENTRIES && i < image.size(); i++) if (((image[i] >> 4) & 15) == code) n++;
      return n;
    endfunction

    // -------------------------------------------------------------------------
    // Banks of different formats
    // -------------------------------------------------------------------------
    // A load watched over STATUS: the target bank reads invalid while the
    // load runs, and the other bank keeps its bits.
    task load_watched(int bank, byte image[], longint unsigned addr, int format);
      logic [31:0] prior;
      logic [31:0] value;
      logic [31:0] ctrl;
      int          other = 1 - bank;
      int          polls = 0;
      host.read(REG_STATUS, prior);
      host.load_offsets(bank, image, addr, 0, 0, format);
      host.read(REG_OFS_CTRL, ctrl);
      tb_check(ctrl == ((format << OFS_CTRL_FORMAT) | (bank << OFS_CTRL_BANK)),
               $sformatf("OFS_CTRL reads %h after a start of bank %0d format %0d", ctrl, bank,
                         format));
      do begin
        host.read(REG_STATUS, value);
        if (polls == 0)
          tb_check(value[STAT_OFS_BUSY] && !value[STAT_BANK0_VALID + bank] &&
                   !value[STAT_BANK0_FORMAT + bank],
                   $sformatf("STATUS %h just after a load start on bank %0d", value, bank));
        tb_check(value[STAT_BANK0_VALID + other] == prior[STAT_BANK0_VALID + other] &&
                 value[STAT_BANK0_FORMAT + other] == prior[STAT_BANK0_FORMAT + other],
                 $sformatf("STATUS %h during a load of bank %0d, %h before it", value, bank,
                           prior));
        polls++;
      end while (value[STAT_OFS_BUSY] && polls < 2000);
      host.commit_offsets();
    endtask

    // bank 0 format 0 and bank 1 format 1, then the other way round
    task t_ofs_two_formats();
      byte   images[4][];
      tb_job jobs[$];
      int    decoded[2];
      host.init();
      table_image("random", 0, images[0]);
      weighted_image("mild", 0, 0, images[1]);
      weighted_image("random", 0, 0, images[2]);
      table_image("uniform", 1, images[3]);
      load_watched(0, images[0], OFS_IMAGE_ADDR, OFS_FORMAT_0);
      load_watched(1, images[1], weighted_addr(0), OFS_FORMAT_1);
      check_formats(2'b10);
      for (int round = 0; round < 2; round++) begin
        if (round == 1) begin
          load_watched(0, images[2], weighted_addr(1), OFS_FORMAT_1);
          load_watched(1, images[3], OFS_IMAGE_ADDR + 64'h2000, OFS_FORMAT_0);
          check_formats(2'b01);
        end
        for (int i = 0; i < 8; i++) begin
          tb_job j = i < 2 ? from_vector(i == 0 ? V_SMOKE_BG2 : V_BG1_ZC32) : graph_job(1 + i % 2);
          j.ofs_bank = i % 2;
          j.max_iter = rng.range(3, 8);
          j.min_iter = 1;
          jobs.push_back(j);
          submit_and_send(j);
          if (i == 4) check_formats(round == 0 ? 2'b10 : 2'b01);
        end
        wait_records(400000);
        check_formats(round == 0 ? 2'b10 : 2'b01);
      end
      decoded = '{0, 0};
      foreach (jobs[i])
        if (jobs[i].recorded && (jobs[i].final_status & 15) == ST_DECODED)
          decoded[jobs[i].table_format]++;
      tb_note($sformatf("TWO_FORMATS %0d decodes on format-0 banks, %0d on format-1 banks",
                        decoded[0], decoded[1]));
      tb_check(decoded[0] >= 8 && decoded[1] >= 8,
               $sformatf("%0d and %0d decodes on format-0 and format-1 banks", decoded[0],
                         decoded[1]));
    endtask

    // A load of the other format into the bank of a running decode waits for
    // its end. The running job keeps the old table, the next ones get the new.
    task swap_round(ref byte old_image[], input int old_format, ref byte new_image[],
                    input int new_format, input longint unsigned new_addr);
      tb_job         a, b, c;
      tb_axi_event_t reads[$];
      longint        start, finish, request, first_read = -1;
      logic [31:0]   value;
      for (int i = 0; i < new_image.size(); i++) dram.write_byte(new_addr + i, new_image[i]);

      a = bank_job(V_BG1_ZC32, 0);
      a.et_enable = 0;
      a.min_iter = 8;
      a.max_iter = 8;
      prepare_both(a, old_image, new_image, old_format, new_format);
      submit_and_send(a);
      wait_decoding(a, start);
      finish = start + decode_time(a, a.max_iter);
      cycles(200);

      host.write(REG_OFS_ADDR_LO, new_addr[31:0]);
      host.write(REG_OFS_ADDR_HI, 32'(new_addr[39:32]));
      host.write(REG_OFS_CRC, sk_model_ofs_crc(new_format));
      host.write(REG_OFS_CTRL, (new_format << OFS_CTRL_FORMAT) | (0 << OFS_CTRL_BANK) | 1);
      request = host.access_cycle;
      a.alt_load_cycle = request;
      sb.ofs_load_cycle.push_back(request);
      sb.ofs_load_bank.push_back(0);

      // the bank stays valid with its old format until the decode ends
      host.read(REG_STATUS, value);
      if (host.access_cycle < finish - 2)
        tb_check(value[STAT_OFS_BUSY] && value[STAT_BANK0_VALID] &&
                 value[STAT_BANK0_FORMAT] == old_format,
                 $sformatf("STATUS %h in cycle %0d, while the decode on bank 0 with a format %0d table runs to cycle %0d",
                           value, host.access_cycle, old_format, finish));
      else tb_error("stimulus: the decode ended before STATUS was read");
      host.wait_offsets();
      host.bank_formats[0] = 2'(1 << new_format);
      host.check_bank(0, 1, new_format);
      if (host.last_bank_ok && new_format == OFS_FORMAT_1) cover_hit("wgt_fmt1_load_pass");

      b = bank_job(V_BG1_ZC32, 0);
      b.et_enable = 0;
      b.min_iter = 8;
      b.max_iter = 8;
      b.llr = a.llr;
      c = bank_job(V_SMOKE_BG2, 0);
      submit_and_send(b);
      submit_and_send(c);
      wait_records();

      log_at(LOG_AR, new_addr, new_addr + ofs_image_bytes(new_format) - 1, reads);
      foreach (reads[i]) if (reads[i].cycle > request && first_read < 0) first_read = reads[i].cycle;
      tb_note($sformatf("WGT_BANK_SWAP format %0d to %0d: decode %0d to %0d, load requested in cycle %0d, first image read in cycle %0d",
                        old_format, new_format, a.decode_cycle, a.finish_cycle, request, first_read));
      tb_check(!a.alt_taken && a.table_format == old_format,
               $sformatf("%s decoded with the table loaded after its start", a.describe()));
      tb_check(a.finish_cycle >= 0 && first_read >= a.finish_cycle,
               $sformatf("image read in cycle %0d, before the decode finish in cycle %0d",
                         first_read, a.finish_cycle));
      tb_check(b.table_format == new_format && c.table_format == new_format,
               $sformatf("jobs after the load not prepared on the format %0d table", new_format));
      expect_code(a, ST_DECODED);
      expect_code(b, ST_DECODED);
      expect_code(c, ST_DECODED);
      check_load_reads(new_addr, request, new_format);
    endtask

    // format 0 to format 1 and back, into the running decode's bank
    task t_wgt_bank_swap();
      byte images[3][];
      host.init();
      table_image("uniform", 1, images[0]);
      weighted_image("random", 0, 0, images[1]);
      table_image("random", 0, images[2]);
      host.load_offsets(0, images[0], OFS_IMAGE_ADDR);
      swap_round(images[0], OFS_FORMAT_0, images[1], OFS_FORMAT_1, weighted_addr(0));
      swap_round(images[1], OFS_FORMAT_1, images[2], OFS_FORMAT_0, OFS_IMAGE_ADDR + 64'h2000);
    endtask

    // -------------------------------------------------------------------------
    // Loads that fail
    // -------------------------------------------------------------------------
    // W3 in both directions: a format-1 image with its CRC loaded as format 0,
    // and a format-0 image with its CRC loaded as format 1
    task t_ofs_fmt_mismatch();
      byte             wide[];
      byte             narrow[];
      longint unsigned narrow_addr = weighted_addr(2);
      tb_job           jobs[$];
      host.init();
      load_table(0, "zero");
      weighted_image("random", 0, 0, wide);
      table_image("uniform", 2, narrow);

      // a valid format-1 bank first, so the format bit is seen to fall
      host.load_offsets(1, wide, weighted_addr(0), 0, 1, OFS_FORMAT_1);
      check_formats(2'b10);
      host.load_offsets(1, wide, weighted_addr(1), 0, 1, OFS_FORMAT_0, OFS_FORMAT_1);
      check_load_reads(weighted_addr(1), host.last_start, OFS_FORMAT_0);
      jobs.push_back(bank_job(V_SMOKE_BG2, 1));
      jobs.push_back(bank_job(V_SMOKE_BG1, 0));
      foreach (jobs[i]) submit_and_send(jobs[i]);
      wait_records();

      host.load_offsets(1, narrow, OFS_IMAGE_ADDR + 64'h2000, 0, 1, OFS_FORMAT_0);
      check_formats(2'b00);
      for (int i = 0; i < OFS_IMAGE1_BYTES; i++)
        dram.write_byte(narrow_addr + i, i < OFS_IMAGE0_BYTES ? narrow[i] : byte'(rng.range(0, 255)));
      host.load_offsets(1, narrow, narrow_addr, 0, 1, OFS_FORMAT_1, OFS_FORMAT_0);
      check_load_reads(narrow_addr, host.last_start, OFS_FORMAT_1);
      jobs.push_back(bank_job(V_BG2_ZC32, 1));
      jobs.push_back(bank_job(V_SMOKE_BG2, 0));
      submit_and_send(jobs[2]);
      submit_and_send(jobs[3]);
      wait_records();

      // the same images with the right format
      host.load_offsets(1, wide, weighted_addr(1), 0, 1, OFS_FORMAT_1);
      jobs.push_back(bank_job(V_SMOKE_BG1, 1));
      submit_and_send(jobs[4]);
      wait_records();
      expect_code(jobs[0], ST_BANK_INVALID);
      expect_code(jobs[1], ST_DECODED);
      expect_code(jobs[2], ST_BANK_INVALID);
      expect_code(jobs[3], ST_DECODED);
      expect_code(jobs[4], ST_DECODED);
    endtask

    // A wrong CRC, the CRC without the format byte and the format-0 CRC of
    // the first 5,152 bytes each fail a format-1 load
    task t_ofs_fmt1_crc_error();
      byte             image[];
      byte             narrow[];
      longint unsigned addr = weighted_addr(0);
      int unsigned     plain;
      int unsigned     first_part;
      tb_job           jobs[$];
      host.init();
      load_table(0, "zero");
      weighted_image("random", 0, 0, image);
      table_image("random", 0, narrow);

      // the model's CRCs against the testbench's own
      plain = crc32_image(image, OFS_IMAGE1_BYTES);
      first_part = crc32_image(image, OFS_IMAGE0_BYTES);
      stage_image(image);
      tb_check(sk_model_ofs_crc(OFS_FORMAT_1) == crc32_image(image, OFS_IMAGE1_BYTES, 1, 8'h01),
               $sformatf("model format-1 CRC %h, expected %h", sk_model_ofs_crc(OFS_FORMAT_1),
                         crc32_image(image, OFS_IMAGE1_BYTES, 1, 8'h01)));
      tb_check(sk_model_ofs_crc(OFS_FORMAT_0) == first_part,
               $sformatf("model format-0 CRC %h, expected %h", sk_model_ofs_crc(OFS_FORMAT_0),
                         first_part));
      stage_image(narrow);
      tb_check(sk_model_ofs_crc(OFS_FORMAT_0) == crc32_image(narrow, OFS_IMAGE0_BYTES),
               "model format-0 CRC of a format-0 image");

      host.int_causes = 0;
      host.load_offsets(1, image, addr, 1, 1, OFS_FORMAT_1);
      tb_check(host.int_causes[INT_OFS_DONE] || host.sys.irq, "no ofs_done after a CRC mismatch");
      jobs.push_back(bank_job(V_SMOKE_BG2, 1));
      submit_and_send(jobs[0]);
      host.load_offsets(0, image, weighted_addr(1), 0, 1, OFS_FORMAT_1, -1, longint'(plain));
      jobs.push_back(bank_job(V_SMOKE_BG1, 0));
      submit_and_send(jobs[1]);
      wait_records();
      host.load_offsets(1, image, addr, 0, 1, OFS_FORMAT_1, -1, longint'(first_part));
      jobs.push_back(bank_job(V_BG2_ZC32, 1));
      submit_and_send(jobs[2]);
      wait_records();

      host.load_offsets(1, image, addr, 0, 1, OFS_FORMAT_1);
      load_table(0, "zero");
      jobs.push_back(bank_job(V_SMOKE_BG1, 1));
      jobs.push_back(bank_job(V_SMOKE_BG2, 0));
      submit_and_send(jobs[3]);
      submit_and_send(jobs[4]);
      wait_records();
      expect_code(jobs[0], ST_BANK_INVALID);
      expect_code(jobs[1], ST_BANK_INVALID);
      expect_code(jobs[2], ST_BANK_INVALID);
      expect_code(jobs[3], ST_DECODED);
      expect_code(jobs[4], ST_DECODED);
    endtask

    // A read error on beat 250 of 321: the remaining bursts are read, the
    // bank stays invalid and ofs_done is set
    task t_ofs_fmt1_read_error();
      byte             image[];
      longint unsigned addr = weighted_addr(1);
      logic [31:0]     value;
      tb_job           jobs[$];
      host.init();
      load_table(0, "zero");
      load_weighted(1, "mild");
      check_formats(2'b10);
      cycles(3000);
      host.int_causes = 0;
      weighted_image("random", 0, 0, image);
      dram.error_at(addr + 32 * 250, addr + 32 * 250 + 31, 0, 1);
      host.load_offsets(1, image, addr, 0, 0, OFS_FORMAT_1);
      host.wait_offsets();
      sk_model_ofs_invalidate(1);
      host.check_bank(1, 0);
      check_load_reads(addr, host.last_start, OFS_FORMAT_1);
      host.read(REG_STATUS, value);
      tb_check(!value[STAT_FATAL], $sformatf("STATUS %h fatal after an offset read error", value));
      cycles(3000);
      tb_check(host.int_causes[INT_OFS_DONE], "no ofs_done interrupt after a failed load");
      jobs.push_back(bank_job(V_SMOKE_BG2, 1));
      jobs.push_back(bank_job(V_SMOKE_BG1, 0));
      foreach (jobs[i]) submit_and_send(jobs[i]);
      wait_records();

      host.load_offsets(1, image, addr, 0, 1, OFS_FORMAT_1);
      jobs.push_back(bank_job(V_BG2_ZC32, 1));
      submit_and_send(jobs[2]);
      wait_records();
      expect_code(jobs[0], ST_BANK_INVALID);
      expect_code(jobs[1], ST_DECODED);
      expect_code(jobs[2], ST_DECODED);
    endtask

    // -------------------------------------------------------------------------
    // Reset during a format-1 load
    // -------------------------------------------------------------------------
    // reset of the block with the memory model, rst_n low for length cycles,
    // and a STATUS read whose access phase waits in the last reset cycle and
    // completes in the first cycle after reset
    task reset_first_access(int length = 8);
      while (host.apb_busy) @(posedge sys.clk);
      host.apb_busy = 1;
      assert_reset();
      repeat (length - 1) @(negedge sys.clk);
      first_cycle_status_read();
      host.service_on = 1;
    endtask

    task t_ofs_fmt1_reset();
      byte             image[];
      longint unsigned addr = weighted_addr(1);
      longint          released;
      int              reads = 0;
      int              late_reads = 0;
      logic [31:0]     value;
      tb_job           a, b, c;
      host.init();
      load_table(0, "zero");
      load_weighted(1, "mild");
      check_formats(2'b10);
      a = bank_job(V_BG1_ZC32, 0);
      a.et_enable = 0;
      a.max_iter = 8;
      submit_and_send(a);

      // reset once a few bursts of the load are out
      weighted_image("random", 0, 0, image);
      host.load_offsets(1, image, addr, 0, 0, OFS_FORMAT_1);
      while (reads < 4 && sys.cycle < host.last_start + 20000) begin
        @(posedge sys.clk);
        reads = 0;
        foreach (dram.log[i])
          if (dram.log[i].kind == LOG_AR && dram.log[i].id == AXI_ID_OFS &&
              dram.log[i].cycle > host.last_start)
            reads++;
      end
      tb_check(reads >= 4 && dram.outstanding() > 0,
               $sformatf("stimulus: %0d image bursts and %0d transactions out at reset", reads,
                         dram.outstanding()));
      reset_first_access();
      released = sys.cycle;

      host.read(REG_OFS_CTRL, value);
      tb_check(value == 0, $sformatf("OFS_CTRL %h after reset", value));
      host.read(REG_STATUS, value);
      tb_check(value[STAT_BANK1_FORMAT:STAT_BANK0_VALID] == 0 && !value[STAT_OFS_BUSY],
               $sformatf("STATUS %h after reset during a load", value));
      host.init();
      cycles(2000);
      foreach (dram.log[i])
        if (dram.log[i].kind == LOG_AR && dram.log[i].id == AXI_ID_OFS &&
            dram.log[i].cycle >= released)
          late_reads++;
      tb_check(late_reads == 0, $sformatf("%0d offset image reads after reset", late_reads));

      // bank 0 was lost in the reset, bank 1 is loaded again
      load_weighted(1, "mild", 0, 0, 1, 2);
      b = bank_job(V_SMOKE_BG2, 1);
      c = bank_job(V_SMOKE_BG1, 0);
      submit_and_send(b);
      submit_and_send(c);
      wait_records();
      expect_code(b, ST_DECODED);
      expect_code(c, ST_BANK_INVALID);
    endtask

    // pairs of half jobs on weighted banks
    task t_pair_weighted();
      host.dring_size = 32;
      host.init();
      load_weighted(0, "random");
      load_weighted(1, "uniform", 15, 1, 1, 1);
      pair_group('{1, 2, 1, 2}, '{2, HALF_LANES, 8, 5}, '{0, 1, 1, 0});
      load_weighted(0, "mild", 0, 0, 1, 2);
      pair_group('{2, 1, 1}, '{12, HALF_LANES, 4}, '{0, 0, 1});
      wait_records(300000);
    endtask

    // =========================================================================
    // Transport blocks
    // =========================================================================
    // TBs of dv/tests/cases/tb_cases.hex, parsed once
    function void load_transports();
      int unsigned w[$] = tb_words;
      if (transports.size() > 0) return;
      if (w.size() < 2 || w[0] != TB_FILE_MAGIC) begin
        tb_error("transport-block cases missing or malformed");
        return;
      end
      for (int n = 0; n < int'(w[1]); n++) begin
        tb_transport t = new();
        int          at = w[2+n];
        int          bit_words, llr_words, host_words;
        t.group = w[at];
        t.bg = w[at+1];
        t.zc = w[at+2];
        t.filler = w[at+3];
        t.crc_type = w[at+4];
        t.count = w[at+5];
        t.kprime = w[at+6];
        t.size = w[at+7];
        t.qm = w[at+8];
        t.e = w[at+9];
        t.llr_scale = w[at+10];
        t.altered = w[at+11];
        bit_words = w[at+12];
        llr_words = w[at+13];
        t.tb_crc_bits = w[at+14];
        host_words = w[at+15];
        t.name = $sformatf("TB %0d", n);
        at += TB_HEADER_WORDS;
        for (int i = 0; i < t.size + t.tb_crc_bits; i++) t.bits.push_back(w[at+i/32][i%32]);
        at += bit_words;
        for (int r = 0; r < t.count; r++)
          for (int i = 0; i < t.e; i++) t.llr.push_back(byte'(w[at+r*llr_words+i/4] >> (8 * (i % 4))));
        at += t.count * llr_words;
        if (host_words > 0)
          for (int i = 0; i < t.size / 8; i++) t.host_bytes.push_back(byte'(w[at+i/4] >> (8 * (i % 4))));
        transports.push_back(t);
      end
    endfunction

    // the nth TB of a group
    function tb_transport transport(int group, int nth = 0);
      int seen = 0;
      load_transports();
      foreach (transports[i]) begin
        if (transports[i].group != group) continue;
        if (seen == nth) return transports[i];
        seen++;
      end
      tb_error($sformatf("no TB %0d in group %0d", nth, group));
      return transports.size() > 0 ? transports[0] : null;
    endfunction

    function int group_size(int group);
      int n = 0;
      load_transports();
      foreach (transports[i]) if (transports[i].group == group) n++;
      return n;
    endfunction

    // codeblock part of a TB, marked as r = index (the part unless given)
    function tb_job tb_codeblock(tb_transport t, int part, int context_id, int index = -1);
      tb_job j = new(next_id++, t.bg, t.zc);
      j.qm = t.qm;
      j.e = t.e;
      j.filler = t.filler;
      j.crc_type = t.crc_type;
      j.llr_scale = t.llr_scale;
      j.min_iter = 1;
      j.max_iter = 8;
      j.et_enable = 1;
      for (int i = 0; i < t.e; i++) j.llr.push_back(t.llr_of(part, i));
      j.tb_mark = 1;
      j.tb_context = context_id;
      j.cb_index = index < 0 ? part : index;
      j.cb_count = t.count;
      j.transport = t;
      j.part_index = part;
      j.name = $sformatf("%s part %0d", t.name, part);
      j.sb_addr = new_buffer();
      draw_format(j);
      return j;
    endfunction

    // every codeblock of a TB in order on one context, its payload checked
    // when all are decoded
    function void tb_whole(tb_transport t, int context_id, ref tb_job jobs[$]);
      jobs.delete();
      for (int r = 0; r < t.count; r++) jobs.push_back(tb_codeblock(t, r, context_id));
      for (int r = 0; r + 1 < t.count; r++) jobs[r].want_tb_flags = 0;
      jobs[t.count-1].want_tb_flags = t.altered ? TBF_CLOSED | TBF_CRC_FAIL : TBF_CLOSED;
      sb.add_posting(jobs);
    endfunction

    task send_all(tb_job jobs[$]);
      foreach (jobs[i]) submit_and_send(jobs[i]);
    endtask

    task post_tb(tb_transport t, int context_id, output tb_job jobs[$]);
      tb_whole(t, context_id, jobs);
      send_all(jobs);
    endtask

    // all-zero TB of the all-zero codewords: CRC24A and CRC24B of zeros are 0
    function tb_transport zero_transport(int bg, int zc, int count);
      tb_transport t = new();
      t.name = $sformatf("zero TB BG%0d Zc %0d", bg, zc);
      t.bg = bg;
      t.zc = zc;
      t.count = count;
      t.kprime = (bg == 1 ? 22 : 10) * zc;
      t.crc_type = int'(CRC_24B);
      t.tb_crc_bits = 24;
      t.size = count * (t.kprime - 24) - 24;
      repeat (t.size + 24) t.bits.push_back(1'b0);
      return t;
    endfunction

    function void mark_job(tb_job j, tb_transport t, int part, int context_id);
      j.crc_type = t.crc_type;
      j.tb_mark = 1;
      j.tb_context = context_id;
      j.cb_index = part;
      j.cb_count = t.count;
      j.transport = t;
      j.part_index = part;
      j.want_tb_flags = part == t.count - 1 ? TBF_CLOSED : 0;
    endfunction

    task tb_setup(int nodata_timeout = 0);
      host.dring_size = 16;
      host.init(nodata_timeout);
      load_table(0, "zero");
      load_transports();
    endtask

    function void expect_tb(tb_job j, int code, int flags = -1);
      tb_check(j.recorded && (j.final_status & 15) == code,
               $sformatf("%s: recorded %0b, status %h, expected code %0d", j.describe(), j.recorded,
                         j.final_status, code));
      if (flags >= 0) check_tb_flags(j, flags);
    endfunction

    // TB flags in the record as the test expects them, for jobs already recorded
    function void check_tb_flags(tb_job j, int flags);
      tb_check(j.recorded && j.record_tb_flags == flags,
               $sformatf("%s: TB flags %b in the record, expected %b", j.describe(),
                         j.record_tb_flags[2:0], flags[2:0]));
    endfunction

    // -------------------------------------------------------------------------
    // Single codeblocks, counts, share lengths and CRC positions
    // -------------------------------------------------------------------------
    task t_tb_single();
      tb_job jobs[$];
      tb_setup();
      for (int n = 0; n < group_size(TBG_SINGLE); n++)
        post_tb(transport(TBG_SINGLE, n), n % TB_CONTEXTS, jobs);
      wait_records();
    endtask

    task t_tb_multi();
      tb_job jobs[$];
      tb_setup();
      sb.release_models = 1;
      for (int n = 0; n < group_size(TBG_MULTI); n++)
        post_tb(transport(TBG_MULTI, n), n % TB_CONTEXTS, jobs);
      post_tb(transport(TBG_SMALLEST), 2, jobs);
      tb_check(jobs.size() == 255, $sformatf("largest TB of %0d codeblocks", jobs.size()));
      wait_records(400000);
    endtask

    task t_tb_share_lengths();
      tb_job jobs[$];
      tb_setup();
      for (int n = 0; n < group_size(TBG_LENGTHS); n++)
        post_tb(transport(TBG_LENGTHS, n), 1, jobs);
      wait_records();
      tb_check(sb.share_residues == 8'hFF,
               $sformatf("share lengths modulo 8 bytes seen: %b", sb.share_residues));
    endtask

    task t_tb_crc_positions();
      tb_job jobs[$];
      tb_setup();
      for (int n = 0; n < group_size(TBG_POSITIONS); n++)
        post_tb(transport(TBG_POSITIONS, n), n % 2, jobs);
      post_tb(transport(TBG_SINGLE, 0), 0, jobs);
      wait_records();
      tb_check(sb.crc_end_bytes == 8'hFF,
               $sformatf("TB CRC end bytes within a beat seen: %b", sb.crc_end_bytes));
    endtask

    // -------------------------------------------------------------------------
    // TB CRC failure, codeblocks not decoded and INVALID codeblocks
    // -------------------------------------------------------------------------
    task t_tb_crc_fail();
      tb_job jobs[$];
      tb_job all[$];
      tb_setup();
      for (int n = 0; n < group_size(TBG_FAIL); n++) begin
        post_tb(transport(TBG_FAIL, n), n, jobs);
        foreach (jobs[i]) all.push_back(jobs[i]);
      end
      post_tb(transport(TBG_GENERAL, 0), 0, jobs);
      wait_records();
      foreach (all[i])
        tb_check(all[i].recorded && (all[i].final_status & 15) == ST_DECODED &&
                 !all[i].final_status[4+FL_CRC_FAIL],
                 $sformatf("%s: status %h, expected DECODED with its codeblock CRC passing",
                           all[i].describe(), all[i].final_status));
    endtask

    task t_tb_not_decoded();
      tb_job a[$], b[$], c[$], d[$], e[$];
      tb_setup();

      // no data: r = 1 has no packet, r = 2's packet ends it
      tb_whole(transport(TBG_GENERAL, 0), 0, a);
      a[1].send_packet = 0;
      a[1].packet_outcome = PKT_NONE;
      a[2].want_tb_flags = TBF_CLOSED | TBF_INCOMPLETE;
      send_all(a);

      // length error on r = 2 of 4
      tb_whole(transport(TBG_GENERAL, 3), 1, b);
      b[2].beat_delta = -1;
      b[2].packet_outcome = PKT_LENGTH;
      b[3].want_tb_flags = TBF_CLOSED | TBF_INCOMPLETE;
      send_all(b);

      // deadline skip on r = 0
      tb_whole(transport(TBG_GENERAL, 4), 2, c);
      c[0].deadline = 100;
      c[3].want_tb_flags = TBF_CLOSED | TBF_INCOMPLETE;
      send_all(c);

      // bank invalid on the last codeblock, which closes the TB
      tb_whole(transport(TBG_GENERAL, 6), 3, d);
      d[1].ofs_bank = 1;
      d[1].want_tb_flags = TBF_CLOSED | TBF_INCOMPLETE;
      send_all(d);

      // every context closed again: fresh TBs pass
      post_tb(transport(TBG_GENERAL, 1), 0, e);
      post_tb(transport(TBG_GENERAL, 7), 3, e);
      wait_records();
      expect_tb(a[1], ST_NO_DATA, 0);
      expect_tb(b[2], ST_LENGTH_ERROR, 0);
      expect_tb(c[0], ST_DEADLINE, 0);
      expect_tb(d[1], ST_BANK_INVALID, TBF_CLOSED | TBF_INCOMPLETE);
      check_tb_flags(d[1], TBF_CLOSED | TBF_INCOMPLETE);
    endtask

    task t_tb_invalid_inside();
      tb_job a[$], b[$], c[$];
      tb_setup();

      // INVALID middle codeblock: the next one finds r out of order
      tb_whole(transport(TBG_GENERAL, 0), 0, a);
      a[1].sb_addr = a[1].sb_addr + 64;
      a[1].want_tb_flags = 0;
      a[2].want_tb_flags = TBF_CLOSED | TBF_INCOMPLETE;
      send_all(a);

      // INVALID last codeblock: the TB stays open until the next r = 0
      tb_whole(transport(TBG_GENERAL, 3), 1, b);
      b[3].zc = 17;
      b[3].want_tb_flags = 0;
      send_all(b);
      tb_whole(transport(TBG_GENERAL, 1), 1, c);
      c[0].want_tb_flags = TBF_INCOMPLETE;
      send_all(c);
      wait_records();
      expect_tb(a[1], ST_INVALID, 0);
      expect_tb(b[3], ST_INVALID, 0);
      check_tb_flags(c[0], TBF_INCOMPLETE);
      check_tb_flags(c[2], TBF_CLOSED);
    endtask

    // -------------------------------------------------------------------------
    // Order, orphans, missing codeblocks and contexts
    // -------------------------------------------------------------------------
    task t_tb_out_of_order();
      tb_transport x = transport(TBG_GENERAL, 3);
      tb_transport y = transport(TBG_GENERAL, 0);
      tb_transport z = transport(TBG_GENERAL, 2);
      int order[4] = '{0, 2, 1, 3};
      tb_job j, last[$], clean[$];
      tb_setup();

      // r out of order: 0 2 1 3
      foreach (order[i]) begin
        j = tb_codeblock(x, order[i], 0);
        j.want_tb_flags = i == 3 ? TBF_CLOSED | TBF_INCOMPLETE : 0;
        submit_and_send(j);
      end

      // C changed mid-TB: r = 1 claims C = 4, then r = 2 of C = 3
      j = tb_codeblock(y, 0, 1);
      j.want_tb_flags = 0;
      submit_and_send(j);
      j = tb_codeblock(y, 1, 1);
      j.cb_count = 4;
      j.want_tb_flags = 0;
      submit_and_send(j);
      j = tb_codeblock(y, 2, 1);
      j.want_tb_flags = TBF_CLOSED | TBF_INCOMPLETE;
      submit_and_send(j);
      last.push_back(j);

      // K' changed mid-TB: r = 2 from a TB of the same C with 8 fillers
      for (int r = 0; r < 2; r++) begin
        j = tb_codeblock(y, r, 2);
        j.want_tb_flags = 0;
        submit_and_send(j);
      end
      j = tb_codeblock(z, 2, 2);
      j.want_tb_flags = TBF_CLOSED | TBF_INCOMPLETE;
      submit_and_send(j);
      last.push_back(j);

      post_tb(transport(TBG_GENERAL, 1), 1, clean);
      wait_records();
    endtask

    task t_tb_orphan();
      tb_transport x = transport(TBG_GENERAL, 0);
      tb_transport y = transport(TBG_GENERAL, 6);
      tb_job j, clean[$];
      tb_setup();

      // r = 1 and 2 of 3 on a closed context
      j = tb_codeblock(x, 1, 2);
      j.want_tb_flags = 0;
      submit_and_send(j);
      j = tb_codeblock(x, 2, 2);
      j.want_tb_flags = TBF_CLOSED | TBF_INCOMPLETE;
      submit_and_send(j);

      // the last codeblock alone opens and closes its context
      j = tb_codeblock(y, 1, 3);
      j.want_tb_flags = TBF_CLOSED | TBF_INCOMPLETE;
      submit_and_send(j);

      // both contexts closed: no abandon on the next r = 0
      post_tb(transport(TBG_GENERAL, 1), 2, clean);
      post_tb(transport(TBG_GENERAL, 7), 3, clean);
      wait_records();
    endtask

    task t_tb_missing_last();
      tb_transport x = transport(TBG_GENERAL, 3);
      int vectors[4] = '{V_SMOKE_BG2, V_SMOKE_BG1, V_BG2_ZC32, V_BG1_ZC32};
      tb_job j, plain[$], next[$];
      tb_setup();
      for (int r = 0; r < x.count - 1; r++) begin
        j = tb_codeblock(x, r, 1);
        j.want_tb_flags = 0;
        submit_and_send(j);
      end
      foreach (vectors[i]) begin
        j = from_vector(vectors[i]);
        plain.push_back(j);
        submit_and_send(j);
      end
      wait_records();
      wait_idle();

      // the open TB is abandoned by the next r = 0 on its context
      tb_whole(transport(TBG_GENERAL, 0), 1, next);
      next[0].want_tb_flags = TBF_INCOMPLETE;
      send_all(next);
      wait_records();
      foreach (plain[i]) check_tb_flags(plain[i], 0);
    endtask

    task t_tb_two_contexts();
      tb_transport x = transport(TBG_GENERAL, 0);
      tb_transport y = transport(TBG_GENERAL, 1);
      tb_transport z = transport(TBG_GENERAL, 2);
      tb_job xs[$], ys[$], j;
      tb_setup();

      // X on context 0 and Y on context 1, interleaved
      tb_whole(x, 0, xs);
      tb_whole(y, 1, ys);
      for (int r = 0; r < x.count; r++) begin
        submit_and_send(xs[r]);
        submit_and_send(ys[r]);
      end

      // one context: X0 X1 then Y2 of the same C and K', whose parts do not
      // form a TB, so the TB CRC fails
      for (int r = 0; r < 2; r++) begin
        j = tb_codeblock(x, r, 0);
        j.want_tb_flags = 0;
        submit_and_send(j);
      end
      j = tb_codeblock(y, 2, 0);
      j.want_tb_flags = TBF_CLOSED | TBF_CRC_FAIL;
      submit_and_send(j);

      // Y whole on the same context, then X0 X1 and Z2 of another K'
      tb_whole(y, 0, ys);
      send_all(ys);
      for (int r = 0; r < 2; r++) begin
        j = tb_codeblock(x, r, 0);
        j.want_tb_flags = 0;
        submit_and_send(j);
      end
      j = tb_codeblock(z, 2, 0);
      j.want_tb_flags = TBF_CLOSED | TBF_INCOMPLETE;
      submit_and_send(j);
      wait_records();
    endtask

    // four TBs of different counts, one codeblock of each in turn
    task t_tb_interleaved();
      int          picks[4] = '{0, 3, 4, 5};
      tb_job       jobs[4][$];
      int          most = 0;
      tb_setup();
      for (int c = 0; c < 4; c++) begin
        tb_whole(transport(TBG_GENERAL, picks[c]), c, jobs[c]);
        if (jobs[c].size() > most) most = jobs[c].size();
      end
      for (int r = 0; r < most; r++)
        for (int c = 0; c < 4; c++)
          if (r < jobs[c].size()) submit_and_send(jobs[c][r]);
      wait_records();
    endtask

    task t_tb_abandon();
      tb_transport x = transport(TBG_GENERAL, 3);
      tb_job j, ys[$], single[$], tail[$];
      tb_setup();

      // X0 X1 of 4, then Y whole on the same context
      for (int r = 0; r < 2; r++) begin
        j = tb_codeblock(x, r, 2);
        j.want_tb_flags = 0;
        submit_and_send(j);
      end
      tb_whole(transport(TBG_GENERAL, 0), 2, ys);
      ys[0].want_tb_flags = TBF_INCOMPLETE;
      send_all(ys);

      // X0 again, abandoned by a single-codeblock TB, which closes at once
      j = tb_codeblock(x, 0, 2);
      j.want_tb_flags = 0;
      submit_and_send(j);
      tb_whole(transport(TBG_SINGLE, 0), 2, single);
      single[0].want_tb_flags = TBF_CLOSED | TBF_INCOMPLETE;
      send_all(single);

      post_tb(transport(TBG_GENERAL, 1), 2, tail);
      wait_records();
    endtask

    task t_tb_back_to_back();
      int    singles[2] = '{1, 3};
      int    generals[5] = '{0, 3, 6, 5, 1};
      tb_job jobs[$];
      tb_setup();
      sink.ready_pct = 25;
      source.gap_pct = 5;
      foreach (generals[i]) begin
        post_tb(transport(TBG_GENERAL, generals[i]), i % 2, jobs);
        if (i < 2) post_tb(transport(TBG_SINGLE, singles[i]), 0, jobs);
      end
      post_tb(transport(TBG_POSITIONS, 0), 1, jobs);
      wait_records();
    endtask

    // -------------------------------------------------------------------------
    // Pairs, retransmission, backpressure, reset and long TBs
    // -------------------------------------------------------------------------
    task t_tb_pairs();
      tb_job lead, xs[$], ys[$];
      host.dring_size = 32;
      host.init();
      load_table(0, "zero");
      load_transports();
      lead = leader_job();
      pair_submit(lead);
      expect_alone(lead);
      tb_whole(transport(TBG_PAIR, 0), 0, xs);
      tb_whole(transport(TBG_PAIR, 1), 1, ys);
      foreach (xs[r]) xs[r].min_iter = 2;
      foreach (ys[r]) ys[r].min_iter = 2;
      foreach (xs[r]) pair_submit(xs[r]);
      foreach (ys[r]) pair_submit(ys[r]);
      wait_records(300000);
      tb_check(sb.paired_count() >= 2, $sformatf("%0d paired records among the TB codeblocks",
                                                 sb.paired_count()));
    endtask

    task t_tb_subset_retx();
      tb_transport x = transport(TBG_GENERAL, 3);
      tb_job jobs[$], retx[$], next[$], j;
      tb_setup();

      // codeblock 1 lost in the channel, codeblock 2 without data
      tb_whole(x, 0, jobs);
      jobs[1].llr.delete();
      for (int i = 0; i < x.e; i++) jobs[1].llr.push_back(byte'(rng.range(-128, 127)));
      jobs[2].send_packet = 0;
      jobs[2].packet_outcome = PKT_NONE;
      jobs[3].want_tb_flags = TBF_CLOSED | TBF_INCOMPLETE;
      send_all(jobs);

      // both sent again unmarked, with the marking fields left in place
      for (int r = 1; r <= 2; r++) begin
        j = tb_codeblock(x, r, 0);
        j.tb_mark = 0;
        j.want_tb_flags = -1;
        j.name = {j.name, " retx unmarked"};
        retx.push_back(j);
        submit_and_send(j);
      end

      // context 0 is closed: no abandon on the next r = 0
      post_tb(transport(TBG_GENERAL, 0), 0, next);
      wait_records();
      foreach (retx[i]) begin
        expect_tb(retx[i], ST_DECODED, 0);
        check_tb_flags(retx[i], 0);
      end
      if (!jobs[1].final_status[4+FL_CRC_FAIL])
        tb_note($sformatf("%s decoded despite random LLRs", jobs[1].describe()));
      expect_tb(jobs[2], ST_NO_DATA, 0);
    endtask

    task t_tb_backpressure();
      tb_job jobs[$];
      longint release_cycle;
      int late = 0;
      tb_setup();
      source.gap_pct = 5;
      sink.hold_until = sys.cycle + 20000;
      release_cycle = sink.hold_until;
      for (int n = 0; n < group_size(TBG_LENGTHS); n++)
        post_tb(transport(TBG_LENGTHS, n), n % 4, jobs);
      post_tb(transport(TBG_MULTI, 4), 1, jobs);
      while (sys.cycle < release_cycle + 2000) @(posedge sys.clk);
      sink.ready_pct = 30;
      sink.hold_until = sys.cycle + 5000;
      wait_records();
      foreach (sb.finished[i]) if (sb.finished[i].decode_cycle > release_cycle) late++;
      tb_check(late > 0, "no decode waited for the output backpressure to end");
    endtask

    task t_tb_reset_mid();
      tb_transport x = transport(TBG_GENERAL, 3);
      tb_transport y = transport(TBG_GENERAL, 4);
      tb_job xs[$], ys[$], j, fresh[$];
      int waited = 0;
      tb_setup();
      tb_whole(x, 0, xs);
      tb_whole(y, 1, ys);
      send_all(xs);
      send_all(ys);
      while (xs[2].writes_seen == 0 && waited < 200000) begin
        @(posedge sys.clk);
        waited++;
      end
      tb_check(xs[2].writes_seen > 0, "third codeblock never decoded before the reset");
      tb_note($sformatf("reset with %0d records read, %s decoding", sb.records, xs[2].describe()));
      apply_reset();
      apb_first_cycle_check();
      tb_setup();

      // the reset closed every context: the rest of X is orphaned, Y starts
      // afresh without an abandon
      for (int r = 2; r < x.count; r++) begin
        j = tb_codeblock(x, r, 0);
        j.want_tb_flags = r == x.count - 1 ? TBF_CLOSED | TBF_INCOMPLETE : 0;
        submit_and_send(j);
      end
      post_tb(y, 1, fresh);
      post_tb(transport(TBG_GENERAL, 0), 0, fresh);
      wait_records();
    endtask

    // A single-codeblock TB whose codeblock CRC fails abandons the TB open on
    // its context. Its step reports TB_CLOSED and TB_INCOMPLETE, and
    // TB_CRC_FAIL as the CRC over the wrong bits comes out.
    task t_tb_abandon_crc_fail();
      tb_job first, single;
      tb_setup();
      first = tb_codeblock(transport(TBG_GENERAL, 3), 0, 2);
      first.want_tb_flags = 0;
      submit_and_send(first);
      single = tb_codeblock(transport(TBG_SINGLE, 0), 0, 2);
      single.llr.delete();
      for (int i = 0; i < single.e; i++) single.llr.push_back(byte'(rng.range(-128, 127)));
      single.name = {single.name, " noise"};
      submit_and_send(single);
      wait_records();
      tb_check(single.recorded && single.final_status[4+FL_CRC_FAIL],
               $sformatf("stimulus: %s passed its codeblock CRC", single.describe()));
      tb_check(single.recorded && (single.record_tb_flags & (TBF_CLOSED | TBF_INCOMPLETE)) ==
               (TBF_CLOSED | TBF_INCOMPLETE),
               $sformatf("%s TB flags %b in the record, expected closed and incomplete",
                         single.describe(), single.record_tb_flags[2:0]));
    endtask

    // more codeblocks than queue entries and free ring entries: records of
    // the first codeblocks are written before the last one is posted
    task t_tb_long();
      tb_transport x = transport(TBG_LONG);
      tb_job jobs[$];
      tb_setup();
      tb_check(x.count > QUEUE_ENTRIES && x.count > host.cring_size - 1,
               $sformatf("TB of %0d codeblocks, queue %0d, ring %0d", x.count, QUEUE_ENTRIES,
                         host.cring_size));
      post_tb(x, 3, jobs);
      wait_records();
      tb_check(record_response(jobs[0]) >= 0 && jobs[$].decode_cycle >= 0 &&
               record_response(jobs[0]) < jobs[$].decode_cycle,
               $sformatf("record of the first codeblock written in cycle %0d, last codeblock decoded from cycle %0d",
                         record_response(jobs[0]), jobs[$].decode_cycle));
    endtask

    // -------------------------------------------------------------------------
    // Marked descriptors breaking each validity rule
    // -------------------------------------------------------------------------
    function tb_job invalid_mark(tb_transport t, int context_id, string rule);
      tb_job j = tb_codeblock(t, 1, context_id);
      j.name = rule;
      j.want_tb_flags = 0;
      case (rule)
        "C 0": begin
          j.cb_count = 0;
          j.cb_index = 0;
        end
        "r equal to C": j.cb_index = t.count;
        "r above C": j.cb_index = 200;
        "C > 1 with CRC24A": j.crc_type = int'(CRC_24A);
        "C > 1 with CRC16": j.crc_type = int'(CRC_16);
        "C > 1 without CRC": j.crc_type = int'(CRC_NONE);
        "C 1 with CRC24B": begin
          j.cb_count = 1;
          j.cb_index = 0;
        end
        "C 1 without CRC": begin
          j.cb_count = 1;
          j.cb_index = 0;
          j.crc_type = int'(CRC_NONE);
        end
        "part not whole bytes": j.filler = 4;
        "share below a byte": begin
          j.zc = 6;
          j.filler = 12;
          j.ncb = 50 * 6;
        end
        "single CRC16 share below a byte": begin
          j.zc = 2;
          j.filler = 4;
          j.ncb = 50 * 2;
          j.cb_count = 1;
          j.cb_index = 0;
          j.crc_type = int'(CRC_16);
        end
        "single CRC24A share below a byte": begin
          j.zc = 3;
          j.filler = 6;
          j.ncb = 50 * 3;
          j.cb_count = 1;
          j.cb_index = 0;
          j.crc_type = int'(CRC_24A);
        end
        default: tb_error($sformatf("unknown rule %s", rule));
      endcase
      if (j.zc != t.zc) begin
        j.e = 96;
        j.llr.delete();
        for (int i = 0; i < j.e; i++) j.llr.push_back(byte'(rng.range(-128, 127)));
      end
      j.transport = null;
      j.part_index = -1;
      return j;
    endfunction

    task t_tb_invalid_marks();
      string rules[12] = '{"C 0", "r equal to C", "r above C", "C > 1 with CRC24A",
                           "C > 1 with CRC16", "C > 1 without CRC", "C 1 with CRC24B",
                           "C 1 without CRC", "part not whole bytes", "share below a byte",
                           "single CRC16 share below a byte", "single CRC24A share below a byte"};
      tb_transport x = transport(TBG_GENERAL, 1);
      tb_job xs[$], ys[$], bad[$];
      tb_setup();

      // X0 opens context 1, the invalid jobs come on context 1 and on the
      // closed context 2, then X1 X2 close X and Y runs on context 2
      tb_whole(x, 1, xs);
      submit_and_send(xs[0]);
      foreach (rules[i]) begin
        tb_job j = invalid_mark(x, i % 2 == 0 ? 1 : 2, rules[i]);
        bad.push_back(j);
        submit_and_send(j);
      end
      submit_and_send(xs[1]);
      submit_and_send(xs[2]);
      tb_whole(transport(TBG_GENERAL, 0), 2, ys);
      send_all(ys);
      wait_records();
      foreach (bad[i]) expect_tb(bad[i], ST_INVALID, 0);
      check_tb_flags(xs[2], TBF_CLOSED);
      check_tb_flags(ys[0], 0);
      check_tb_flags(ys[2], TBF_CLOSED);
    endtask

    // -------------------------------------------------------------------------
    // 3GPP sizes on the product build
    // -------------------------------------------------------------------------
    // TB 0 (C = 4) stops at another iteration in every codeblock, TB 1
    // (C = 3) loses codeblock 1 in the channel, and TB 2 holds half jobs at
    // Zc 192 that decode as two pairs. A full-lane leader decodes ahead of
    // each pair while both of its halves load.
    task t_tb_3gpp();
      tb_transport x = transport(TBG_PRODUCT, 0);
      tb_transport y = transport(TBG_PRODUCT, 1);
      tb_transport z = transport(TBG_PRODUCT, 2);
      tb_job       xs[$], ys[$], zs[$], leaders[$];
      if (ZC_MAX < 384) begin
        tb_error("tb_3gpp runs on the product build");
        return;
      end
      host.dring_size = 32;
      host.init();
      load_table(0, "zero");

      tb_whole(x, 0, xs);
      tb_whole(y, 1, ys);
      ys[y.count-1].want_tb_flags = TBF_CLOSED | TBF_CRC_FAIL;
      tb_whole(z, 2, zs);
      foreach (xs[r]) pair_submit(xs[r]);
      foreach (ys[r]) pair_submit(ys[r]);
      for (int r = 0; r + 1 < z.count; r += 2) begin
        tb_job lead = leader_job();
        leaders.push_back(lead);
        pair_submit(lead);
        pair_submit(zs[r]);
        pair_submit(zs[r+1]);
        expect_pair(zs[r], zs[r+1]);
      end
      foreach (leaders[i]) expect_alone(leaders[i]);
      wait_records(300000);

      check_own_stops(x, xs);
      check_lost_part(y, ys, 1);
      check_own_stops(z, zs);
      tb_check(zs[1].finish_cycle >= 0 && zs[1].finish_cycle < zs[0].finish_cycle,
               $sformatf("stimulus: %s finished at %0d, not before its partner at %0d",
                         zs[1].describe(), zs[1].finish_cycle, zs[0].finish_cycle));
      check_host_payload(x, xs);
      check_host_payload(y, ys);
      check_host_payload(z, zs);
    endtask

    // every codeblock DECODED on the termination test, each at an iteration
    // of its own, and the TB closed without TB_CRC_FAIL or TB_INCOMPLETE
    function void check_own_stops(tb_transport t, tb_job jobs[$]);
      bit    taken[int];
      string text = "";
      foreach (jobs[r]) begin
        tb_job j = jobs[r];
        expect_tb(j, ST_DECODED, r == t.count - 1 ? TBF_CLOSED : 0);
        if (!j.recorded) continue;
        tb_check(!j.final_status[4+FL_CRC_FAIL] && j.final_status[4+FL_EARLY_TERM],
                 $sformatf("%s: status %h, expected EARLY_TERM without CRC_FAIL", j.describe(),
                           j.final_status));
        tb_check(!taken.exists(j.record_iters()),
                 $sformatf("stimulus: %s stopped after %0d iterations like an earlier codeblock",
                           j.describe(), j.record_iters()));
        taken[j.record_iters()] = 1;
        text = {text, $sformatf(" %0d", j.record_iters())};
      end
      tb_note($sformatf("%s (BG%0d Zc %0d C %0d A %0d): iterations%s", t.name, t.bg, t.zc, t.count,
                        t.size, text));
    endfunction

    // The lost codeblock runs to its cap and fails its CRC, but is DECODED,
    // so the TB closes complete with TB_CRC_FAIL. The TB CRC is formed here
    // over the parts, the lost one as its packet carries it.
    function void check_lost_part(tb_transport t, tb_job jobs[$], int lost);
      tb_job j = jobs[lost];
      int    crc = 0;
      foreach (jobs[r]) begin
        expect_tb(jobs[r], ST_DECODED, r == t.count - 1 ? TBF_CLOSED | TBF_CRC_FAIL : 0);
        tb_check(jobs[r].final_status[4+FL_CRC_FAIL] == (r == lost),
                 $sformatf("%s: status %h, CRC_FAIL expected %0b", jobs[r].describe(),
                           jobs[r].final_status, r == lost));
      end
      if (!j.recorded || j.out_packet == null || lost >= t.count - 1) begin
        tb_error($sformatf("%s: no packet holding the whole lost part", j.describe()));
        return;
      end
      tb_check(j.record_iters() == j.max_iter && !j.final_status[4+FL_EARLY_TERM],
               $sformatf("%s: %0d iterations, status %h, expected the cap of %0d", j.describe(),
                         j.record_iters(), j.final_status, j.max_iter));
      for (int r = 0; r < t.count; r++)
        for (int i = 0; i < t.part_bits(); i++)
          crc = crc_advance(crc, r == lost ? j.out_packet.data[i/64][i%64] : t.part_bit(r, i),
                            TB_CRC24B_BITS, POLY_CRC24A);
      tb_check(crc != 0, $sformatf("stimulus: %s TB CRC passes over the lost part", t.name));
      tb_note($sformatf("%s (BG%0d Zc %0d C %0d A %0d): codeblock %0d lost after %0d iterations, TB CRC register %h",
                        t.name, t.bg, t.zc, t.count, t.size, lost, j.record_iters(), crc));
    endfunction

    // The shares, each placed at payload byte r (K' - L) / 8 with the bits of
    // every byte reversed, must give the bytes that the generator packed from
    // py3gpp's payload. Shares of codeblocks failing their CRC are left out.
    // A whole TB must then pass CRC24A over these bytes and the TB CRC that
    // py3gpp attached.
    function void check_host_payload(tb_transport t, tb_job jobs[$]);
      byte assembled[];
      bit  whole = 1;
      int  compared = 0;
      int  crc = 0;
      if (t.host_bytes.size() != t.size / 8) begin
        tb_error($sformatf("%s: %0d host payload bytes for A = %0d", t.name, t.host_bytes.size(),
                           t.size));
        return;
      end
      assembled = new[t.size / 8];
      foreach (jobs[r]) begin
        tb_job j = jobs[r];
        int    start = r * t.part_bits() / 8;
        int    bytes = t.share_bits(r, t.count) / 8;
        if (!j.recorded || j.out_packet == null || j.final_status[4+FL_CRC_FAIL]) begin
          whole = 0;
          continue;
        end
        for (int n = 0; n < bytes; n++) begin
          byte value;
          for (int k = 0; k < 8; k++) value[7-k] = j.out_packet.data[(8*n+k)/64][(8*n+k)%64];
          if (value !== t.host_bytes[start+n]) begin
            tb_error($sformatf("%s: payload byte %0d from %s is %h, py3gpp gives %h", t.name,
                               start + n, j.describe(), value, t.host_bytes[start+n]));
            return;
          end
          assembled[start+n] = value;
          compared++;
        end
      end
      if (whole) begin
        foreach (assembled[n])
          for (int k = 7; k >= 0; k--)
            crc = crc_advance(crc, assembled[n][k], TB_CRC24B_BITS, POLY_CRC24A);
        for (int i = 0; i < t.tb_crc_bits; i++)
          crc = crc_advance(crc, t.bits[t.size+i], TB_CRC24B_BITS, POLY_CRC24A);
        tb_check(crc == 0, $sformatf("%s: CRC24A over the received payload and the TB CRC leaves %h",
                                     t.name, crc));
      end
      tb_note($sformatf("%s: %0d of %0d payload bytes compared with py3gpp's%s", t.name, compared,
                        t.size / 8, whole ? ", TB CRC checked over them" : ""));
    endfunction

    // =========================================================================
    // 4-bit soft buffers
    // =========================================================================
    // Level tables L1 to L7 of the shapes below, every one valid:
    //   low          1 to 7
    //   high         25 to 31
    //   wide         1, 2, 4, 8, 14, 22, 31
    //   spread       2, 4, 7, 11, 16, 22, 31
    //   even         2, 4, 6, 8, 12, 16, 20, every threshold an exact tie
    //   recommended  1, 2, 3, 6, 10, 17, 31, Numerics Specification section 3.9
    //   wide_random  L1 of 1 to 3 and L7 = 31, the others drawn between
    //   random       seven magnitudes drawn from 1 to 31
    //   any          one of the shapes above, drawn
    function void level_table(string shape, output sb_table_t levels);
      string shapes[9] = '{"low", "high", "wide", "spread", "even", "recommended", "wide_random",
                           "random", "random"};
      int    picked[$];
      int    lowest = 1;
      int    highest = MAG_MAX;
      if (shape == "any") shape = shapes[rng.range(0, 8)];
      levels = '{default: 0};
      case (shape)
        "low":    levels = '{0, 1, 2, 3, 4, 5, 6, 7};
        "high":   levels = '{0, 25, 26, 27, 28, 29, 30, 31};
        "wide":   levels = '{0, 1, 2, 4, 8, 14, 22, 31};
        "spread": levels = '{0, 2, 4, 7, 11, 16, 22, 31};
        "even":   levels = '{0, 2, 4, 6, 8, 12, 16, 20};
        "recommended": levels = '{0, 1, 2, 3, 6, 10, 17, 31};
        default: begin
          if (shape == "wide_random") begin
            picked.push_back(rng.range(1, 3));
            picked.push_back(MAG_MAX);
            lowest = 4;
            highest = MAG_MAX - 1;
          end
          while (picked.size() < SB_LEVELS - 1) begin
            int value = rng.range(lowest, highest);
            bit taken = 0;
            foreach (picked[k]) if (picked[k] == value) taken = 1;
            if (!taken) picked.push_back(value);
          end
          picked.sort();
          for (int i = 1; i < SB_LEVELS; i++) levels[i] = picked[i-1];
        end
      endcase
      tb_check(sb_table_valid(levels), $sformatf("stimulus: table %s of shape %s is not valid",
                                                 sb_table_text(levels), shape));
    endfunction

    function void set_sb4(tb_job j, string shape);
      j.sb_format = SB_FORMAT_NIBBLE;
      level_table(shape, j.sb_levels);
    endfunction

    function void same_table(tb_job j, tb_job from);
      j.sb_format = from.sb_format;
      j.sb_levels = from.sb_levels;
    endfunction

    // A share of the jobs made by the builders gets a 4-bit buffer. Nothing
    // is drawn at 0, so byte-format runs keep their stimulus.
    function void draw_format(tb_job j);
      if (sb4_percent == 0) return;
      if (sb4_percent >= 100 || rng.chance(sb4_percent)) set_sb4(j, sb4_shape);
    endfunction

    // a 4-bit job of a stream, once there is one a retransmission on the
    // buffer of the job distance places before it
    function void sb4_stream_job(tb_job j, tb_job jobs[$], int distance, string shape);
      tb_job first;
      set_sb4(j, shape);
      if (jobs.size() < distance) return;
      first = jobs[jobs.size()-distance];
      j.sb_addr = first.sb_addr;
      j.new_data = 0;
      j.rv = 2;
      same_table(j, first);
      j.name = {j.name, " retx"};
    endfunction

    // retransmission with the first job's geometry and table, and new LLRs
    function tb_job retx_of(tb_job first);
      tb_job r = new(next_id++, first.bg, first.zc);
      r.qm = first.qm;
      r.e = first.e;
      r.rv = 2;
      r.ncb = first.ncb;
      r.filler = first.filler;
      r.crc_type = first.crc_type;
      r.llr_scale = first.llr_scale;
      r.min_iter = first.min_iter;
      r.max_iter = first.max_iter;
      r.et_enable = first.et_enable;
      r.sb_addr = first.sb_addr;
      r.new_data = 0;
      same_table(r, first);
      for (int i = 0; i < r.e; i++) r.llr.push_back(byte'(rng.range(-60, 60)));
      r.name = {first.name, " retx"};
      return r;
    endfunction

    // status flags in the record: every bit of set present, none of clear
    function void expect_flags(tb_job j, int set, int clear);
      int flags = int'(j.record_raw[31:20]);
      tb_check(j.recorded && (flags & set) == set && (flags & clear) == 0,
               $sformatf("%s: recorded %0b, status %h, flags must include %h and exclude %h",
                         j.describe(), j.recorded, j.record_raw[31:16], set, clear));
    endfunction

    function void expect_rejected(tb_job j);
      expect_flags(j, (1 << FL_HDR_REJECT) | (1 << FL_ZERO_OLD), 0);
    endfunction

    // a retransmission that combined with its old buffer
    function void expect_combined(tb_job j);
      expect_flags(j, 0, (1 << FL_HDR_REJECT) | (1 << FL_ZERO_OLD));
    endfunction

    // -------------------------------------------------------------------------
    // HARQ processes and level tables
    // -------------------------------------------------------------------------
    // One HARQ process of three transmissions (rv 0, 2, 3) on a 4-bit buffer.
    // The first repeats positions, the second leaves most positions unsent.
    task harq_process(int bg, int zc, int ncb, int filler, int qms[3], string shape,
                      ref tb_job jobs[$]);
      int    rvs[3] = '{0, 2, 3};
      int    length = ncb - filler;
      int    lengths[3];
      tb_job first;
      lengths[0] = length + length / 4 + qms[0];
      lengths[1] = length / 4;
      lengths[2] = length / 2 + rng.range(0, length / 2);
      for (int t = 0; t < 3; t++) begin
        tb_job j = new(next_id++, bg, zc);
        int    e = lengths[t] < E_MAX ? lengths[t] : E_MAX;
        j.ncb = ncb;
        j.filler = filler;
        j.qm = qms[t];
        j.rv = rvs[t];
        j.e = j.qm * (e / j.qm > 0 ? e / j.qm : 1);
        j.crc_type = rng.range(0, 3);
        j.llr_scale = rng.chance(50) ? 16 : rng.range(8, 24);
        j.min_iter = 1;
        j.max_iter = rng.range(1, 3);
        j.et_enable = rng.chance(50);
        for (int i = 0; i < j.e; i++) j.llr.push_back(byte'(rng.range(-40, 40)));
        if (t == 0) begin
          j.sb_addr = new_buffer();
          set_sb4(j, shape);
          first = j;
        end else begin
          j.sb_addr = first.sb_addr;
          j.new_data = 0;
          same_table(j, first);
        end
        j.name = $sformatf("HARQ rv %0d", rvs[t]);
        jobs.push_back(j);
        submit_and_send(j);
      end
    endtask

    // Every transmission decoded and every retransmission combined, and the
    // cases that the processes are meant to reach
    function void check_harq(tb_job jobs[$], bit every_case);
      bit qm_seen[9];
      int repeated = 0, kept = 0, limited = 0, fillers = 0, odd = 0, even = 0, qms = 0;
      foreach (qm_seen[q]) qm_seen[q] = 0;
      foreach (jobs[i]) begin
        tb_job j = jobs[i];
        expect_code(j, ST_DECODED);
        if (!j.new_data) expect_combined(j);
        qm_seen[j.qm] = 1;
        if (j.e > j.ncb - j.filler) repeated++;
        kept += j.codes_kept;
        if (j.ncb < (j.bg == 1 ? 66 : 50) * j.zc) limited++;
        if (j.filler > 0) fillers++;
        if (j.walk_beats() % 2) odd++;
        else even++;
      end
      foreach (qm_seen[q]) qms += qm_seen[q];
      tb_note($sformatf("SB4 %0d transmissions: %0d with repetition, %0d limited, %0d with fillers, %0d odd and %0d even walks, %0d Qm values, %0d unsent codes kept",
                        jobs.size(), repeated, limited, fillers, odd, even, qms, kept));
      tb_check(repeated > 0 && kept > 0 && fillers > 0,
               "stimulus: no repetition, no kept code or no fillers");
      if (every_case)
        tb_check(qms == 5 && limited > 0 && odd > 0 && even > 0,
                 "stimulus: a Qm, a limited buffer or a walk-beat parity missing");
    endfunction

    // Processes at the smallest Zc on both graphs: full buffers and limited
    // ones, odd and even walk-beat counts, every Qm over the run
    task t_sb4_harq_process();
      int    qms[5] = '{1, 2, 4, 6, 8};
      int    offset = rng.range(0, 4);
      tb_job jobs[$];
      host.init();
      load_table(0, "uniform", 1);
      for (int g = 0; g < 4; g++) begin
        int bg = g < 2 ? 2 : 1;
        int zc = 2;
        int floor = (bg == 1 ? 20 : 8) * zc;
        int n = (bg == 1 ? 66 : 50) * zc;
        int ncb, filler;
        int picks[3];
        case (g)
          0: ncb = n;
          1: ncb = rng.chance(50) ? rng.range(floor + 1, 32) : rng.range(65, 96);
          2: ncb = n;
          default: ncb = rng.chance(50) ? rng.range(floor + 1, 64) : rng.range(97, 128);
        endcase
        filler = g == 1 && rng.chance(50) ? 0 : rng.range(1, floor - 1);
        for (int t = 0; t < 3; t++) picks[t] = qms[(offset + 3 * g + t) % 5];
        harq_process(bg, zc, ncb, filler, picks, "any", jobs);
      end
      wait_records();
      check_harq(jobs, 1);
    endtask

    task t_sb4_harq_product();
      int    qms[3] = '{2, 6, 8};
      tb_job jobs[$];
      if (ZC_MAX < 384) begin
        tb_error("sb4_harq_product runs on the product build");
        return;
      end
      host.init();
      load_table(0, "uniform", 1);
      harq_process(1, 384, 66 * 384, rng.range(100, 400), qms, "spread", jobs);
      wait_records();
      check_harq(jobs, 0);
    endtask

    // a process a table, each table reaching all 15 codes
    task t_sb4_tables();
      string shapes[8] = '{"low", "high", "wide", "spread", "even", "recommended", "wide_random",
                           "random"};
      int    qms[3] = '{2, 4, 8};
      string shape;
      tb_job jobs[$];
      host.init();
      load_table(0, "zero");
      // The shape is copied first: the Verilator build freed an array element
      // passed straight to a task that waits.
      for (int s = 0; s < 8; s++) begin
        shape = shapes[s];
        harq_process(2, 16, 800, 24, qms, shape, jobs);
      end
      wait_records();
      foreach (shapes[s]) begin
        tb_job       process[$];
        logic [15:0] codes = '0;
        for (int t = 3 * s; t < 3 * s + 3; t++) begin
          process.push_back(jobs[t]);
          codes |= jobs[t].codes_seen;
        end
        tb_note($sformatf("SB4 table %s (%s): codes %b written", shapes[s],
                          sb_table_text(process[0].sb_levels), codes));
        tb_check(codes == 16'hFEFF, $sformatf("stimulus: table %s reached codes %b", shapes[s],
                                              codes));
        check_harq(process, 0);
      end
    endtask

    // -------------------------------------------------------------------------
    // Values on the thresholds
    // -------------------------------------------------------------------------
    // Each value lands alone on its position: Qm 1, rv 0, no fillers, E = Ncb
    // and scale 1.0, so position p holds value p of the list.
    function tb_job placed_job(sb_table_t levels, int values[$]);
      tb_job j = new(next_id++, 2, 8);
      j.qm = 1;
      j.e = j.ncb;
      j.min_iter = 1;
      j.max_iter = 2;
      j.sb_format = SB_FORMAT_NIBBLE;
      j.sb_levels = levels;
      j.sb_addr = new_buffer();
      j.name = "placed values";
      for (int k = 0; k < j.e; k++) j.llr.push_back(byte'(values[k % values.size()]));
      return j;
    endfunction

    // Values on, below and above every threshold, of both signs, first alone
    // and then as the sum of an old level and a new value
    task t_sb4_ties();
      string shapes[3] = '{"even", "spread", "high"};
      tb_job jobs[$];
      host.init();
      load_table(0, "zero");
      foreach (shapes[s]) begin
        sb_table_t levels;
        int        targets[$];
        int        open[$];
        int        second[$];
        tb_job     a, b;
        level_table(shapes[s], levels);
        for (int i = 1; i < SB_LEVELS; i++) begin
          for (int d = -1; d <= 1; d++) begin
            int value = sb_threshold(levels, i) + d;
            if (value < 0 || value > MAG_MAX) continue;
            targets.push_back(value);
            targets.push_back(-value);
          end
        end
        a = placed_job(levels, targets);

        // each position takes the first target still open that its old level
        // can reach with one new value
        while (open.size() < a.ncb) open = {open, targets};
        for (int p = 0; p < a.ncb; p++) begin
          int old = sb_level_of(sb_code_of(targets[p%targets.size()], levels), levels);
          int pick = -1;
          for (int k = 0; k < open.size() && pick < 0; k++)
            if (open[k] - old <= MAG_MAX && old - open[k] <= MAG_MAX) pick = k;
          if (pick < 0) begin
            second.push_back(0);
          end else begin
            second.push_back(open[pick] - old);
            open.delete(pick);
          end
        end
        b = placed_job(levels, second);
        b.sb_addr = a.sb_addr;
        b.new_data = 0;
        b.name = "placed sums";
        submit_and_send(a);
        submit_and_send(b);
        jobs.push_back(a);
        jobs.push_back(b);
      end
      wait_records();
      foreach (jobs[i]) begin
        bit ties = 0;
        for (int k = 1; k < SB_LEVELS; k++) if (sb_tie(jobs[i].sb_levels, k)) ties = 1;
        expect_code(jobs[i], ST_DECODED);
        if (!jobs[i].new_data) expect_combined(jobs[i]);
        tb_note($sformatf("SB4 %s: thresholds met %b, %0d values on an exact tie",
                          jobs[i].describe(), jobs[i].thresholds_met, jobs[i].ties_seen));
        tb_check(jobs[i].thresholds_met == 16'hFEFE,
                 $sformatf("stimulus: %s met thresholds %b", jobs[i].describe(),
                           jobs[i].thresholds_met));
        if (ties) tb_check(jobs[i].ties_seen > 0, $sformatf("stimulus: %s met no tie",
                                                            jobs[i].describe()));
      end
    endtask

    // -------------------------------------------------------------------------
    // Errors
    // -------------------------------------------------------------------------
    // Read error on the second read burst of a retransmission whose new value
    // is +5 everywhere: after the restart every sent position holds the code
    // of +5, which stands for +4 in the table 2, 4, 7, 11, 16, 22, 31. The
    // burst is held for 1,500 cycles, so the first pass has written data.
    task t_sb4_read_error();
      tb_job a, b;
      tb_axi_event_t errors[$];
      int    sums[];
      bit    covered[];
      int    code, sent = 0, held = 0;
      longint unsigned x;
      host.init();
      load_table(0, "zero");
      a = from_vector(V_HARQ_RV0);
      set_sb4(a, "spread");
      x = a.sb_addr;
      b = retransmission(a, V_HARQ_RV2);
      b.llr.delete();
      repeat (b.e) b.llr.push_back(8'sd5);
      b.llr_scale = 16;
      b.read_error = 1;
      tb_check(buffer_span(b) > 32 * 17, "stimulus: the buffer has no second read burst");
      dram.latency_at(x + 512, x + 512 + 31, 0, 1500, 1);
      dram.error_at(x + 32 * 17, x + 32 * 17 + 31, 0, 1);
      submit_and_send(a);
      submit_and_send(b);
      wait_records();
      expect_flags(b, (1 << FL_READ_ERROR) | (1 << FL_ZERO_OLD), 1 << FL_HDR_REJECT);
      log_at(LOG_R_ERROR, x, x + buffer_span(b) - 1, errors);
      tb_check(errors.size() == 1 && errors[0].addr >= x + 512 && errors[0].addr < x + 1024,
               $sformatf("stimulus: %0d read errors in the buffer, the first at %h",
                         errors.size(), errors.size() > 0 ? errors[0].addr : 0));
      if (errors.size() > 0)
        tb_check(data_writes_between(b, b.submit_cycle, errors[0].cycle) > 0,
                 "stimulus: no data write of the first pass before the read error");

      code = sb_code_of(5, b.sb_levels);
      tb_check(sb_level_of(code, b.sb_levels) == 4, "stimulus: +5 is stored as itself");
      b.new_sums(sums, covered);
      for (int p = 0; p < b.ncb; p++) begin
        if (!covered[p]) continue;
        sent++;
        if (sb.nibble_at(x, p) == code) held++;
      end
      tb_note($sformatf("SB4 after the restart %0d of %0d sent positions hold code %h", held,
                        sent, code));
      tb_check(sent > 0 && held == sent,
               $sformatf("%0d of %0d sent positions hold the code of +5 after the restart", held,
                         sent));
    endtask

    // -------------------------------------------------------------------------
    // Header rejects
    // -------------------------------------------------------------------------
    // byte to 4-bit and 4-bit to byte on one buffer, then a new process of
    // each format
    task t_sb4_reject_format();
      tb_job a, b, c, d, e, f, g;
      host.init();
      load_table(0, "zero");
      a = from_vector(V_HARQ_RV0);
      b = retransmission(a, V_HARQ_RV2);
      set_sb4(b, "spread");
      b.name = "4-bit after byte";
      c = retransmission(a, V_HARQ_RV0);
      c.name = "byte after 4-bit";
      d = from_vector(V_HARQ_RV0);
      d.sb_addr = a.sb_addr;
      set_sb4(d, "wide");
      e = retransmission(d, V_HARQ_RV2);
      f = from_vector(V_HARQ_RV2);
      f.sb_addr = a.sb_addr;
      g = retransmission(f, V_HARQ_RV0);
      submit_and_send(a);
      submit_and_send(b);
      submit_and_send(c);
      submit_and_send(d);
      submit_and_send(e);
      submit_and_send(f);
      submit_and_send(g);
      wait_records();
      expect_rejected(b);
      expect_rejected(c);
      expect_combined(e);
      expect_combined(g);
      tb_check(b.old_header_verdict() == HDR_FORMAT && c.old_header_verdict() == HDR_FORMAT,
               "stimulus: an old header differed in more than its format");
    endtask

    // each level changed alone by one, then a retransmission with the new table
    task t_sb4_reject_levels();
      tb_job previous, r, s;
      tb_job changed[$], kept[$];
      host.init();
      load_table(0, "zero");
      previous = from_vector(V_HARQ_RV0);
      set_sb4(previous, "spread");
      submit_and_send(previous);
      for (int i = 1; i < SB_LEVELS; i++) begin
        int above = i == SB_LEVELS - 1 ? MAG_MAX + 1 : previous.sb_levels[i+1];
        r = retransmission(previous, V_HARQ_RV2);
        r.sb_levels[i] = r.sb_levels[i] + 1 < above ? r.sb_levels[i] + 1 : r.sb_levels[i] - 1;
        r.name = $sformatf("L%0d changed", i);
        tb_check(sb_table_valid(r.sb_levels),
                 $sformatf("stimulus: changed table %s", sb_table_text(r.sb_levels)));
        s = retransmission(r, V_HARQ_RV0);
        submit_and_send(r);
        submit_and_send(s);
        changed.push_back(r);
        kept.push_back(s);
        previous = s;
      end
      wait_records();
      foreach (changed[i]) begin
        expect_rejected(changed[i]);
        tb_check(changed[i].old_header_verdict() == HDR_LEVELS,
                 $sformatf("stimulus: %s found a header differing in more than a level",
                           changed[i].describe()));
        expect_combined(kept[i]);
      end
    endtask

    // Level bits of byte-format descriptors, valid tables or not, and the
    // reserved bits of dw10 and dw11 in both formats change nothing.
    task t_sb4_byte_levels_ignored();
      sb_table_t broken[3];
      tb_job     a, b, c, d, e;
      broken[0] = '{0, 0, 0, 31, 5, 5, 1, 17};
      broken[1] = '{0, 9, 8, 7, 6, 5, 4, 3};
      broken[2] = '{default: MAG_MAX};
      host.init();
      load_table(0, "zero");
      a = from_vector(V_HARQ_RV0);
      a.sb_levels = broken[0];
      a.sb_reserved = rng.next();
      b = retransmission(a, V_HARQ_RV2);
      b.sb_levels = broken[1];
      b.sb_reserved = rng.next();
      c = retransmission(a, V_HARQ_RV0);
      c.sb_levels = broken[2];
      c.sb_reserved = '1;
      d = from_vector(V_HARQ_RV0);
      set_sb4(d, "spread");
      d.sb_reserved = '1;
      e = retransmission(d, V_HARQ_RV2);
      e.sb_reserved = rng.next();
      submit_and_send(a);
      submit_and_send(b);
      submit_and_send(c);
      submit_and_send(d);
      submit_and_send(e);
      wait_records();
      expect_code(a, ST_DECODED);
      expect_code(d, ST_DECODED);
      expect_combined(b);
      expect_combined(c);
      expect_combined(e);
    endtask

    task t_sb4_flush();
      host.init();
      load_table(0, "zero");
      flush_then_retx("spread", 0);
      flush_then_retx("any", 1);
    endtask

    // Every broken rule of the table: L1 = 0, and each pair of neighbours
    // equal and swapped. The jobs end INVALID and leave the buffer alone,
    // which a retransmission with the first table then combines with.
    task t_sb4_invalid_levels();
      tb_job           a, r;
      tb_job           broken[$];
      logic [7:0]      image[$];
      longint unsigned x, span;
      int              mark, touched = 0, changed = 0;
      host.init();
      load_table(0, "zero");
      a = from_vector(V_HARQ_RV0);
      set_sb4(a, "spread");
      x = a.sb_addr;
      span = buffer_span(a);
      submit_and_send(a);
      wait_records();
      for (int i = 0; i < span; i++) image.push_back(dram.read_byte(x + i));
      mark = dram.log.size();

      for (int rule = 0; rule < 2 * SB_LEVELS - 3; rule++) begin
        tb_job j = from_vector(rule % 2 ? V_HARQ_RV2 : V_HARQ_RV0);
        int    i = rule < SB_LEVELS - 1 ? rule : rule - SB_LEVELS + 2;
        j.sb_addr = x;
        j.new_data = rule % 3 == 0;
        same_table(j, a);
        if (rule == 0) begin
          j.sb_levels[1] = 0;
          j.name = "L1 = 0";
        end else if (rule < SB_LEVELS - 1) begin
          j.sb_levels[i+1] = j.sb_levels[i];
          j.name = $sformatf("L%0d = L%0d", i + 1, i);
        end else begin
          j.sb_levels[i] = a.sb_levels[i+1];
          j.sb_levels[i+1] = a.sb_levels[i];
          j.name = $sformatf("L%0d and L%0d swapped", i, i + 1);
        end
        tb_check(!sb_table_valid(j.sb_levels),
                 $sformatf("stimulus: table %s is valid", sb_table_text(j.sb_levels)));
        broken.push_back(j);
        submit_and_send(j);
      end
      wait_records();
      foreach (broken[i]) expect_code(broken[i], ST_INVALID);
      for (int i = mark; i < dram.log.size(); i++)
        if (dram.log[i].id == AXI_ID_SOFT && dram.log[i].kind inside {LOG_AR, LOG_AW} &&
            dram.log[i].addr >= x && dram.log[i].addr < x + span)
          touched++;
      for (int i = 0; i < span; i++) if (dram.read_byte(x + i) !== image[i]) changed++;
      tb_check(touched == 0 && changed == 0,
               $sformatf("%0d soft-buffer accesses and %0d changed bytes after %0d INVALID jobs",
                         touched, changed, broken.size()));

      r = retransmission(a, V_HARQ_RV2);
      submit_and_send(r);
      wait_records();
      expect_combined(r);
    endtask

    // -------------------------------------------------------------------------
    // 4-bit jobs among the others
    // -------------------------------------------------------------------------
    task t_sb4_mixed();
      int counts[2] = '{0, 0};
      sb4_percent = 50;
      t_random_jobs();
      foreach (sb.finished[i]) counts[sb.finished[i].sb_format]++;
      tb_note($sformatf("SB4 %0d byte-format and %0d 4-bit jobs", counts[0], counts[1]));
      tb_check(counts[0] > 0 && counts[1] > 0, "stimulus: one format never drawn");
    endtask

    // Pairs of 4-bit jobs, a byte job paired with a 4-bit one, and a pair of
    // retransmissions on their buffers. The retransmissions stand behind a
    // leader, as the planted pairs of t_pair_mixed_random do, because their
    // two loads read the old buffers and can outlast the decode in front.
    task t_sb4_pairs();
      tb_job lead, a, b, r, s;
      sb4_percent = 100;
      pair_setup();
      pair_group('{1, 2, 1}, '{2, HALF_LANES, 8}, '{0, 1, 0});
      lead = leader_job();
      pair_submit(lead);
      expect_alone(lead);
      a = half_job(2, 8);
      a.sb_format = SB_FORMAT_BYTE;
      a.sb_levels = '{default: 0};
      b = partner(a);
      r = partner(a);
      r.sb_addr = a.sb_addr;
      r.new_data = 0;
      r.rv = 2;
      same_table(r, a);
      r.name = "retx";
      s = partner(a);
      s.sb_addr = b.sb_addr;
      s.new_data = 0;
      s.rv = 2;
      same_table(s, b);
      s.name = "retx";
      pair_submit(a);
      pair_submit(b);
      lead = leader_job();
      pair_submit(lead);
      expect_alone(lead);
      pair_submit(r);
      pair_submit(s);
      expect_pair(a, b);
      expect_pair(r, s);
      wait_records(300000);
      expect_combined(r);
      expect_combined(s);
    endtask

    task t_sb4_tb();
      sb4_percent = 100;
      t_tb_back_to_back();
    endtask

    // output backpressure and a slow AXI port on 4-bit jobs, then their
    // retransmissions with the output held again
    task t_sb4_backpressure();
      tb_job retx[$];
      sb4_percent = 100;
      dram.ready_pct = 30;
      dram.gap_pct = 40;
      t_hd_backpressure();
      foreach (sb.finished[i]) retx.push_back(retx_of(sb.finished[i]));
      sink.ready_pct = 20;
      sink.hold_until = sys.cycle + 8000;
      foreach (retx[i]) submit_and_send(retx[i]);
      wait_records();
      foreach (retx[i]) expect_combined(retx[i]);
    endtask

    // Retransmissions on full BG1 buffers of more than a read buffer, with
    // short read latency and long write stalls, so the reads run a whole read
    // buffer ahead of the walk. Zc 384 gives the largest buffer. At Zc 144 to
    // 192 a maximum E repeats every position two or three times, and the walk
    // then pauses for a few cycles between the two halves of some stored
    // beats, which the write stalls alone never cause.
    task t_sb4_read_ahead();
      int    zcs[4] = '{384, 176, 160, 192};
      int    count = 16;
      tb_job jobs[$];
      if (ZC_MAX < 384) begin
        tb_error("sb4_read_ahead runs on the product build");
        return;
      end
      host.init();
      load_table(0, "uniform", 1);
      source.gap_pct = 0;
      sink.ready_pct = 100;
      dram.ready_pct = 100;
      dram.gap_pct = 0;
      dram.lat_min = 0;
      dram.lat_max = 2;
      dram.wr_stall_min = 300;
      dram.wr_stall_max = 600;
      dram.wr_open_min = 10;
      dram.wr_open_max = 150;
      for (int i = 0; i < count; i++) begin
        int    zc = zcs[i % 4];
        tb_job j = new(next_id++, 1, zc);
        j.qm = (i + i / 4) % 2 == 0 ? 2 : 8;
        j.ncb = 66 * zc;
        j.e = E_MAX / j.qm * j.qm;
        j.rv = 0;
        j.filler = 0;
        j.crc_type = 0;
        j.et_enable = 0;
        j.min_iter = 1;
        j.max_iter = 1;
        j.name = $sformatf("Zc %0d", zc);
        j.sb_addr = new_buffer();
        noisy_zero_codeword(j);
        sb4_stream_job(j, jobs, 4, "recommended");
        j.rv = 0;
        jobs.push_back(j);
        submit_and_send(j);
      end
      wait_records();
      foreach (jobs[i]) begin
        expect_code(jobs[i], ST_DECODED);
        if (!jobs[i].new_data) expect_combined(jobs[i]);
      end
      tb_note($sformatf("SB4 %0d write stalls over %0d jobs", dram.wr_stalls, count));
      tb_check(dram.wr_stalls >= 5 * count, "stimulus: too few write stalls");
    endtask

    // =========================================================================
    // Layer-level early termination
    // =========================================================================
    // the all-zero codeword with a share of its signs flipped
    function void layer_noise(tb_job j, int flip_pct, int low, int high);
      j.llr.delete();
      for (int i = 0; i < j.e; i++) begin
        int v = rng.range(low, high);
        if (rng.chance(flip_pct)) v = -v;
        j.llr.push_back(byte'(v));
      end
    endfunction

    // rv 0, with E covering columns up to Kb + 3 (R = 4) or the whole buffer
    function tb_job layer_job(int bg, int zc, bit all_rows);
      tb_job j = new(next_id++, bg, zc);
      j.qm = 2;
      j.rv = 0;
      j.e = all_rows ? qm_multiple(j.ncb + j.ncb / 8) : (bg == 1 ? 24 : 12) * zc;
      j.crc_type = 0;
      j.min_iter = 1;
      j.max_iter = 8;
      j.et_enable = 1;
      j.et_layer = 1;
      j.name = all_rows ? "layer all rows" : "layer R 4";
      j.sb_addr = new_buffer();
      layer_noise(j, 4, 4, 40);
      return j;
    endfunction

    // Decodes the job on the model alone, on a scratch buffer, and leaves it
    // unprepared for its submission.
    function void layer_probe(tb_job j, output int status, output int iters, output int stop,
                              output int rows);
      longint unsigned held = j.sb_addr;
      j.sb_addr = 40'hF0_0000;
      j.prepare();
      void'(sk_model_job_finish(j.handle, 0, 0));
      status = sk_model_job_status(j.handle);
      iters = sk_model_job_iters(j.handle);
      stop = sk_model_job_stop_pos(j.handle);
      rows = sk_model_job_rows(j.handle);
      sk_model_job_close(j.handle);
      sk_model_sb_forget(j.sb_addr);
      j.handle = -1;
      j.sb_addr = held;
    endfunction

    function bit early_stop(int status);
      return (status & 15) == ST_DECODED && status[4+FL_EARLY_TERM];
    endfunction

    // Noise drawn until the model stops the job after the wanted position in
    // an iteration from min_iter + 1 on; -1 for R - 1 in any iteration.
    function bit layer_find(tb_job j, int position, int tries = 3000);
      int status, iters, stop, rows;
      for (int t = 0; t < tries; t++) begin
        layer_noise(j, rng.range(1, 12), rng.range(1, 6), rng.range(10, 40));
        layer_probe(j, status, iters, stop, rows);
        if (!early_stop(status)) continue;
        if (position >= 0 && stop == position && iters > j.min_iter) return 1;
        if (position < 0 && stop == rows - 1) return 1;
      end
      tb_error($sformatf("stimulus: no noise found that stops %s after position %0d", j.describe(),
                         position));
      return 0;
    endfunction

    function void expect_stop(tb_job j, int iters, int position, bit early);
      int status = j.record_status();
      tb_check(j.recorded && (status & 15) == ST_DECODED && j.record_stop() == position &&
               j.record_iters() == iters && status[4+FL_EARLY_TERM] == early,
               $sformatf("%s record status %h iterations %0d stop_pos %0d, expected iterations %0d stop_pos %0d EARLY_TERM %0b",
                         j.describe(), status, j.record_iters(), j.record_stop(), iters,
                         position, early));
    endfunction

    task layer_setup();
      host.dring_size = 32;
      host.init();
      load_table(0, "zero");
      load_table(1, "uniform", 1, 1, 1);
    endtask

    task t_et_layer_positions();
      tb_job jobs[$];
      int want[$];
      int largest[2] = '{46, 42};
      layer_setup();
      for (int bg = 1; bg <= 2; bg++) begin
        for (int b = 0; b < 4; b++) begin
          tb_job j = layer_job(bg, 16, 0);
          void'(layer_find(j, b));
          jobs.push_back(j);
          want.push_back(b);
        end
        for (int k = 0; k < 2; k++) begin
          tb_job j = layer_job(bg, 4, 1);
          int b = k == 0 ? 0 : largest[bg-1] - 1;
          void'(layer_find(j, b));
          jobs.push_back(j);
          want.push_back(b);
        end
      end
      foreach (jobs[i]) begin
        sink.ready_pct = rng.range(40, 100);
        submit_and_send(jobs[i]);
        tb_check(sk_model_job_rows(jobs[i].handle) ==
                 (jobs[i].name == "layer R 4" ? 4 : largest[jobs[i].bg-1]),
                 $sformatf("stimulus: %s R %0d", jobs[i].describe(),
                           sk_model_job_rows(jobs[i].handle)));
      end
      wait_records();
      foreach (jobs[i]) expect_stop(jobs[i], sk_model_job_iters(jobs[i].handle), want[i], 1);
    endtask

    task t_et_layer_min_iter();
      tb_job jobs[$];
      int want_iters[$];
      int status, iters, stop, rows;
      layer_setup();

      // clean from mid-iteration before min_iter, so the stop waits for the
      // end of iteration min_iter
      for (int bg = 1; bg <= 2; bg++) begin
        tb_job j = layer_job(bg, 4, 1);
        bit found = 0;
        for (int t = 0; t < 3000 && !found; t++) begin
          j.min_iter = 1;
          layer_noise(j, rng.range(1, 12), rng.range(1, 6), rng.range(10, 40));
          layer_probe(j, status, iters, stop, rows);
          if (!early_stop(status) || iters != 2 || stop == rows - 1) continue;
          j.min_iter = 3;
          layer_probe(j, status, iters, stop, rows);
          found = early_stop(status) && iters == 3 && stop == rows - 1;
        end
        tb_check(found, $sformatf("stimulus: no deferred stop found for %s", j.describe()));
        jobs.push_back(j);
        want_iters.push_back(3);
      end

      // a clean first iteration with min_iter 2
      for (int bg = 1; bg <= 2; bg++) begin
        tb_job j = layer_job(bg, 16, 0);
        clean_codeword(j);
        layer_probe(j, status, iters, stop, rows);
        tb_check(early_stop(status) && iters == 1 && stop == rows - 1,
                 $sformatf("stimulus: %s with min_iter 1 ended after iteration %0d position %0d",
                           j.describe(), iters, stop));
        j.min_iter = 2;
        jobs.push_back(j);
        want_iters.push_back(2);
      end

      foreach (jobs[i]) submit_and_send(jobs[i]);
      wait_records();
      foreach (jobs[i])
        expect_stop(jobs[i], want_iters[i], sk_model_job_rows(jobs[i].handle) - 1, 1);
    endtask

    task t_et_layer_cap();
      tb_job jobs[$];
      tb_job edge_jobs[$];
      int caps[$];
      int status, iters, stop, rows;
      layer_setup();

      // heavy noise, no clean window before the cap
      for (int i = 0; i < 4; i++) begin
        tb_job j = layer_job(1 + i % 2, 16, i >= 2);
        bit found = 0;
        j.max_iter = 2 + i % 2;
        for (int t = 0; t < 200 && !found; t++) begin
          layer_noise(j, rng.range(15, 30), 1, rng.range(10, 40));
          layer_probe(j, status, iters, stop, rows);
          found = (status & 15) == ST_DECODED && status[4+FL_NOT_CONFIRMED] &&
                  !status[4+FL_EARLY_TERM];
        end
        tb_check(found, $sformatf("stimulus: %s always found a clean window", j.describe()));
        jobs.push_back(j);
      end

      // counter at R first after position R - 1 of iteration k, and the cap at k
      for (int bg = 1; bg <= 2; bg++) begin
        tb_job j = layer_job(bg, 16, 0);
        bit found = 0;
        for (int t = 0; t < 3000 && !found; t++) begin
          j.max_iter = 8;
          layer_noise(j, rng.range(1, 12), rng.range(1, 6), rng.range(10, 40));
          layer_probe(j, status, iters, stop, rows);
          found = early_stop(status) && iters >= 2 && stop == rows - 1;
        end
        tb_check(found, $sformatf("stimulus: no boundary window found for %s", j.describe()));
        j.max_iter = iters;
        edge_jobs.push_back(j);
        caps.push_back(iters);
      end

      foreach (jobs[i]) submit_and_send(jobs[i]);
      foreach (edge_jobs[i]) submit_and_send(edge_jobs[i]);
      wait_records();
      foreach (jobs[i]) begin
        int s = jobs[i].record_status();
        expect_stop(jobs[i], jobs[i].max_iter, sk_model_job_rows(jobs[i].handle) - 1, 0);
        tb_check(s[4+FL_NOT_CONFIRMED],
                 $sformatf("%s status %h, expected NOT_CONFIRMED", jobs[i].describe(), s));
      end
      foreach (edge_jobs[i]) begin
        int s = edge_jobs[i].record_status();
        expect_stop(edge_jobs[i], caps[i], sk_model_job_rows(edge_jobs[i].handle) - 1, 0);
        tb_check(!s[4+FL_NOT_CONFIRMED],
                 $sformatf("%s status %h, counter at R at the cap but NOT_CONFIRMED",
                           edge_jobs[i].describe(), s));
      end
    endtask

    // a copy with the same geometry and LLRs
    function tb_job layer_copy(tb_job from);
      tb_job j = new(next_id++, from.bg, from.zc);
      j.qm = from.qm;
      j.rv = from.rv;
      j.e = from.e;
      j.ncb = from.ncb;
      j.filler = from.filler;
      j.crc_type = from.crc_type;
      j.llr_scale = from.llr_scale;
      j.min_iter = from.min_iter;
      j.max_iter = from.max_iter;
      j.ofs_bank = from.ofs_bank;
      j.llr = from.llr;
      j.name = {from.name, " copy"};
      j.sb_addr = new_buffer();
      return j;
    endfunction

    task t_et_layer_without_enable();
      tb_job first[$];
      tb_job second[$];
      layer_setup();
      pair_disable(1);
      for (int i = 0; i < 6; i++) begin
        tb_job a = layer_job(1 + i % 2, i < 4 ? 16 : 4, i >= 4);
        tb_job b;
        a.ofs_bank = i % 2;
        if (i < 4) void'(layer_find(a, i));
        a.et_enable = 0;
        a.et_layer = 1;
        b = layer_copy(a);
        b.et_enable = 0;
        b.et_layer = 0;
        first.push_back(a);
        second.push_back(b);
      end
      sink.ready_pct = 50;
      foreach (first[i]) begin
        submit_and_send(first[i]);
        submit_and_send(second[i]);
      end
      wait_records();
      foreach (first[i]) begin
        tb_job a = first[i];
        tb_job b = second[i];
        int writes = sk_model_job_writes(a.handle);
        bit same = writes == sk_model_job_writes(b.handle) && a.writes_seen == b.writes_seen;
        for (int n = 0; n < writes && same; n++)
          for (int lane = 0; lane < a.zc && same; lane++)
            same = sk_model_job_write_lane(a.handle, n, lane) ==
                   sk_model_job_write_lane(b.handle, n, lane);
        tb_check(same, $sformatf("%s and %s APP writes differ", a.describe(), b.describe()));
        tb_check(a.record_raw[63:16] == b.record_raw[63:16] &&
                 a.record_raw[127:80] == b.record_raw[127:80] &&
                 a.record_raw[191:128] - a.record_raw[255:192] ==
                 b.record_raw[191:128] - b.record_raw[255:192],
                 $sformatf("%s and %s records differ: %h and %h", a.describe(), b.describe(),
                           a.record_raw, b.record_raw));
        tb_check(a.out_packet != null && b.out_packet != null &&
                 a.out_packet.data == b.out_packet.data,
                 $sformatf("%s and %s output packets differ", a.describe(), b.describe()));
        expect_stop(a, sk_model_job_iters(a.handle), sk_model_job_rows(a.handle) - 1,
                    a.record_status() >> (4 + FL_EARLY_TERM) & 1);
      end
    endtask

    task t_et_layer_random();
      int count = 20;
      int stops = 0;
      int status, iters, stop, rows;
      tb_job jobs[$];
      void'($value$plusargs("jobs=%d", count));
      host.dring_size = 32;
      host.init();
      load_table(0, "random");
      load_table(1, "uniform", rng.range(0, 3), 1, 1);
      for (int i = 0; i < count; i++) begin
        tb_job j;
        sink.ready_pct = rng.range(20, 100);
        source.gap_pct = rng.range(0, 30);
        if (rng.chance(30)) begin
          tb_job b;
          j = half_job(rng.range(1, 2), rng.chance(50) ? 4 : 8, rng.range(0, 1));
          b = partner(j);
          j.et_enable = rng.chance(70);
          j.et_layer = rng.chance(70);
          b.et_enable = rng.chance(70);
          b.et_layer = rng.chance(70);
          j.max_iter = rng.range(2, 8);
          b.max_iter = rng.range(2, 8);
          j.min_iter = rng.range(1, 3);
          b.min_iter = rng.range(1, 3);
          layer_noise(j, rng.range(1, 10), rng.range(1, 6), rng.range(10, 40));
          layer_noise(b, rng.range(1, 10), rng.range(1, 6), rng.range(10, 40));
          pair_submit(j);
          pair_submit(b);
          jobs.push_back(j);
          jobs.push_back(b);
          i++;
          continue;
        end
        // A share of rv-0 jobs whose noise is redrawn a few times on the
        // model until one stops inside an iteration, because random noise
        // alone leaves some seeds with too few such stops.
        if (rng.chance(40)) begin
          j = probed_stop_job(1);
          submit_and_send(j);
          jobs.push_back(j);
          continue;
        end
        j = random_job();
        j.et_enable = rng.chance(70);
        j.et_layer = rng.chance(70);
        j.max_iter = rng.range(1, 8);
        j.min_iter = rng.range(1, j.max_iter < 3 ? j.max_iter : 3);
        layer_noise(j, rng.range(1, 10), rng.range(1, 6), rng.range(10, 40));
        submit_and_send(j);
        jobs.push_back(j);
      end
      wait_records(400000);
      stops = inside_stops(jobs);

      // Random draws depend on timing, so a seed can come out with fewer
      // stops: probed rv-0 jobs top them up.
      for (int extra = 0; extra < 4 && stops < 2; extra++) begin
        tb_job j = probed_stop_job(0);
        tb_note($sformatf("%0d stops inside an iteration, %s added", stops, j.describe()));
        submit_and_send(j);
        jobs.push_back(j);
        wait_records(400000);
        stops = inside_stops(jobs);
      end
      tb_note($sformatf("%0d decodes stopped inside an iteration", stops));
      tb_check(stops >= 2, $sformatf("stimulus: %0d stops inside an iteration, expected 2", stops));
    endtask

    // An rv-0 job whose noise is redrawn on the model, up to 40 times, until
    // its decode stops inside an iteration. Without random_rows it uses all
    // rows of its graph.
    function tb_job probed_stop_job(bit random_rows);
      tb_job j;
      int    status, iters, stop, rows;
      j = layer_job(rng.range(1, 2), pick_zc(), random_rows ? rng.chance(50) : 1);
      j.ofs_bank = rng.range(0, 1);
      j.min_iter = rng.range(1, 3);
      j.max_iter = rng.range(j.min_iter + 1, 8);
      for (int t = 0; t < 40; t++) begin
        layer_noise(j, rng.range(1, 10), rng.range(1, 6), rng.range(10, 40));
        layer_probe(j, status, iters, stop, rows);
        if (early_stop(status) && stop < rows - 1) break;
      end
      return j;
    endfunction

    // recorded jobs with et_layer whose early stop came inside an iteration
    function int inside_stops(tb_job jobs[$]);
      int stops = 0;
      foreach (jobs[i])
        if (jobs[i].recorded && jobs[i].et_layer && early_stop(jobs[i].record_status()) &&
            jobs[i].record_stop() != sk_model_job_rows(jobs[i].handle) - 1)
          stops++;
      return stops;
    endfunction

    // pairs whose halves stop at different positions, in both orders
    task t_et_layer_pairs();
      tb_job firsts[$];
      tb_job seconds[$];
      int status, iters, stop, rows;
      layer_setup();
      for (int p = 0; p < 4; p++) begin
        tb_job lead = leader_job();
        tb_job a = half_job(1 + p % 2, 8);
        tb_job b = partner(a);
        int a_iters, a_stop;
        bit found = 0;
        pair_submit(lead);
        expect_alone(lead);
        a.et_enable = 1;
        a.et_layer = 1;
        a.max_iter = 8;
        b.et_enable = 1;
        b.et_layer = p < 3;
        b.max_iter = 8;
        for (int t = 0; t < 3000; t++) begin
          layer_noise(a, rng.range(1, 12), rng.range(1, 6), rng.range(10, 40));
          layer_probe(a, status, a_iters, a_stop, rows);
          if (early_stop(status) && a_iters > 1 && a_stop > 0 && a_stop < rows - 1) break;
        end
        tb_check(early_stop(status) && a_stop < rows - 1,
                 $sformatf("stimulus: %s found no stop inside an iteration", a.describe()));
        for (int t = 0; t < 3000 && !found; t++) begin
          layer_noise(b, rng.range(1, 12), rng.range(1, 6), rng.range(10, 40));
          layer_probe(b, status, iters, stop, rows);
          if (p == 3) found = (status & 15) == ST_DECODED;
          else if (!early_stop(status) || stop == a_stop) continue;
          else found = p == 0 ? (iters > a_iters || (iters == a_iters && stop > a_stop)) :
                                (iters < a_iters || (iters == a_iters && stop < a_stop));
        end
        tb_check(found, $sformatf("stimulus: no partner for %s stopping apart", a.describe()));
        pair_submit(a);
        pair_submit(b);
        expect_pair(a, b);
        firsts.push_back(a);
        seconds.push_back(b);
      end
      wait_records(400000);
      foreach (firsts[i]) begin
        tb_check(firsts[i].paired && seconds[i].paired,
                 $sformatf("%s and %s did not pair", firsts[i].describe(), seconds[i].describe()));
        if (i < 3)
          tb_check(firsts[i].record_stop() != seconds[i].record_stop(),
                   $sformatf("%s and %s stopped at the same position %0d", firsts[i].describe(),
                             seconds[i].describe(), firsts[i].record_stop()));
      end
    endtask

    // =========================================================================
    // Layer-level stops in pairs beside caps and skips
    // =========================================================================
    // two matching halves, both with layer termination
    function void mix_pair(int bg, bit short_rows, output tb_job a, output tb_job b);
      a = half_job(bg, 8);
      if (short_rows) a.e = (bg == 1 ? 24 : 12) * a.zc;
      b = partner(a);
      b.qm = a.qm;
      b.llr_scale = a.llr_scale;
      a.min_iter = 1;
      b.min_iter = 1;
      a.max_iter = 8;
      b.max_iter = 8;
      a.et_enable = 1;
      b.et_enable = 1;
      a.et_layer = 1;
      b.et_layer = 1;
      a.name = short_rows ? "mix R 4" : "mix";
      b.name = short_rows ? "mix partner R 4" : "mix partner";
    endfunction

    // noise drawn until the model stops the job on the test before position
    // R - 1 of an iteration from low to high
    function bit mix_inside(tb_job j, int low, int high, output int iters, output int stop);
      int status, rows;
      for (int t = 0; t < 3000; t++) begin
        layer_noise(j, rng.range(1, 12), rng.range(1, 6), rng.range(10, 40));
        layer_probe(j, status, iters, stop, rows);
        if (early_stop(status) && stop < rows - 1 && iters >= low && iters <= high) return 1;
      end
      return 0;
    endfunction

    // Magnitudes of the first job's LLRs moved at random, signs kept, until
    // the model stops the second job at the same iteration and position.
    function bit mix_twin(tb_job from, tb_job j, int iters, int stop);
      int status, j_iters, j_stop, rows;
      for (int t = 0; t < 3000; t++) begin
        int moved = 0;
        j.llr = from.llr;
        foreach (j.llr[i]) begin
          int v = j.llr[i];
          int m = (v < 0 ? -v : v) + rng.range(-4, 4);
          if (!rng.chance(40)) continue;
          if (m < 1) m = 1;
          if (m > 60) m = 60;
          if ((v < 0 ? -m : m) != v) moved++;
          j.llr[i] = byte'(v < 0 ? -m : m);
        end
        if (moved == 0) continue;
        layer_probe(j, status, j_iters, j_stop, rows);
        if (early_stop(status) && j_iters == iters && j_stop == stop) return 1;
      end
      return 0;
    endfunction

    // heavy noise, no clean window before the boundary of the cap
    function bit mix_unconfirmed(tb_job j);
      int status, iters, stop, rows;
      for (int t = 0; t < 300; t++) begin
        layer_noise(j, rng.range(15, 30), 1, rng.range(10, 40));
        layer_probe(j, status, iters, stop, rows);
        if ((status & 15) == ST_DECODED && status[4+FL_NOT_CONFIRMED] &&
            !status[4+FL_EARLY_TERM] && iters == j.max_iter && stop == rows - 1)
          return 1;
      end
      return 0;
    endfunction

    // Counter first at R after position R - 1 of an iteration later than
    // after, and the cap then set to that iteration.
    function bit mix_clean_cap(tb_job j, int after);
      int status, iters, stop, rows;
      for (int t = 0; t < 3000; t++) begin
        j.max_iter = 8;
        layer_noise(j, rng.range(1, 12), rng.range(1, 6), rng.range(10, 40));
        layer_probe(j, status, iters, stop, rows);
        if (!early_stop(status) || stop != rows - 1 || iters <= after) continue;
        j.max_iter = iters;
        layer_probe(j, status, iters, stop, rows);
        if ((status & 15) == ST_DECODED && !status[4+FL_NOT_CONFIRMED] &&
            !status[4+FL_EARLY_TERM] && iters == j.max_iter && stop == rows - 1)
          return 1;
      end
      return 0;
    endfunction

    // a deadline past at any start, so the minimum iterations never fit
    function bit mix_skip(tb_job j);
      int status, iters, stop, rows;
      j.deadline = 100;
      layer_probe(j, status, iters, stop, rows);
      return (status & 15) == ST_DEADLINE && iters == 0 && stop == 0;
    endfunction

    function void mix_expect(tb_job j, int code, int iters, int stop, bit early,
                             bit unconfirmed);
      int status = j.record_status();
      tb_check(j.recorded && (status & 15) == code && j.record_iters() == iters &&
               j.record_stop() == stop && status[4+FL_EARLY_TERM] == early &&
               status[4+FL_NOT_CONFIRMED] == unconfirmed && !status[4+FL_CAPPED],
               $sformatf("%s record status %h iterations %0d stop_pos %0d, expected code %0d iterations %0d stop_pos %0d EARLY_TERM %0b NOT_CONFIRMED %0b CAPPED 0",
                         j.describe(), status, j.record_iters(), j.record_stop(), code, iters,
                         stop, early, unconfirmed));
    endfunction

    // finish cycle from the record and the published W table, t_s when skipped
    function longint mix_finish(tb_job j, longint start);
      if ((j.record_status() & 15) != ST_DECODED) return start;
      return start + sb.finish_time(j, j.record_iters(), j.record_stop());
    endfunction

    // Hand-on of a pair: A at its own finish, B not before A, and the next
    // decode start not before the later finish.
    function void mix_handon(tb_job a, tb_job b, tb_job next, int relation);
      longint start = timer.cycle_of(a.record_t_start, sys.cycle);
      longint a_finish = mix_finish(a, start);
      longint b_finish = mix_finish(b, start);
      longint later = a_finish > b_finish ? a_finish : b_finish;
      longint a_response = record_response(a);
      longint b_response = record_response(b);
      bit     a_sent = (a.record_status() & 15) == ST_DECODED;
      bit     b_sent = (b.record_status() & 15) == ST_DECODED;
      string  names = $sformatf("pair of %s and %s", a.describe(), b.describe());
      longint slack = 500;
      tb_note($sformatf("%s: start %0d, iterations %0d and %0d, stop_pos %0d and %0d, finishes %0d and %0d, TLAST %0d and %0d, record responses %0d and %0d, next start %0d",
                        names, start, a.record_iters(), b.record_iters(), a.record_stop(),
                        b.record_stop(), a_finish, b_finish, a.tlast_cycle, b.tlast_cycle,
                        a_response, b_response, next.decode_cycle));
      tb_check(a.recorded && b.recorded && a.paired && b.paired && a.partner == b,
               $sformatf("%s did not pair", names));
      tb_check(start >= 0 && a.record_t_start == b.record_t_start,
               $sformatf("%s: t_start %0d and %0d", names, a.record_t_start, b.record_t_start));

      // the finish order each case was built for
      case (relation)
        0: tb_check(a_finish == b_finish,
                    $sformatf("%s: finishes %0d and %0d, expected the same", names, a_finish,
                              b_finish));
        1: tb_check(a_finish < b_finish,
                    $sformatf("%s: finishes %0d and %0d, expected A first", names, a_finish,
                              b_finish));
        default: tb_check(b_finish < a_finish,
                          $sformatf("%s: finishes %0d and %0d, expected B first", names,
                                    a_finish, b_finish));
      endcase

      // each job handed on in job order, not before its own finish
      tb_check(a_response > a_finish && b_response > b_finish && b_response > a_response,
               $sformatf("%s: record responses %0d and %0d, finishes %0d and %0d", names,
                         a_response, b_response, a_finish, b_finish));
      tb_check(a_sent == (a.tlast_cycle >= 0) && b_sent == (b.tlast_cycle >= 0),
               $sformatf("%s: TLAST %0d and %0d with codes %0d and %0d", names, a.tlast_cycle,
                         b.tlast_cycle, a.record_status() & 15, b.record_status() & 15));
      if (a_sent)
        tb_check(a.tlast_cycle > a_finish,
                 $sformatf("%s: A TLAST in cycle %0d, finish %0d", names, a.tlast_cycle, a_finish));
      if (b_sent)
        tb_check(b.tlast_cycle > b_finish && (!a_sent || b.tlast_cycle > a.tlast_cycle),
                 $sformatf("%s: B TLAST in cycle %0d, finish %0d, A TLAST %0d", names,
                           b.tlast_cycle, b_finish, a.tlast_cycle));

      // B finishing first waits for A
      if (b_finish <= a_finish)
        tb_check(b_response > a_finish && (!b_sent || b.tlast_cycle > a_finish),
                 $sformatf("%s: B record response %0d, TLAST %0d, before A's finish %0d", names,
                           b_response, b.tlast_cycle, a_finish));

      // A finishing well before B leaves while B decodes. With the sink
      // always ready, a packet of three beats and its record response come
      // well within the slack.
      if (b_finish - a_finish >= slack)
        tb_check(a_response < b_finish && (!a_sent || a.tlast_cycle < b_finish),
                 $sformatf("%s: A record response %0d, TLAST %0d, not before B's finish %0d",
                           names, a_response, a.tlast_cycle, b_finish));

      // the decode of the pair ends with the later finish
      tb_check(next.decode_cycle >= later,
               $sformatf("%s: next decode start in cycle %0d, before the later finish %0d",
                         names, next.decode_cycle, later));
    endfunction

    // Each pair stands behind a leader, and a last leader follows the last
    // pair. relation: 0 same finish, 1 A first, 2 B first.
    task t_et_layer_pair_mix();
      tb_job  firsts[$];
      tb_job  seconds[$];
      tb_job  leads[$];
      int     relations[$];
      tb_job  jobs[$];
      int     codes[$];
      int     want_iters[$];
      int     want_stops[$];
      bit     want_early[$];
      bit     want_unconfirmed[$];
      layer_setup();
      sink.ready_pct = 100;

      // both halves stop after the same position of the same iteration
      for (int p = 0; p < 3; p++) begin
        tb_job a, b;
        int iters, stop;
        mix_pair(1 + p % 2, p == 2, a, b);
        tb_check(mix_inside(a, 2, 8, iters, stop),
                 $sformatf("stimulus: %s found no stop inside an iteration", a.describe()));
        tb_check(mix_twin(a, b, iters, stop),
                 $sformatf("stimulus: %s found no noise stopping after iteration %0d position %0d",
                           b.describe(), iters, stop));
        firsts.push_back(a);
        seconds.push_back(b);
        relations.push_back(0);
        for (int k = 0; k < 2; k++) begin
          jobs.push_back(k == 0 ? a : b);
          codes.push_back(ST_DECODED);
          want_iters.push_back(iters);
          want_stops.push_back(stop);
          want_early.push_back(1);
          want_unconfirmed.push_back(0);
        end
      end

      // One half stops inside an iteration, the other runs to its cap, not
      // confirmed or with its counter at R only at the cap's boundary. Even
      // cases stop A, odd cases stop B. The counter rarely reaches R first
      // after the last of 46 rows, so the clean caps run at R = 4.
      for (int p = 0; p < 4; p++) begin
        tb_job a, b, early, capped;
        int iters, stop;
        bit clean = p >= 2;
        mix_pair(1 + (p + p / 2) % 2, clean, a, b);
        early = p % 2 == 0 ? a : b;
        capped = p % 2 == 0 ? b : a;
        tb_check(mix_inside(early, 2, 4, iters, stop),
                 $sformatf("stimulus: %s found no stop inside iterations 2 to 4",
                           early.describe()));
        if (clean)
          tb_check(mix_clean_cap(capped, iters),
                   $sformatf("stimulus: %s found no cap after iteration %0d with the counter at R",
                             capped.describe(), iters));
        else
          tb_check(mix_unconfirmed(capped),
                   $sformatf("stimulus: %s always found a clean window", capped.describe()));
        firsts.push_back(a);
        seconds.push_back(b);
        relations.push_back(p % 2 == 0 ? 1 : 2);
        jobs.push_back(early);
        codes.push_back(ST_DECODED);
        want_iters.push_back(iters);
        want_stops.push_back(stop);
        want_early.push_back(1);
        want_unconfirmed.push_back(0);
        jobs.push_back(capped);
        codes.push_back(ST_DECODED);
        want_iters.push_back(capped.max_iter);
        want_stops.push_back(-1);
        want_early.push_back(0);
        want_unconfirmed.push_back(!clean);
      end

      // one half skipped by the deadline scheduler, the other stopping inside
      // an iteration; A skipped first, then B
      for (int p = 0; p < 2; p++) begin
        tb_job a, b, skipped, decoded;
        int iters, stop;
        mix_pair(1 + p, 0, a, b);
        skipped = p == 0 ? a : b;
        decoded = p == 0 ? b : a;
        tb_check(mix_inside(decoded, 2, 8, iters, stop),
                 $sformatf("stimulus: %s found no stop inside an iteration", decoded.describe()));
        tb_check(mix_skip(skipped),
                 $sformatf("stimulus: %s not skipped on the model", skipped.describe()));
        firsts.push_back(a);
        seconds.push_back(b);
        relations.push_back(p == 0 ? 1 : 2);
        jobs.push_back(skipped);
        codes.push_back(ST_DEADLINE);
        want_iters.push_back(0);
        want_stops.push_back(0);
        want_early.push_back(0);
        want_unconfirmed.push_back(0);
        jobs.push_back(decoded);
        codes.push_back(ST_DECODED);
        want_iters.push_back(iters);
        want_stops.push_back(stop);
        want_early.push_back(1);
        want_unconfirmed.push_back(0);
      end

      foreach (firsts[p]) begin
        tb_job lead = leader_job();
        pair_submit(lead);
        expect_alone(lead);
        leads.push_back(lead);
        pair_submit(firsts[p]);
        pair_submit(seconds[p]);
        expect_pair(firsts[p], seconds[p]);
      end
      leads.push_back(leader_job());
      pair_submit(leads[$]);
      expect_alone(leads[$]);
      wait_records(400000);

      foreach (jobs[i])
        mix_expect(jobs[i], codes[i], want_iters[i],
                   want_stops[i] < 0 ? sk_model_job_rows(jobs[i].handle) - 1 : want_stops[i],
                   want_early[i], want_unconfirmed[i]);
      foreach (firsts[p]) mix_handon(firsts[p], seconds[p], leads[p+1], relations[p]);
    endtask

    // =========================================================================
    // Layer-level termination: window, time load, deadline
    // =========================================================================
    // decode times from the published terms, T_START + I * P + T_TAIL, and
    // T_START + (k - 1) * P + W(b) + 1 for an end after position b
    function int layer_time(int bg, int rows, int iters);
      return sk_model_t_start() + iters * sk_model_period(bg - 1, rows) +
             sk_model_tail(bg - 1, rows);
    endfunction

    function int layer_stop_time(int bg, int rows, int iters, int position);
      return sb.stop_time(bg - 1, rows, iters, position);
    endfunction

    // every record field that depends on how far the job went
    function void expect_layer_record(tb_job j, int status, int iters, int cap, int position,
                                      longint unsigned finish);
      tb_check(j.recorded && j.record_status() == status && j.record_iters() == iters &&
               int'(j.record_raw[45:40]) == cap && j.record_stop() == position &&
               j.record_raw[255:192] == finish,
               $sformatf("%s record status %h iterations %0d cap %0d stop_pos %0d t_finish %0d, expected %h %0d %0d %0d %0d",
                         j.describe(), j.record_status(), j.record_iters(), j.record_raw[45:40],
                         j.record_stop(), j.record_raw[255:192], status, iters, cap, position,
                         finish));
    endfunction

    // Noise drawn until the model stops the job after a position from low to
    // high, below R - 1, of an iteration after max(1, min_iter). The counter
    // then reached R first at that row, so the window began at position b + 1
    // of the iteration before, whose row b was not clean. The probe with
    // et_layer 0 must therefore run past that earlier iteration.
    function bit window_find(tb_job j, int low, int high, output int iters, output int position);
      int status, rows, level_status, level_iters, level_stop;
      for (int t = 0; t < 3000; t++) begin
        layer_noise(j, rng.range(1, 12), rng.range(1, 6), rng.range(10, 40));
        layer_probe(j, status, iters, position, rows);
        if (!early_stop(status) || iters < 2 || iters <= j.min_iter) continue;
        if (position < low || position > high || position >= rows - 1) continue;
        j.et_layer = 0;
        layer_probe(j, level_status, level_iters, level_stop, rows);
        j.et_layer = 1;
        if ((level_status & 15) != ST_DECODED || level_iters < iters) continue;
        tb_note($sformatf("%s window from position %0d of iteration %0d to position %0d of iteration %0d, R %0d, iteration-level end %0d",
                          j.describe(), position + 1, iters - 1, position, iters, rows,
                          level_iters));
        return 1;
      end
      tb_error($sformatf("stimulus: no window found for %s ending at a position from %0d to %0d",
                         j.describe(), low, high));
      return 0;
    endfunction

    task t_et_layer_window();
      tb_job jobs[$];
      int want_iters[$];
      int want_stop[$];
      int low[4] = '{0, 2, 1, 1};
      int high[4] = '{0, 2, 99, 99};
      layer_setup();
      for (int bg = 1; bg <= 2; bg++) begin
        for (int n = 0; n < 4; n++) begin
          tb_job j = layer_job(bg, n < 2 ? 16 : 4, n >= 2);
          int iters, position;
          j.min_iter = n == 3 ? 2 : 1;
          if (!window_find(j, low[n], high[n], iters, position)) continue;
          jobs.push_back(j);
          want_iters.push_back(iters);
          want_stop.push_back(position);
        end
      end
      foreach (jobs[i]) begin
        sink.ready_pct = rng.range(40, 100);
        submit_and_send(jobs[i]);
      end
      wait_records();
      foreach (jobs[i]) begin
        tb_job j = jobs[i];
        int rows = sk_model_job_rows(j.handle);
        longint unsigned start = j.record_raw[191:128];
        int stop_time = layer_stop_time(j.bg, rows, want_iters[i], want_stop[i]);
        expect_layer_record(j, ST_DECODED | 1 << (4 + FL_EARLY_TERM), want_iters[i], j.max_iter,
                            want_stop[i], start + stop_time);
        tb_check(stop_time < layer_time(j.bg, rows, want_iters[i]),
                 $sformatf("%s T(bg, R, %0d, %0d) = %0d not before the boundary", j.describe(),
                           want_iters[i], want_stop[i], stop_time));
      end
    endtask

    // Noise drawn until the model stops the job on the layer test in an
    // iteration from first to 6, before its position R - 1 if before_last is set
    function bit layer_late_find(tb_job j, int first, bit before_last, output int iters,
                                 output int position, output int rows);
      int status;
      for (int t = 0; t < 3000; t++) begin
        layer_noise(j, rng.range(1, 12), rng.range(1, 6), rng.range(10, 40));
        layer_probe(j, status, iters, position, rows);
        if (early_stop(status) && iters >= first && iters <= 6 && (!before_last || position < rows - 1))
          return 1;
      end
      tb_error($sformatf("stimulus: no noise found that stops %s in iteration %0d or later",
                         j.describe(), first));
      return 0;
    endfunction

    // Starts a layer job with a far deadline and, in the middle of iteration
    // check_iter, loads the time so that the boundary check after check_iter
    // sees time + 2 + P at the deadline plus margin, or, with past set, at
    // 1,000 past the deadline plus 2 + P. A margin of -10 lets the decode run
    // on, one of 10 ends it at that boundary.
    task time_load_run(tb_job j, int rows, int check_iter, longint margin, bit past,
                       output longint start, output longint load_cycle,
                       output longint unsigned loaded);
      int period = sk_model_period(j.bg - 1, rows);
      longint boundary;
      j.deadline = timer.time_at(sys.cycle) + 500000;
      submit_and_send(j);
      wait_decoding(j, start);
      load_cycle = start + sk_model_t_start() + (check_iter - 1) * period + period / 2;
      boundary = start + layer_time(j.bg, rows, check_iter) - 2;
      loaded = past ? j.deadline + 1000 :
               j.deadline + margin - 2 - period - longint'(boundary - load_cycle - 1);
      tb_check(load_cycle > sys.cycle + 2,
               $sformatf("stimulus: time load for %s in cycle %0d, already cycle %0d",
                         j.describe(), load_cycle, sys.cycle));
      timer.request_load(load_cycle, loaded);
      while (sys.cycle <= load_cycle + 1) @(posedge sys.clk);
      check_time_load(load_cycle, start, start + layer_time(j.bg, rows, j.max_iter));
      wait_records();
    endtask

    // A job that passes the check after iteration k - 1 and stops inside k,
    // and jobs that the check after k - 1 ends before their layer stop in
    // iteration k, late after a load past the deadline and in time without
    task t_et_layer_time_load();
      string kinds[5] = '{"pass", "end", "end late", "pass", "end late"};
      layer_setup();
      for (int bg = 1; bg <= 2; bg++) begin
        for (int n = 0; n < 5; n++) begin
          tb_job j = layer_job(bg, n >= 3 ? 16 : 4, n < 3);
          int iters, position, rows, check_iter, status;
          longint start, load_cycle;
          longint unsigned loaded, finish;
          bit late = kinds[n] == "end late";
          if (kinds[n] == "pass") begin
            if (!layer_late_find(j, n >= 3 ? 3 : 2, 1, iters, position, rows)) continue;
            check_iter = iters - 1;
            time_load_run(j, rows, check_iter, -10, 0, start, load_cycle, loaded);
            finish = loaded + longint'(start + layer_stop_time(bg, rows, iters, position) -
                                       load_cycle - 1);
            tb_check(finish <= j.deadline,
                     $sformatf("stimulus: %s finish time %0d past its deadline %0d", j.describe(),
                               finish, j.deadline));
            status = ST_DECODED | 1 << (4 + FL_EARLY_TERM);
            expect_layer_record(j, status, iters, j.max_iter, position, finish);
            continue;
          end

          if (!layer_late_find(j, 3, 0, iters, position, rows)) continue;
          check_iter = iters - 1;
          time_load_run(j, rows, check_iter, 10, late, start, load_cycle, loaded);
          finish = loaded + longint'(start + layer_time(bg, rows, check_iter) - load_cycle - 1);
          tb_check((finish > j.deadline) == late,
                   $sformatf("stimulus: %s finish time %0d, deadline %0d, meant LATE %0b",
                             j.describe(), finish, j.deadline, late));
          status = ST_DECODED | 1 << (4 + FL_NOT_CONFIRMED) | (late ? 1 << (4 + FL_LATE) : 0);
          expect_layer_record(j, status, check_iter, j.max_iter, rows - 1, finish);
        end
      end
    endtask

    // Submits the job with a deadline that fits the given iteration count
    // when the decode starts as many cycles after this call as the decode of
    // the job before did, waits for its record and takes its start delay.
    // Every memory latency is fixed, so the delay repeats.
    task deadline_run(tb_job j, int rows, int fits, inout longint delay);
      longint here = sys.cycle;
      int period = sk_model_period(j.bg - 1, rows);
      if (fits > 0)
        j.deadline = timer.time_at(here) + delay + layer_time(j.bg, rows, fits) + period / 2;
      submit_and_send(j);
      wait_records();
      if (j.recorded && j.record_raw[191:128] != 0)
        delay = timer.cycle_of(j.record_raw[191:128], sys.cycle) - here;
    endtask

    // cap of the Interface Specification, section 11, from the record's t_start
    function int spec_cap(tb_job j, int rows);
      longint unsigned tau = j.record_raw[191:128];
      for (int i = j.max_iter; i >= 1; i--)
        if (tau + layer_time(j.bg, rows, i) <= j.deadline) return i;
      return 0;
    endfunction

    // Delays are kept per shape, index 0 for all rows at Zc 4 and 1 for
    // R = 4 at Zc 16, because the packet length sets the decode start.
    task t_et_layer_deadline_skip();
      int status, iters, position, rows;
      layer_setup();
      dram.lat_min = 80;
      dram.lat_max = 80;
      dram.ready_pct = 100;
      dram.gap_pct = 0;
      source.gap_pct = 0;
      sink.ready_pct = 100;
      for (int bg = 1; bg <= 2; bg++) begin
        longint delay[2] = '{0, 0};
        tb_job skipped[$];
        int skip_rows[$];

        // start delay of each shape, no deadline
        for (int shape = 0; shape < 2; shape++) begin
          tb_job j = layer_job(bg, shape == 0 ? 4 : 16, shape == 0);
          layer_probe(j, status, iters, position, rows);
          deadline_run(j, rows, 0, delay[shape]);
          tb_note($sformatf("%s decode start %0d cycles after its submission", j.describe(),
                            delay[shape]));
          tb_check(j.recorded && (j.record_status() & 15) == ST_DECODED && delay[shape] > 0,
                   $sformatf("stimulus: %s not decoded", j.describe()));
        end

        // min_iter 3 with two iterations in the deadline, on a clean codeword
        // that the layer test would end at the boundary of iteration 3
        begin
          tb_job j = layer_job(bg, 4, 1);
          clean_codeword(j);
          j.min_iter = 3;
          layer_probe(j, status, iters, position, rows);
          tb_check(early_stop(status) && iters == 3 && position == rows - 1,
                   $sformatf("stimulus: %s without a deadline ended in iteration %0d position %0d",
                             j.describe(), iters, position));
          deadline_run(j, rows, 2, delay[0]);
          skipped.push_back(j);
          skip_rows.push_back(rows);
        end

        // a deadline before the start, min_iter 1, R = 4
        begin
          tb_job j = layer_job(bg, 16, 0);
          j.deadline = 100;
          layer_probe(j, status, iters, position, rows);
          deadline_run(j, rows, 0, delay[1]);
          skipped.push_back(j);
          skip_rows.push_back(rows);
        end

        foreach (skipped[i]) begin
          tb_job j = skipped[i];
          int cap = spec_cap(j, skip_rows[i]);
          tb_check(cap < j.min_iter && (j.deadline == 100 || cap >= 1) &&
                   sk_model_job_cap(j.handle) == cap,
                   $sformatf("stimulus: %s cap %0d (model %0d), min_iter %0d", j.describe(), cap,
                             sk_model_job_cap(j.handle), j.min_iter));
          expect_layer_record(j, ST_DEADLINE, 0, cap, 0, j.record_raw[191:128]);
          tb_check(int'(j.record_raw[53:48]) == skip_rows[i],
                   $sformatf("%s record rows %0d, expected %0d", j.describe(), j.record_raw[53:48],
                             skip_rows[i]));
          tb_check(j.writes_seen == 0 && j.out_packet == null,
                   $sformatf("%s skipped, but %0d APP writes and %s output packet", j.describe(),
                             j.writes_seen, j.out_packet == null ? "no" : "an"));
        end

        // capped at the iteration of a stop inside it, on both shapes
        for (int shape = 0; shape < 2; shape++) begin
          tb_job j = layer_job(bg, shape == 0 ? 4 : 16, shape == 0);
          bit hit = 0;
          if (!layer_late_find(j, 2, 1, iters, position, rows)) continue;
          for (int attempt = 0; attempt < 3 && !hit; attempt++) begin
            tb_job run = attempt == 0 ? j : layer_copy(j);
            run.et_enable = 1;
            run.et_layer = 1;
            deadline_run(run, rows, iters, delay[shape]);
            if (!run.recorded || sk_model_job_cap(run.handle) != iters) begin
              tb_note($sformatf("%s cap %0d, wanted %0d", run.describe(),
                                sk_model_job_cap(run.handle), iters));
              continue;
            end
            hit = 1;
            expect_layer_record(run, ST_DECODED | 1 << (4 + FL_CAPPED) | 1 << (4 + FL_EARLY_TERM),
                                iters, iters, position,
                                run.record_raw[191:128] +
                                layer_stop_time(bg, rows, iters, position));
          end
          tb_check(hit, $sformatf("stimulus: %s never capped at iteration %0d", j.describe(),
                                  iters));
        end
      end
    endtask

    // =========================================================================
    // Layer-level stops on every lifting size
    // =========================================================================
    // set by all_zc_layer, so the all_zc transmissions draw the same numbers
    // and then take et_enable 1 and et_layer 1
    bit all_zc_layer = 0;

    // Most all_zc transmissions never converge, so a new-data codeword job
    // is drawn again, up to 20 times, until the model stops it inside an
    // iteration.
    function void all_zc_layer_redraw(tb_job j);
      int status, iters, stop, rows;
      for (int t = 0; t < 20; t++) begin
        layer_probe(j, status, iters, stop, rows);
        if (early_stop(status) && stop < rows - 1) return;
        all_zc_transmission(j, 1);
      end
    endfunction

    task t_all_zc_layer();
      int stops_inside = 0;
      int stops_at_boundary = 0;
      all_zc_layer = 1;
      t_all_zc();
      foreach (sb.finished[i]) begin
        tb_job j = sb.finished[i];
        tb_check(j.et_enable && j.et_layer,
                 $sformatf("stimulus: %s without et_enable and et_layer", j.describe()));
        if (!early_stop(j.record_status())) continue;
        if (j.record_stop() < sk_model_job_rows(j.handle) - 1) stops_inside++;
        else stops_at_boundary++;
      end
      tb_note($sformatf("ALL_ZC_LAYER %0d stops inside an iteration, %0d at a boundary", stops_inside,
                        stops_at_boundary));
      tb_check(stops_inside > 0, "stimulus: no decode stopped inside an iteration");
    endtask

    // =========================================================================
    // Termination test at the boundary a time load ends
    // =========================================================================
    // Noise drawn until the model, without a time load, stops the job on the
    // test after position R - 1 of an iteration from first to 6
    function bit boundary_stop_find(tb_job j, int first, output int iters, output int rows);
      int status, position;
      for (int t = 0; t < 3000; t++) begin
        layer_noise(j, rng.range(1, 12), rng.range(1, 6), rng.range(10, 40));
        layer_probe(j, status, iters, position, rows);
        if (early_stop(status) && iters >= first && iters <= 6 && position == rows - 1) return 1;
      end
      tb_error($sformatf("stimulus: no noise found that stops %s at the boundary of iteration %0d or later",
                         j.describe(), first));
      return 0;
    endfunction

    // The boundary check after iteration k ends the decode where the test
    // passes as well, so EARLY_TERM is set as for a stop on the test alone.
    // The contrast job passes the test one iteration after the check ends it.
    task t_et_time_load_test_pass();
      string kinds[4] = '{"pass", "pass late", "deferred", "one later"};
      layer_setup();
      for (int layer = 0; layer <= 1; layer++) begin
        for (int bg = 1; bg <= 2; bg++) begin
          for (int n = 0; n < 4; n++) begin
            bit all_rows = kinds[n] == "pass" || kinds[n] == "one later";
            tb_job j = layer_job(bg, all_rows ? 4 : 16, all_rows);
            int iters, position, rows, status, check_iter, limit;
            longint start, load_cycle;
            longint unsigned loaded, finish;
            bit late = kinds[n] == "pass late";
            bit later = kinds[n] == "one later";
            j.et_layer = layer;
            j.name = {j.name, " ", kinds[n], layer ? " et_layer 1" : " et_layer 0"};

            // end on the test without a time load
            if (kinds[n] == "deferred") begin
              clean_codeword(j);
              j.min_iter = 3;
              layer_probe(j, status, iters, position, rows);
              if (!early_stop(status) || iters != 3 || position != rows - 1) begin
                tb_error($sformatf("stimulus: %s without a time load ended in iteration %0d position %0d, status %h",
                                   j.describe(), iters, position, status));
                continue;
              end
            end else if (!boundary_stop_find(j, later ? 3 : 2, iters, rows)) begin
              continue;
            end
            check_iter = later ? iters - 1 : iters;
            tb_note($sformatf("%s stops on the test after iteration %0d, R %0d, check ends it after %0d",
                              j.describe(), iters, rows, check_iter));

            // end on the boundary check after check_iter
            time_load_run(j, rows, check_iter, 10, late, start, load_cycle, loaded);
            finish = loaded + longint'(start + layer_time(bg, rows, check_iter) - load_cycle - 1);
            limit = sb.iteration_limit(j, j.record_raw[191:128]);
            tb_check(limit == check_iter && check_iter < j.max_iter &&
                     (finish > j.deadline) == late,
                     $sformatf("stimulus: %s iteration limit %0d, meant %0d below cap %0d, finish time %0d, deadline %0d, meant LATE %0b",
                               j.describe(), limit, check_iter, j.max_iter, finish, j.deadline,
                               late));
            status = ST_DECODED | (late ? 1 << (4 + FL_LATE) : 0) |
                     (later ? 1 << (4 + FL_NOT_CONFIRMED) : 1 << (4 + FL_EARLY_TERM));
            expect_layer_record(j, status, check_iter, j.max_iter, rows - 1, finish);
          end
        end
      end
    endtask

    // =========================================================================
    // Time load with the test passing at the boundary of the cap
    // =========================================================================
    // Submits the job with a deadline that fits cap iterations when the decode
    // starts delay cycles after this call, and, unless check_iter is 0, loads
    // the time in the middle of iteration check_iter as time_load_run does.
    // Returns 0 without a load when the cap at the actual start is another.
    task cap_load_run(tb_job j, int rows, int cap, longint delay, int check_iter,
                      longint margin, bit past, output longint start,
                      output longint load_cycle, output longint unsigned loaded,
                      output bit hit);
      int period = sk_model_period(j.bg - 1, rows);
      longint here = sys.cycle;
      longint boundary;
      longint unsigned tau;
      int cap_seen = 0;
      j.deadline = timer.time_at(here) + delay + layer_time(j.bg, rows, cap) + period / 2;
      submit_and_send(j);
      wait_decoding(j, start);
      load_cycle = -1;
      loaded = 0;
      tau = timer.time_at(start);
      for (int i = j.max_iter; i >= 1 && cap_seen == 0; i--)
        if (tau + layer_time(j.bg, rows, i) <= j.deadline) cap_seen = i;
      hit = cap_seen == cap;
      if (!hit) begin
        tb_note($sformatf("%s cap %0d at its start %0d cycles after submission, wanted %0d",
                          j.describe(), cap_seen, start - here, cap));
        wait_records();
        return;
      end
      if (check_iter > 0) begin
        load_cycle = start + sk_model_t_start() + (check_iter - 1) * period + period / 2;
        boundary = start + layer_time(j.bg, rows, check_iter) - 2;
        loaded = past ? j.deadline + 1000 :
                 j.deadline + margin - 2 - period - longint'(boundary - load_cycle - 1);
        tb_check(load_cycle > sys.cycle + 2,
                 $sformatf("stimulus: time load for %s in cycle %0d, already cycle %0d",
                           j.describe(), load_cycle, sys.cycle));
        timer.request_load(load_cycle, loaded);
        while (sys.cycle <= load_cycle + 1) @(posedge sys.clk);
        check_time_load(load_cycle, start, start + layer_time(j.bg, rows, j.max_iter));
      end
      wait_records();
    endtask

    // A job that passes the test first at the boundary of its cap I, with a
    // time load before the check after I - 1 that this check passes, and with
    // a load inside iteration I that makes the finish late. Either way the
    // check after I, were it made, would end the decode, but the cap ends it
    // there first, so EARLY_TERM stays clear. The contrasts are the job
    // without a load, and the job with cap I + 1 that the check after I ends.
    task t_et_time_load_at_cap();
      string kinds[4] = '{"no load", "load", "load late", "cap above"};
      layer_setup();
      dram.lat_min = 80;
      dram.lat_max = 80;
      dram.ready_pct = 100;
      dram.gap_pct = 0;
      source.gap_pct = 0;
      sink.ready_pct = 100;
      for (int layer = 0; layer <= 1; layer++) begin
        for (int bg = 1; bg <= 2; bg++) begin
          tb_job j = layer_job(bg, 4, 1);
          int iters, rows, period, status;
          longint delay = 0;
          j.et_layer = layer;
          if (!boundary_stop_find(j, 2, iters, rows)) continue;
          period = sk_model_period(bg - 1, rows);
          tb_note($sformatf("%s et_layer %0d stops on the test after iteration %0d, R %0d",
                            j.describe(), layer, iters, rows));

          // start delay, no deadline
          begin
            tb_job probe = layer_copy(j);
            probe.et_enable = 1;
            probe.et_layer = layer;
            deadline_run(probe, rows, 0, delay);
            tb_check(probe.recorded && (probe.record_status() & 15) == ST_DECODED && delay > 0,
                     $sformatf("stimulus: %s not decoded", probe.describe()));
          end

          foreach (kinds[n]) begin
            bit above = kinds[n] == "cap above";
            bit late = kinds[n] == "load late";
            int cap = above ? iters + 1 : iters;
            int check_iter = kinds[n] == "load" ? iters - 1 : (n == 0 ? 0 : iters);
            bit hit = 0;
            tb_job run;
            longint start, load_cycle;
            longint unsigned loaded, finish;
            for (int attempt = 0; attempt < 3 && !hit; attempt++) begin
              run = layer_copy(j);
              run.et_enable = 1;
              run.et_layer = layer;
              run.name = {j.name, " ", kinds[n], layer ? " et_layer 1" : " et_layer 0"};
              cap_load_run(run, rows, cap, delay, check_iter, above ? 10 : -10, late, start,
                           load_cycle, loaded, hit);
            end
            if (!hit) begin
              tb_error($sformatf("stimulus: %s never capped at iteration %0d", run.describe(),
                                 cap));
              continue;
            end

            // the check after iteration I fails, after I - 1 it passes
            finish = check_iter == 0 ? timer.time_at(start) + layer_time(bg, rows, iters) :
                     loaded + longint'(start + layer_time(bg, rows, iters) - load_cycle - 1);
            if (check_iter > 0) begin
              longint unsigned at_end = timer.time_at(start + layer_time(bg, rows, iters) - 2);
              longint unsigned earlier = timer.time_at(start + layer_time(bg, rows, iters - 1) - 2);
              tb_check(at_end + 2 + period > run.deadline &&
                       (check_iter < iters || earlier + 2 + period <= run.deadline) &&
                       (finish > run.deadline) == late,
                       $sformatf("stimulus: %s checks after iterations %0d and %0d see %0d and %0d, deadline %0d, finish time %0d, meant LATE %0b",
                                 run.describe(), iters - 1, iters, earlier + 2 + period,
                                 at_end + 2 + period, run.deadline, finish, late));
            end
            status = ST_DECODED | 1 << (4 + FL_CAPPED) | (late ? 1 << (4 + FL_LATE) : 0) |
                     (above ? 1 << (4 + FL_EARLY_TERM) : 0);
            expect_layer_record(run, status, iters, cap, rows - 1, finish);
            tb_check(run.writes_seen == sk_model_job_writes(run.handle),
                     $sformatf("%s %0d APP writes, model %0d", run.describe(), run.writes_seen,
                               sk_model_job_writes(run.handle)));
          end
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // Features combined
    // -------------------------------------------------------------------------
    // Both hard-decision buffers stay claimed behind a held output sink, so a
    // decode start cannot happen until the first packet has left. A job on an
    // invalid bank ends at that start, so its t_start lies after the release.
    task t_bank_invalid_hd_wait();
      tb_job a, b, c;
      longint release_cycle, taken;
      host.init();
      load_table(0, "uniform", 1);
      sink.ready_pct = 100;
      sink.hold_until = sys.cycle + 30000;
      release_cycle = sink.hold_until;
      a = from_vector(V_SMOKE_BG2);
      b = from_vector(V_SMOKE_BG1);
      c = from_vector(V_BG2_ZC32);
      c.ofs_bank = 1;
      c.name = "invalid bank";
      submit_and_send(a);
      submit_and_send(b);
      submit_and_send(c);
      wait_records();
      tb_check((c.final_status & 15) == ST_BANK_INVALID,
               $sformatf("stimulus: %s status %h, meant BANK_INVALID", c.describe(),
                         c.final_status));
      tb_check(a.decode_cycle >= 0 && b.decode_cycle >= 0 && b.finish_cycle < release_cycle,
               $sformatf("stimulus: decodes in cycles %0d and %0d, second finishes in %0d, sink held until %0d",
                         a.decode_cycle, b.decode_cycle, b.finish_cycle, release_cycle));
      taken = timer.cycle_of(c.record_raw[191:128], sys.cycle);
      tb_note($sformatf("%s taken in cycle %0d, first TLAST in cycle %0d, sink held until %0d",
                        c.describe(), taken, a.tlast_cycle, release_cycle));
      tb_check(taken > a.tlast_cycle,
               $sformatf("%s ended BANK_INVALID in cycle %0d with both hard-decision buffers claimed, before the first TLAST in cycle %0d",
                         c.describe(), taken, a.tlast_cycle));
    endtask


    // Marked half jobs of the pair group decode in pairs behind leaders, with
    // layer-level and iteration-level stops, deadline skips, 4-bit buffers, a
    // weighted table and time loads while they run. The scoreboard judges
    // every record, packet, TB step and buffer.
    task t_feature_mix();
      int rounds = 8;
      int pairs = group_size(TBG_PAIR);
      void'($value$plusargs("jobs=%d", rounds));
      host.dring_size = 32;
      host.init();
      load_weighted(0, "mild", 0, 0, 1, 0);
      load_table(1, "random");
      sb4_percent = 50;
      sb4_shape = "recommended";
      for (int k = 0; k < rounds; k++) begin
        tb_job jobs[$];
        int bank = rng.range(0, 1);
        sink.ready_pct = rng.range(20, 100);
        source.gap_pct = rng.range(0, 20);
        pair_submit(leader_job(rng.range(2, 10)));
        tb_whole(transport(TBG_PAIR, k % pairs), k % TB_CONTEXTS, jobs);
        foreach (jobs[r]) begin
          tb_job j = jobs[r];
          j.want_tb_flags = -1;
          j.ofs_bank = bank;
          j.max_iter = rng.range(2, 12);
          j.min_iter = rng.range(1, 2);
          j.et_enable = rng.chance(70);
          j.et_layer = rng.chance(60);
          if (rng.chance(15)) j.deadline = 100;
          else if (rng.chance(30))
            j.deadline = timer.time_at(sys.cycle) + longint'(rng.range(5000, 40000));
          pair_submit(j);
        end
        if (rng.chance(40)) pair_submit(random_job(pick_half_zc()));
        if (rng.chance(50))
          timer.request_load(sys.cycle + rng.range(200, 3000),
                             timer.time_at(sys.cycle) + longint'(rng.range(0, 20000)));
      end
      wait_records(600000);
      tb_note($sformatf("FEATURE_MIX %0d rounds, %0d paired records", rounds, sb.paired_count()));
    endtask


    // =========================================================================
    // Decode of a stored soft buffer
    // =========================================================================
    // status flags that only a stream job's buffer access sets
    localparam int BUFFER_FLAGS = (1 << FL_ZERO_OLD) | (1 << FL_READ_ERROR) |
                                  (1 << FL_WRITE_ERROR) | (1 << FL_HDR_REJECT);

    // A stored job on the writer's buffer with the writer's geometry, table,
    // bank, limits, termination settings and deadline. Its qm, e, rv and
    // llr_scale are copied too, although they have no effect.
    function tb_job stored_job(tb_job writer);
      tb_job s = new(next_id++, writer.bg, writer.zc);
      s.stored = 1;
      s.new_data = 0;
      s.send_packet = 0;
      s.qm = writer.qm;
      s.e = writer.e;
      s.rv = writer.rv;
      s.llr_scale = writer.llr_scale;
      s.ncb = writer.ncb;
      s.filler = writer.filler;
      s.crc_type = writer.crc_type;
      s.min_iter = writer.min_iter;
      s.max_iter = writer.max_iter;
      s.et_enable = writer.et_enable;
      s.et_layer = writer.et_layer;
      s.ofs_bank = writer.ofs_bank;
      s.deadline = writer.deadline;
      s.sb_addr = writer.sb_addr;
      same_table(s, writer);
      s.name = "stored";
      return s;
    endfunction

    // a stored job whose stream-only fields break their rules
    function tb_job stored_odd(tb_job writer);
      tb_job s = stored_job(writer);
      s.qm = 3;
      s.e = 0;
      s.rv = rng.range(0, 3);
      s.llr_scale = 0;
      return s;
    endfunction

    // first transmission of a HARQ process over all Ncb positions, a noisy
    // all-zero codeword
    function tb_job process_first(int bg, int zc, string shape = "");
      tb_job j = new(next_id++, bg, zc);
      j.qm = 2;
      j.filler = rng.chance(50) ? 0 : rng.range(1, zc);
      j.e = qm_multiple(j.ncb - j.filler);
      j.crc_type = rng.range(0, 3);
      j.max_iter = rng.range(3, 8);
      j.min_iter = rng.range(1, 2);
      j.sb_addr = new_buffer();
      noisy_zero_codeword(j);
      if (shape != "") set_sb4(j, shape);
      j.name = "process";
      return j;
    endfunction

    function tb_job process_retx(tb_job first);
      tb_job r = retx_of(first);
      r.e = qm_multiple((first.ncb - first.filler) / 2);
      noisy_zero_codeword(r);
      r.et_layer = first.et_layer;
      r.ofs_bank = first.ofs_bank;
      return r;
    endfunction

    function void set_termination(tb_job j, int mode);
      j.et_enable = mode > 0;
      j.et_layer = mode > 1;
    endfunction

    // the code in the record and in the model
    function void expect_seen_code(tb_job j, int code);
      tb_check(j.recorded && j.record_raw[19:16] == code && (j.final_status & 15) == code,
               $sformatf("%s: recorded %0b, status %h, expected code %0d", j.describe(),
                         j.recorded, j.record_raw[31:16], code));
    endfunction

    // NO_BUFFER with the one flag, no packet, no decode start
    function void expect_no_buffer(tb_job j, int flag);
      logic [11:0] flags = j.record_raw[31:20];
      expect_seen_code(j, ST_NO_BUFFER);
      tb_check((flags & 12'h1FF) == (1 << flag),
               $sformatf("%s: flags %h, expected only flag %0d", j.describe(), flags, flag));
      tb_check(j.out_packet == null, $sformatf("%s: output packet of a NO_BUFFER job",
                                                j.describe()));
      tb_check(sk_model_job_status(j.handle) == (ST_NO_BUFFER | (1 << (4 + flag))),
               $sformatf("stimulus: the model gives %s status %h", j.describe(),
                         sk_model_job_status(j.handle)));
    endfunction

    // The second job repeats the first: the model's APP writes and results,
    // and the block's write cycles, record fields and packet. With exact 0
    // the buffer flags and the times of the first are left out.
    function void compare_repeat(tb_job a, tb_job b, bit exact);
      int           mask = exact ? 16'hFFFF : 16'hFFFF & ~(BUFFER_FLAGS << 4);
      logic [255:0] ra = a.record_raw;
      logic [255:0] rb = b.record_raw;
      string        names = $sformatf("%s and %s", a.describe(), b.describe());
      if (!a.recorded || !b.recorded) begin
        tb_error($sformatf("%s: records %0b and %0b", names, a.recorded, b.recorded));
        return;
      end
      tb_check((sk_model_job_status(a.handle) & mask) == (sk_model_job_status(b.handle) & mask) &&
               sk_model_job_iters(a.handle) == sk_model_job_iters(b.handle) &&
               sk_model_job_stop_pos(a.handle) == sk_model_job_stop_pos(b.handle),
               $sformatf("%s: the model gives status %h and %h, iterations %0d and %0d", names,
                         sk_model_job_status(a.handle), sk_model_job_status(b.handle),
                         sk_model_job_iters(a.handle), sk_model_job_iters(b.handle)));
      if (!same_writes(a, b)) return;
      tb_check((ra[31:16] & mask) == (rb[31:16] & mask) && ra[53:32] == rb[53:32] &&
               ra[56] == rb[56] && ra[85:80] == rb[85:80],
               $sformatf("%s: records %h and %h", names, ra[127:0], rb[127:0]));
      tb_check(ra[255:192] - ra[191:128] == rb[255:192] - rb[191:128],
               $sformatf("%s: decode times %0d and %0d", names, ra[255:192] - ra[191:128],
                         rb[255:192] - rb[191:128]));
      if ((a.out_packet == null) != (b.out_packet == null)) begin
        tb_error($sformatf("%s: output packet of one job only", names));
        return;
      end
      if (a.out_packet == null) return;
      tb_check(a.out_packet.data.size() == b.out_packet.data.size() &&
               (a.out_packet.status & mask) == (b.out_packet.status & mask),
               $sformatf("%s: packets of %0d and %0d beats, status %h and %h", names,
                         a.out_packet.data.size(), b.out_packet.data.size(), a.out_packet.status,
                         b.out_packet.status));
      foreach (a.out_packet.data[n]) begin
        if (n >= b.out_packet.data.size()) break;
        if (a.out_packet.data[n] !== b.out_packet.data[n]) begin
          tb_error($sformatf("%s: output beat %0d is %h and %h", names, n, a.out_packet.data[n],
                             b.out_packet.data[n]));
          break;
        end
      end
      check_count++;
    endfunction

    // positions whose stored value differs from the value the writer loaded
    function int loads_differing(tb_job writer, tb_job s);
      int n = 0;
      for (int p = 0; p < writer.ncb; p++)
        if (sk_model_job_app_load(s.handle, 2 + p / writer.zc, p % writer.zc) !=
            sk_model_job_combined(writer.handle, p))
          n++;
      return n;
    endfunction

    function tb_job writer_process(int index, ref tb_job first, input string shape = "");
      tb_job r;
      if (index == 0) begin
        first = from_vector(V_HARQ_RV0);
        if (shape != "") set_sb4(first, shape);
        r = retransmission(first, V_HARQ_RV2);
      end else begin
        int bg = rng.range(1, 2);
        first = process_first(bg, pick_small_zc(), shape);
        r = process_retx(first);
      end
      return r;
    endfunction

    function int pick_small_zc();
      int zc;
      do zc = pick_zc(); while (zc > 32 || zc < 4);
      return zc;
    endfunction

    task stored_packet(int tid, int beats = 3);
      tb_packet p = new();
      p.tid = tid;
      for (int b = 0; b < beats; b++) begin
        p.data.push_back({8{32'h5A5A_A5A5}});
        p.last.push_back(b == beats - 1);
      end
      source.send_raw(p);
    endtask

    // -------------------------------------------------------------------------
    // Tests
    // -------------------------------------------------------------------------
    task t_stored_writer_repeat();
      tb_job writers[$], stored[$];
      host.init();
      load_table(0, "uniform", 1);
      for (int mode = 0; mode < 3; mode++) begin
        for (int p = 0; p < 3; p++) begin
          tb_job first, r, s;
          r = writer_process(p, first);
          set_termination(first, mode);
          set_termination(r, mode);
          r.max_iter = rng.range(2, 10);
          r.min_iter = rng.range(1, r.max_iter);
          s = stored_job(r);
          submit_and_send(first);
          submit_and_send(r);
          host.submit(s);
          writers.push_back(r);
          stored.push_back(s);
        end
      end
      wait_records(400000);
      foreach (writers[i]) begin
        tb_check(loads_differing(writers[i], stored[i]) == 0,
                 $sformatf("stimulus: the model loads %s with other values than its writer",
                           stored[i].describe()));
        compare_repeat(writers[i], stored[i], 0);
      end
    endtask

    task t_stored_sb4_repeat();
      tb_job pairs[$];
      int    differing = 0;
      host.init();
      load_table(0, "uniform", 1);
      for (int p = 0; p < 3; p++) begin
        tb_job first, r, s1, s2;
        r = writer_process(p % 2, first, "recommended");
        set_termination(first, p);
        set_termination(r, p);
        s1 = stored_job(r);
        s2 = stored_job(r);
        submit_and_send(first);
        submit_and_send(r);
        host.submit(s1);
        host.submit(s2);
        pairs.push_back(r);
        pairs.push_back(s1);
        pairs.push_back(s2);
      end
      wait_records(400000);
      for (int i = 0; i < pairs.size(); i += 3) begin
        differing += loads_differing(pairs[i], pairs[i+1]);
        compare_repeat(pairs[i+1], pairs[i+2], 1);
      end
      tb_note($sformatf("stored 4-bit loads: %0d positions differ from the writers' values",
                        differing));
      tb_check(differing > 0, "stimulus: no stored level differs from its writer's value");
    endtask

    // bank 0 and 1 in each format in turn, stored jobs on the other bank and
    // with other limits and termination modes
    task t_stored_compare();
      tb_job writers[$];
      host.init();
      load_table(0, "uniform", 1);
      load_weighted(1, "random");
      for (int p = 0; p < 4; p++) begin
        tb_job first, r;
        r = writer_process(p % 2, first, p < 2 ? "" : "recommended");
        submit_and_send(first);
        submit_and_send(r);
        writers.push_back(r);
      end
      wait_records(400000);
      for (int round = 0; round < 2; round++) begin
        if (round == 1) begin
          load_weighted(0, "mild");
          load_table(1, "random");
        end
        foreach (writers[i]) begin
          for (int v = 0; v < 4; v++) begin
            tb_job s = v == 3 ? stored_odd(writers[i]) : stored_job(writers[i]);
            s.ofs_bank = v == 2 ? writers[i].ofs_bank : 1 - writers[i].ofs_bank;
            set_termination(s, v % 3);
            s.max_iter = rng.range(1, 12);
            s.min_iter = rng.range(1, s.max_iter);
            host.submit(s);
          end
        end
        wait_records(400000);
      end
    endtask

    task t_stored_new_data();
      tb_job w, s1, s2, y, r;
      logic [31:0] value;
      host.init();
      load_table(0, "zero");
      w = from_vector(V_HARQ_RV0);
      submit_and_send(w);
      s1 = stored_job(w);
      s1.new_data = 1;
      host.submit(s1);
      s2 = stored_job(w);
      s2.new_data = 1;
      y = from_vector(V_SMOKE_BG2);
      host.submit(s2);
      host.submit(y);
      wait_head(host.tail);
      stored_packet(s2.job_id);
      source.send(y);
      r = retransmission(w, V_HARQ_RV2);
      submit_and_send(r);
      wait_records();
      expect_seen_code(s1, ST_INVALID);
      expect_seen_code(s2, ST_INVALID);
      expect_seen_code(y, ST_DECODED);
      expect_combined(r);
      host.read(REG_STRAY_COUNT, value);
      tb_check(value == 1, $sformatf("STRAY_COUNT %0d, expected 1", value));
    endtask

    task t_stored_reject_header();
      tb_job w, f, e, r, s, b;
      tb_job rejected[$];
      int    sizes[$];
      longint unsigned random_addr;
      longint unsigned span;
      logic [255:0] header;
      int    waited = 0;
      host.init(3000);
      load_table(0, "uniform", 1);
      w = from_vector(V_HARQ_RV0);
      submit_and_send(w);

      // another bg, zc, ncb and filler
      s = stored_job(w);
      s.bg = 3 - w.bg;
      s.ncb = (s.bg == 1 ? 66 : 50) * s.zc;
      s.filler = 0;
      s.name = "other bg";
      rejected.push_back(s);
      s = stored_job(w);
      for (int z = 2; z <= ZC_MAX; z++) if (z != w.zc && sk_model_zc_set(z) >= 0) sizes.push_back(z);
      s.zc = sizes[rng.range(0, sizes.size() - 1)];
      s.ncb = (s.bg == 1 ? 66 : 50) * s.zc;
      s.filler = 0;
      s.name = "other zc";
      rejected.push_back(s);
      s = stored_job(w);
      s.ncb = w.ncb - 1 > w.k_full() - 2 * w.zc ? w.ncb - 1 : w.ncb + 1;
      s.name = "other ncb";
      rejected.push_back(s);
      s = stored_job(w);
      s.filler = w.filler + 1;
      s.name = "other filler";
      rejected.push_back(s);
      foreach (rejected[i]) host.submit(rejected[i]);

      // a flush, then a stored job on its pending header
      f = from_vector(V_SMOKE_BG2);
      f.send_packet = 0;
      f.packet_outcome = PKT_NONE;
      host.submit(f);
      s = stored_job(f);
      s.name = "pending header";
      host.submit(s);
      rejected.push_back(s);

      // a failed pending header leaves write_error in the final header
      e = from_vector(V_SMOKE_BG1);
      e.write_error = WERR_HEADER;
      dram.error_at(e.sb_addr, e.sb_addr + 31, 1, 1);
      submit_and_send(e);
      s = stored_job(e);
      s.name = "write-error header";
      host.submit(s);
      rejected.push_back(s);

      // buffers never written: zero bytes and random bytes
      s = stored_job(w);
      s.sb_addr = new_buffer();
      s.name = "zero buffer";
      host.submit(s);
      rejected.push_back(s);
      random_addr = new_buffer();
      for (int b = 0; b < w.byte_span(); b++) begin
        byte value = byte'(rng.range(0, 255));
        if (b == 0 && value == 8'h42) value = 8'h43;
        dram.write_byte(random_addr + b, value);
        sk_model_sb_set(random_addr, b, value);
      end
      s = stored_job(w);
      s.sb_addr = random_addr;
      s.name = "random buffer";
      host.submit(s);
      rejected.push_back(s);

      // the next job on the first buffer combines as if none came between
      r = retransmission(w, V_HARQ_RV2);
      submit_and_send(r);
      wait_records();
      foreach (rejected[i]) expect_no_buffer(rejected[i], FL_HDR_REJECT);
      expect_seen_code(f, ST_NO_DATA);
      expect_combined(r);

      // a reset after the first data write of a write-back leaves its
      // pending header, and the stored job after it is rejected
      b = from_vector(V_HARQ_RV0);
      span = buffer_span(b);
      dram.watch_lo = b.sb_addr + 32;
      dram.watch_hi = b.sb_addr + span;
      dram.watch_hits = 0;
      submit_and_send(b);
      while (dram.watch_hits == 0 && waited < 100000) begin
        @(posedge sys.clk);
        waited++;
      end
      tb_check(dram.watch_hits > 0, $sformatf("stimulus: no data write of %s landed", b.describe()));
      reset_first_access();
      header = dram.read_beat(b.sb_addr);
      tb_note($sformatf("reset in cycle %0d, header word %h left at %h", sys.cycle, header[31:0],
                        b.sb_addr));
      tb_check(header[15:0] == HDR_MAGIC && header[17],
               $sformatf("stimulus: no pending header at %h after the reset", b.sb_addr));

      // the model takes the buffer as left in memory
      for (int i = 0; i < span; i++) sk_model_sb_set(b.sb_addr, i, dram.read_byte(b.sb_addr + i));
      sb.adopt_buffer(b.sb_addr, span);
      host.init(3000);
      load_table(0, "uniform", 1);
      s = stored_job(b);
      s.name = "reset write-back";
      host.submit(s);
      wait_records();
      expect_no_buffer(s, FL_HDR_REJECT);
    endtask

    task t_stored_reject_format();
      tb_job a, b, s4, s8, ra, rb;
      host.init();
      load_table(0, "zero");
      a = from_vector(V_HARQ_RV0);
      s4 = stored_job(a);
      set_sb4(s4, "spread");
      s4.name = "4-bit on byte";
      ra = retransmission(a, V_HARQ_RV2);
      b = from_vector(V_HARQ_RV0);
      set_sb4(b, "wide");
      s8 = stored_job(b);
      s8.sb_format = SB_FORMAT_BYTE;
      s8.name = "byte on 4-bit";
      rb = retransmission(b, V_HARQ_RV2);
      submit_and_send(a);
      host.submit(s4);
      submit_and_send(ra);
      submit_and_send(b);
      host.submit(s8);
      submit_and_send(rb);
      wait_records();
      expect_no_buffer(s4, FL_HDR_REJECT);
      expect_no_buffer(s8, FL_HDR_REJECT);
      expect_combined(ra);
      expect_combined(rb);
    endtask

    task t_stored_reject_levels();
      tb_job w, s, same, r;
      tb_job changed[$];
      host.init();
      load_table(0, "zero");
      w = from_vector(V_HARQ_RV0);
      set_sb4(w, "spread");
      submit_and_send(w);
      for (int i = 1; i < SB_LEVELS; i++) begin
        int above = i == SB_LEVELS - 1 ? MAG_MAX + 1 : w.sb_levels[i+1];
        s = stored_job(w);
        s.sb_levels[i] = s.sb_levels[i] + 1 < above ? s.sb_levels[i] + 1 : s.sb_levels[i] - 1;
        s.name = $sformatf("stored L%0d changed", i);
        tb_check(sb_table_valid(s.sb_levels),
                 $sformatf("stimulus: changed table %s", sb_table_text(s.sb_levels)));
        changed.push_back(s);
      end
      s = stored_job(w);
      level_table("wide", s.sb_levels);
      s.name = "stored other table";
      changed.push_back(s);
      foreach (changed[i]) host.submit(changed[i]);
      same = stored_job(w);
      host.submit(same);
      r = retransmission(w, V_HARQ_RV2);
      submit_and_send(r);
      wait_records();
      foreach (changed[i]) expect_no_buffer(changed[i], FL_HDR_REJECT);
      expect_seen_code(same, ST_DECODED);
      expect_combined(r);
    endtask

    // Read bursts of the stored job s still lacking beats at its first error
    // beat. A burst whose last beat is the error beat counts as done.
    function void expect_reads_open_at_error(tb_job s);
      longint unsigned lo = s.sb_addr;
      longint unsigned hi = s.sb_addr + s.sb_span() - 1;
      longint          error_cycle = -1;
      longint          header_read = -1;
      int              open = 0;
      int              issued[$];
      for (int i = s.log_start; i < dram.log.size(); i++) begin
        tb_axi_event_t ev = dram.log[i];
        if (ev.id != AXI_ID_SOFT || ev.addr < lo || ev.addr > hi) continue;
        if (ev.kind == LOG_AR && ev.addr == lo) begin
          if (header_read >= 0) break;
          header_read = ev.cycle;
        end
        if (header_read < 0) continue;
        if (ev.kind == LOG_AR && error_cycle < 0) issued.push_back(i);
        if (ev.kind == LOG_R_ERROR && error_cycle < 0) error_cycle = ev.cycle;
      end
      foreach (issued[k]) begin
        for (int i = issued[k] + 1; i < dram.log.size(); i++) begin
          if (dram.log[i].kind == LOG_R_LAST && dram.log[i].id == AXI_ID_SOFT &&
              dram.log[i].addr == dram.log[issued[k]].addr) begin
            if (dram.log[i].cycle > error_cycle) open++;
            break;
          end
        end
      end
      tb_note($sformatf("%s: first error beat in cycle %0d with %0d of %0d read bursts open",
                        s.describe(), error_cycle, open, issued.size()));
      tb_check(error_cycle >= 0 && open > 0,
               $sformatf("stimulus: %s: no read burst open at the error beat in cycle %0d",
                         s.describe(), error_cycle));
    endfunction

    // errors on the header beat, a data beat of the first burst and one of a
    // later burst, each with a stored job behind it on the same buffer. The
    // walk's last beat is left out, because no read can be open behind it.
    task t_stored_read_error();
      string shapes[2] = '{"", "recommended"};
      host.init();
      load_table(0, "uniform", 1);
      foreach (shapes[f]) begin
        tb_job w, r;
        int    zc = ZC_MAX >= 32 ? 32 : ZC_MAX;
        int    data;
        w = process_first(1, zc, shapes[f]);
        w.filler = 0;
        data = w.nibbles() ? (w.ncb + 63) / 64 : (w.ncb + 31) / 32;
        submit_and_send(w);
        wait_records();
        for (int c = 0; c < 3; c++) begin
          tb_job s = stored_job(w);
          tb_job after = stored_job(w);
          longint unsigned beat = c == 0 ? 0 : c == 1 ? rng.range(1, 15) : rng.range(17, data - 1);
          tb_check(data >= 17, $sformatf("stimulus: %s has %0d data beats, no later burst",
                                         w.describe(), data));
          s.read_error = c == 0 ? RERR_HEADER : RERR_DATA;
          s.name = $sformatf("read error on beat %0d", beat);
          dram.error_at(w.sb_addr + 32 * beat, w.sb_addr + 32 * beat + 31, 0, 1);
          host.submit(s);
          host.submit(after);
          wait_records();
          expect_no_buffer(s, FL_READ_ERROR);
          expect_seen_code(after, ST_DECODED);
          expect_reads_open_at_error(s);
        end
        r = process_retx(w);
        submit_and_send(r);
        wait_records();
        expect_combined(r);
      end
    endtask

    // The stored job s is queued from its descriptor read to its record, and
    // the stream job w awaits data from its own descriptor read to its end.
    function void expect_queued_with(tb_job s, tb_job w);
      longint s_fetched = descriptor_read(s);
      longint w_fetched = descriptor_read(w);
      tb_note($sformatf("%s queued from cycle %0d to cycle %0d; %s awaited data from cycle %0d to cycle %0d",
                        s.describe(), s_fetched, s.record_cycle, w.describe(), w_fetched,
                        w.record_cycle));
      tb_check(s_fetched >= 0 && w_fetched >= 0 && s.record_cycle >= 0 && w.record_cycle >= 0 &&
               s_fetched < w.record_cycle && w_fetched < s.record_cycle,
               $sformatf("stimulus: %s not queued while %s awaited data", s.describe(), w.describe()));
    endfunction

    function longint descriptor_read(tb_job j);
      longint unsigned desc_addr = host.dring_base + 64 * j.ring_index;
      if (!dram.desc_done.exists(desc_addr) || dram.desc_done[desc_addr] < j.submit_cycle) return -1;
      return dram.desc_done[desc_addr];
    endfunction

    // a stored job between the ingest head, whose packet never comes, and a
    // later job whose packet arrives
    task t_stored_matching();
      tb_job w, h, s, l;
      host.init();
      load_table(0, "zero");
      w = from_vector(V_HARQ_RV0);
      submit_and_send(w);
      wait_records();
      h = from_vector(V_SMOKE_BG2);
      h.send_packet = 0;
      h.packet_outcome = PKT_NONE;
      s = stored_job(w);
      l = from_vector(V_BG2_ZC32);
      host.submit(h);
      host.submit(s);
      host.submit(l);
      wait_head(host.tail);
      source.send(l);
      wait_records();
      expect_seen_code(h, ST_NO_DATA);
      expect_seen_code(s, ST_DECODED);
      expect_seen_code(l, ST_DECODED);
      expect_queued_with(s, h);
      if (s.recorded && h.recorded) cover_hit("stored_passed_over");
    endtask

    // a stored job at the head while the timeout runs for the job behind it
    task t_stored_timeout();
      tb_job w, s, t, u;
      host.init(3000);
      load_table(0, "zero");
      w = from_vector(V_HARQ_RV0);
      submit_and_send(w);
      wait_records();
      s = stored_job(w);
      t = from_vector(V_SMOKE_BG1);
      t.send_packet = 0;
      t.packet_outcome = PKT_NONE;
      host.submit(s);
      host.submit(t);
      cycles(8000);
      u = from_vector(V_SMOKE_BG2);
      submit_and_send(u);
      wait_records();
      expect_seen_code(s, ST_DECODED);
      expect_seen_code(t, ST_NO_DATA);
      expect_seen_code(u, ST_DECODED);
      expect_queued_with(s, t);
    endtask

    // packets with a stored job's ID: stray with another job queued, taken
    // by a later stream job of that ID, and held while only stored jobs wait
    task t_stored_packet_id();
      tb_job w, s, x, y, z;
      logic [31:0] value;
      host.init();
      load_table(0, "zero");
      w = from_vector(V_HARQ_RV0);
      submit_and_send(w);
      wait_records();

      s = stored_job(w);
      x = from_vector(V_SMOKE_BG2);
      host.submit(s);
      host.submit(x);
      wait_head(host.tail);
      stored_packet(s.job_id);
      source.send(x);
      wait_records();
      expect_seen_code(s, ST_DECODED);
      expect_seen_code(x, ST_DECODED);
      host.read(REG_STRAY_COUNT, value);
      tb_check(value == 1, $sformatf("STRAY_COUNT %0d after the first case, expected 1", value));

      s = stored_job(w);
      y = from_vector(V_BG2_ZC32);
      y.job_id = s.job_id;
      y.tid = s.job_id;
      host.submit(s);
      host.submit(y);
      source.send(y);
      wait_records();
      expect_seen_code(s, ST_DECODED);
      expect_seen_code(y, ST_DECODED);

      s = stored_job(w);
      host.submit(s);
      stored_packet(s.job_id);
      wait_records();
      tb_check(source.queue.size() == 1, "packet with a stored job's ID not held while only stored jobs were queued");
      z = from_vector(V_SMOKE_BG1);
      host.submit(z);
      source.send(z);
      wait_records();
      expect_seen_code(s, ST_DECODED);
      expect_seen_code(z, ST_DECODED);
      host.read(REG_STRAY_COUNT, value);
      tb_check(value == 2, $sformatf("STRAY_COUNT %0d, expected 2", value));
    endtask

    // -------------------------------------------------------------------------
    // Stored jobs and the write-backs around them
    // -------------------------------------------------------------------------
    function int layout_zc();
      return ZC_MAX >= 32 ? 32 : ZC_MAX;
    endfunction

    // Read bursts of a stored job, from its header read up to the next header
    // read at the buffer, with the cycles of its header read and of the last
    // data beat of its bursts
    function int stored_reads(tb_job s, output longint header_read, output longint last_beat);
      longint unsigned lo = s.sb_addr;
      longint unsigned hi = s.sb_addr + s.sb_span() - 1;
      int              at[$];
      header_read = -1;
      last_beat = -1;
      for (int i = s.log_start; i < dram.log.size(); i++) begin
        if (dram.log[i].kind != LOG_AR || dram.log[i].id != AXI_ID_SOFT || dram.log[i].addr < lo ||
            dram.log[i].addr > hi)
          continue;
        if (dram.log[i].addr == lo) begin
          if (header_read >= 0) break;
          header_read = dram.log[i].cycle;
        end
        if (header_read >= 0) at.push_back(i);
      end
      foreach (at[k]) begin
        for (int i = at[k] + 1; i < dram.log.size(); i++) begin
          if (dram.log[i].kind == LOG_R_LAST && dram.log[i].id == AXI_ID_SOFT &&
              dram.log[i].addr == dram.log[at[k]].addr) begin
            if (dram.log[i].cycle > last_beat) last_beat = dram.log[i].cycle;
            break;
          end
        end
      end
      return at.size();
    endfunction

    // nth soft-buffer read or write at addresses lo to hi from log entry from on
    function longint nth_access(int kind, longint unsigned lo, longint unsigned hi, int from,
                                int nth = 0);
      for (int i = from; i < dram.log.size(); i++) begin
        if (dram.log[i].kind != kind || dram.log[i].id != AXI_ID_SOFT || dram.log[i].addr < lo ||
            dram.log[i].addr > hi)
          continue;
        if (nth == 0) return dram.log[i].cycle;
        nth--;
      end
      return -1;
    endfunction

    // read bursts at the buffer with their last beat, from log entry from on
    function int bursts_done(longint unsigned base, int span, int from);
      int n = 0;
      for (int i = from; i < dram.log.size(); i++)
        if (dram.log[i].kind == LOG_R_LAST && dram.log[i].id == AXI_ID_SOFT &&
            dram.log[i].addr >= base && dram.log[i].addr < base + span)
          n++;
      return n;
    endfunction

    // A stored job queued behind the write-back of its buffer, whose write
    // responses come slowly, in each format
    task t_stored_behind_writeback();
      string shapes[2] = '{"", "recommended"};
      host.init();
      load_table(0, "uniform", 1);
      foreach (shapes[f]) begin
        tb_job           w, s;
        tb_axi_event_t   responses[$];
        longint          final_response = -1;
        longint          fetched = -1;
        longint          header_read, last_beat;
        longint unsigned desc_addr;
        w = process_first(1, layout_zc(), shapes[f]);
        dram.latency_at(w.sb_addr, w.sb_addr + w.sb_span() - 1, 1, 400, 1000);
        s = stored_job(w);
        s.name = "behind its writer";
        submit_and_send(w);
        host.submit(s);
        wait_records();
        dram.lat_rules.delete();

        log_at(LOG_B, w.sb_addr, w.sb_addr, responses);
        foreach (responses[i])
          if (final_response < 0 && !responses[i].word0[17] && responses[i].cycle >= w.submit_cycle)
            final_response = responses[i].cycle;
        void'(stored_reads(s, header_read, last_beat));
        desc_addr = host.dring_base + 64 * s.ring_index;
        if (dram.desc_done.exists(desc_addr)) fetched = dram.desc_done[desc_addr];
        tb_note($sformatf("%s: descriptor read in cycle %0d, writer's final header response in cycle %0d, header read in cycle %0d",
                          s.describe(), fetched, final_response, header_read));
        expect_seen_code(w, ST_DECODED);
        expect_seen_code(s, ST_DECODED);
        tb_check(final_response >= 0 && header_read > final_response,
                 $sformatf("%s header read in cycle %0d, writer's final header response in cycle %0d",
                           s.describe(), header_read, final_response));
        tb_check(fetched >= 0 && fetched < final_response && header_read - final_response <= 64,
                 $sformatf("stimulus: %s not waiting for the write-back (descriptor in cycle %0d, final header response %0d, header read %0d)",
                           s.describe(), fetched, final_response, header_read));
        if (shapes[f] == "") compare_repeat(w, s, 0);
      end
    endtask

    // A stored job with slow reads, followed at once on its buffer by a job
    // with fast writes: a retransmission or a new transmission (what "retx"),
    // or a new-data job whose packet never comes (what "flush"). The later
    // job's first write must follow the stored job's last read beat. A job
    // without new data writes only after its own header beat, which the one
    // read ID returns after the stored job's beats, so there the run shows
    // that its header read went out with the stored job's reads or right
    // after them. A new-data job or a flush must have its data or its end
    // before the last read beat, and its write must come right after it.
    task t_stored_then(string what);
      string cases[$];
      host.init();
      load_table(0, "uniform", 1);
      if (what == "retx") cases = '{"retx", "retx 4-bit", "new data"};
      else cases = '{"flush", "flush 4-bit"};
      foreach (cases[c]) begin
        tb_job           w, s, y, later;
        string           shape = cases[c] inside {"retx 4-bit", "flush 4-bit"} ? "recommended" : "";
        longint unsigned base;
        int              span, bursts;
        longint          header_read, last_beat, write, ready;
        w = process_first(1, layout_zc(), shape);
        base = w.sb_addr;
        span = w.byte_span();
        submit_and_send(w);
        wait_records();

        dram.latency_at(base, base + span - 1, 0, 200, 1000);
        dram.latency_at(base, base + span - 1, 1, 60, 1000);
        dram.gap_pct = 40;
        s = stored_job(w);
        if (cases[c] inside {"retx", "retx 4-bit"}) begin
          y = process_retx(w);
        end else begin
          y = process_first(1, w.zc, shape);
          y.sb_addr = base;
          y.name = "new data";
        end
        host.submit(s);
        if (what == "flush") begin
          y.send_packet = 0;
          y.packet_outcome = PKT_NONE;
          y.name = "flush";
          later = from_vector(V_SMOKE_BG2);
          host.submit(y);
          submit_and_send(later);
        end else begin
          submit_and_send(y);
        end
        wait_records();
        dram.lat_rules.delete();
        dram.gap_pct = 10;

        expect_seen_code(s, ST_DECODED);
        if (what == "flush") begin
          expect_seen_code(y, ST_NO_DATA);
          expect_seen_code(later, ST_DECODED);
        end else if (y.new_data) begin
          expect_seen_code(y, ST_DECODED);
        end else begin
          expect_combined(y);
        end

        // what readied the later job's first write: its own header read, its
        // packet, or the packet that ended it
        bursts = stored_reads(s, header_read, last_beat);
        write = nth_access(LOG_AW, base, base + span - 1, s.log_start);
        if (!y.new_data) ready = nth_access(LOG_AR, base, base, s.log_start, 1);
        else if (what == "flush") ready = later.accept_cycle;
        else ready = y.accept_cycle;
        tb_note($sformatf("%s: %0d read bursts from cycle %0d, last read beat in cycle %0d; %s %s in cycle %0d, first write in cycle %0d, %0d cycles after the last read beat",
                          cases[c], bursts, header_read, last_beat, y.describe(),
                          y.new_data ? "ready" : "header read", ready, write, write - last_beat));
        tb_check(bursts > 1 && write > last_beat,
                 $sformatf("%s: first write of %s in cycle %0d, last read beat of %s in cycle %0d",
                           cases[c], y.describe(), write, s.describe(), last_beat));
        if (!y.new_data) begin
          tb_check(ready >= 0 && ready - last_beat <= 64,
                   $sformatf("stimulus: %s: header read of %s in cycle %0d, not with the reads ending in cycle %0d",
                             cases[c], y.describe(), ready, last_beat));
        end else begin
          tb_check(ready >= 0 && ready < last_beat,
                   $sformatf("stimulus: %s: %s ready in cycle %0d, not before the last read beat in cycle %0d",
                             cases[c], y.describe(), ready, last_beat));
          tb_check(write - last_beat <= 128,
                   $sformatf("stimulus: %s: first write %0d cycles after the last read beat, not held by the reads",
                             cases[c], write - last_beat));
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // Skipped writers and skipped stored jobs
    // -------------------------------------------------------------------------
    task invalidate_bank_1();
      byte image[];
      table_image("uniform", 2, image);
      host.load_offsets(1, image, OFS_IMAGE_ADDR + 64'h2000, 1, 1);
    endtask

    // Retransmissions that end DEADLINE_SKIP and BANK_INVALID still write
    // back, and stored jobs then decode their buffers.
    task t_stored_skipped_writers();
      string shapes[2] = '{"", "recommended"};
      tb_job writers[$], stored[$];
      host.init();
      load_table(0, "uniform", 1);
      invalidate_bank_1();
      foreach (shapes[f]) begin
        for (int k = 0; k < 2; k++) begin
          tb_job first = process_first(1 + k, pick_small_zc(), shapes[f]);
          tb_job r = process_retx(first);
          if (k == 0) begin
            r.deadline = timer.time_at(sys.cycle);
            r.name = "writer, deadline past";
          end else begin
            r.ofs_bank = 1;
            r.name = "writer, invalid bank";
          end
          submit_and_send(first);
          submit_and_send(r);
          writers.push_back(r);
        end
      end
      wait_records();
      foreach (writers[i]) begin
        tb_job s = stored_job(writers[i]);
        s.ofs_bank = 0;
        s.deadline = 64'hFFFF_FFFF_FFFF_FFFF;
        host.submit(s);
        stored.push_back(s);
      end
      wait_records();
      foreach (writers[i]) begin
        expect_seen_code(writers[i], i % 2 == 0 ? ST_DEADLINE : ST_BANK_INVALID);
        expect_flags(writers[i], 0, (1 << FL_HDR_REJECT) | (1 << FL_WRITE_ERROR));
        expect_seen_code(stored[i], ST_DECODED);
        if (!writers[i].nibbles())
          tb_check(loads_differing(writers[i], stored[i]) == 0,
                   $sformatf("%s loads other values than its skipped writer combined",
                             stored[i].describe()));
      end
    endtask

    // Stored jobs that end DEADLINE_SKIP and BANK_INVALID write nothing, and
    // the stored job and retransmission behind them find the buffer as it was.
    task t_stored_skip();
      string shapes[2] = '{"", "recommended"};
      host.init();
      load_table(0, "uniform", 1);
      invalidate_bank_1();
      foreach (shapes[f]) begin
        tb_job first, w, late, no_bank, after, r;
        tb_job skipped[2];
        first = process_first(1, pick_small_zc(), shapes[f]);
        w = process_retx(first);
        submit_and_send(first);
        submit_and_send(w);
        wait_records();

        late = stored_job(w);
        late.deadline = timer.time_at(sys.cycle);
        late.name = "stored, deadline past";
        no_bank = stored_job(w);
        no_bank.ofs_bank = 1;
        no_bank.name = "stored, invalid bank";
        after = stored_job(w);
        host.submit(late);
        host.submit(no_bank);
        host.submit(after);
        wait_records();
        skipped = '{late, no_bank};
        expect_seen_code(late, ST_DEADLINE);
        expect_seen_code(no_bank, ST_BANK_INVALID);
        expect_seen_code(after, ST_DECODED);
        foreach (skipped[i])
          tb_check(skipped[i].recorded && skipped[i].record_raw[37:32] == 0 &&
                   !skipped[i].record_raw[57] && skipped[i].out_packet == null,
                   $sformatf("%s: iterations %0d, paired %0b, packet %0b", skipped[i].describe(),
                             skipped[i].record_raw[37:32], skipped[i].record_raw[57],
                             skipped[i].out_packet != null));
        tb_check(nth_access(LOG_AW, w.sb_addr, w.sb_addr + w.byte_span() - 1, late.log_start) < 0,
                 $sformatf("soft-buffer write at %h during the stored jobs", w.sb_addr));
        if (!w.nibbles()) compare_repeat(w, after, 0);

        r = process_retx(first);
        submit_and_send(r);
        wait_records();
        expect_combined(r);
      end
    endtask

    // -------------------------------------------------------------------------
    // Pairs
    // -------------------------------------------------------------------------
    // Half stored jobs pair with stored and with stream partners, in both
    // orders, behind a leader. The writers of each group have equal coverage,
    // so every job of the group takes the same R.
    task t_stored_pairs();
      tb_job writers[$];
      int    zcs[3] = '{8, HALF_LANES, 4};
      pair_setup();
      for (int g = 0; g < 3; g++) begin
        tb_job a = half_job(g == 1 ? 2 : 1, zcs[g], g == 2 ? 1 : 0);
        tb_job b = partner(a);
        if (g == 1) begin
          set_sb4(a, "recommended");
          set_sb4(b, "spread");
        end
        pair_submit(a);
        pair_submit(b);
        writers.push_back(a);
        writers.push_back(b);
      end
      wait_records(300000);
      for (int g = 0; g < 3; g++) begin
        tb_job wa = writers[2*g];
        tb_job wb = writers[2*g+1];
        tb_job firsts[3], seconds[3];
        firsts = '{stored_job(wa), stored_job(wa), partner(wa)};
        seconds = '{stored_job(wb), partner(wa), stored_job(wb)};
        for (int k = 0; k < 3; k++) begin
          pair_submit(leader_job());
          pair_submit(firsts[k]);
          pair_submit(seconds[k]);
          expect_pair(firsts[k], seconds[k]);
        end
      end
      wait_records(400000);
    endtask

    // A NO_BUFFER half job between two half jobs that match it and each
    // other, while a held output sink keeps both hard-decision buffers. The
    // jobs around it are not adjacent, and the two behind it pair.
    task t_stored_no_buffer_pair();
      tb_job  w, lead, a, n, c, d;
      longint release_cycle;
      pair_setup();
      w = half_job(1, 8);
      pair_submit(w);
      wait_records(300000);

      release_cycle = sys.cycle + 20000;
      sink.hold_until = release_cycle;
      lead = leader_job();
      a = partner(w);
      n = stored_job(w);
      set_sb4(n, "spread");
      n.name = "stored, other format";
      c = partner(w);
      d = stored_job(w);
      pair_submit(lead);
      pair_submit(a);
      pair_submit(n);
      pair_submit(c);
      pair_submit(d);
      expect_alone(a);
      expect_pair(c, d);
      wait_records(300000);

      expect_no_buffer(n, FL_HDR_REJECT);
      tb_check(n.recorded && n.record_raw[191:128] == 0 && n.record_raw[255:192] == 0 &&
               n.record_raw[37:32] == 0 && !n.record_raw[57],
               $sformatf("%s: t_start %0d, t_finish %0d, iterations %0d, paired %0b", n.describe(),
                         n.record_raw[191:128], n.record_raw[255:192], n.record_raw[37:32],
                         n.record_raw[57]));
      tb_note($sformatf("%s finished in cycle %0d, leader's TLAST in cycle %0d, sink released in cycle %0d",
                        a.describe(), a.finish_cycle, lead.tlast_cycle, release_cycle));
      tb_check(a.finish_cycle >= 0 && a.finish_cycle < release_cycle && lead.tlast_cycle > a.finish_cycle,
               "stimulus: both hard-decision buffers not held when the job ahead of the NO_BUFFER job finished");
    endtask

    // -------------------------------------------------------------------------
    // Transport blocks
    // -------------------------------------------------------------------------
    function tb_job stored_codeblock(tb_job writer, int context_id);
      tb_job s = stored_job(writer);
      s.tb_mark = 1;
      s.tb_context = context_id;
      s.cb_index = writer.cb_index;
      s.cb_count = writer.cb_count;
      s.transport = writer.transport;
      s.part_index = writer.part_index;
      s.name = {writer.name, " stored"};
      return s;
    endfunction

    // A TB decoded by stream jobs, then twice more by stored jobs with
    // another table, the second time with codeblock 1 on a header of the
    // other format
    task t_stored_tb();
      tb_transport x;
      tb_job       xs[$], ys[$], zs[$];
      tb_setup();
      load_table(1, "uniform", 1, 1, 1);
      for (int n = 0; n < group_size(TBG_GENERAL); n++) begin
        x = transport(TBG_GENERAL, n);
        if (x.count >= 3 && !x.altered) break;
      end
      if (!(x.count >= 3 && !x.altered)) begin
        tb_error("stimulus: no general TB of three codeblocks or more that passes its CRC");
        return;
      end
      post_tb(x, 0, xs);
      wait_records();

      foreach (xs[r]) begin
        tb_job s = stored_codeblock(xs[r], 1);
        s.ofs_bank = 1;
        s.want_tb_flags = r == x.count - 1 ? TBF_CLOSED : 0;
        ys.push_back(s);
      end
      sb.add_posting(ys);
      foreach (ys[r]) host.submit(ys[r]);
      wait_records();

      foreach (xs[r]) begin
        tb_job s = stored_codeblock(xs[r], 1);
        s.ofs_bank = 1;
        if (r == 1) begin
          set_sb4(s, "spread");
          s.name = {s.name, ", other format"};
        end
        s.want_tb_flags = r == x.count - 1 ? TBF_CLOSED | TBF_INCOMPLETE : 0;
        zs.push_back(s);
      end
      foreach (zs[r]) host.submit(zs[r]);
      wait_records();

      foreach (ys[r]) expect_tb(ys[r], ST_DECODED, r == x.count - 1 ? TBF_CLOSED : 0);
      foreach (ys[r])
        tb_check(ys[r].recorded && !ys[r].final_status[4+FL_CRC_FAIL],
                 $sformatf("stimulus: %s failed its codeblock CRC", ys[r].describe()));
      expect_no_buffer(zs[1], FL_HDR_REJECT);
      foreach (zs[r])
        if (r != 1) expect_tb(zs[r], ST_DECODED, r == x.count - 1 ? TBF_CLOSED | TBF_INCOMPLETE : 0);
    endtask

    // -------------------------------------------------------------------------
    // Reset
    // -------------------------------------------------------------------------
    // A reset while a stored job's reads are out, once a burst has its last
    // beat, with a STATUS read in the first cycle after it. The buffer keeps
    // its bytes, and the stored job posted again decodes it.
    task t_stored_reset_mid();
      string shapes[2] = '{"", "spread"};
      host.init();
      load_table(0, "uniform", 1);
      foreach (shapes[f]) begin
        tb_job           w, s, again;
        logic [7:0]      old_bytes[$];
        longint unsigned base;
        int              span, done, out;
        int              changed = 0;
        int              waited = 0;
        w = process_first(1, layout_zc(), shapes[f]);
        base = w.sb_addr;
        span = w.sb_span();
        submit_and_send(w);
        wait_records();
        for (int i = 0; i < span; i++) old_bytes.push_back(dram.read_byte(base + i));

        dram.latency_at(base, base + span - 1, 0, 150, 1000);
        s = stored_job(w);
        host.submit(s);
        do begin
          @(posedge sys.clk);
          waited++;
          done = bursts_done(base, span, s.log_start);
          out = dram.stored_reads_out.exists(base) ? dram.stored_reads_out[base] : 0;
        end while (!(done > 0 && out > 0 && !host.apb_busy) && waited < 100000);
        tb_note($sformatf("reset in cycle %0d with %0d bursts of %s done and %0d out", sys.cycle,
                          done, s.describe(), out));
        tb_check(done > 0 && out > 0, "stimulus: no stored job's walk under way at the reset");
        reset_first_access();
        dram.lat_rules.delete();

        for (int i = 0; i < span; i++) if (dram.read_byte(base + i) !== old_bytes[i]) changed++;
        tb_check(changed == 0, $sformatf("%0d bytes of the buffer at %h changed by the reset stored job",
                                         changed, base));
        tb_check(!s.recorded, $sformatf("%s recorded although reset", s.describe()));

        // the model takes the buffer as memory holds it
        for (int i = 0; i < span; i++) sk_model_sb_set(base, i, dram.read_byte(base + i));
        sb.adopt_buffer(base, span);
        host.init();
        load_table(0, "uniform", 1);
        again = stored_job(w);
        again.name = "stored again";
        host.submit(again);
        wait_records();
        expect_seen_code(again, ST_DECODED);
      end
    endtask

    // -------------------------------------------------------------------------
    // Buffers left by flushes and failed writes
    // -------------------------------------------------------------------------
    // A stored job behind a length-error flush meets its pending header. A
    // stored job behind a flush whose header write failed meets the buffer
    // the flush could not cover and decodes it as its writer did.
    task t_stored_after_flush();
      string shapes[2] = '{"", "recommended"};
      host.init(3000);
      load_table(0, "uniform", 1);
      foreach (shapes[f]) begin
        tb_job           p, l, s1, q, a, s2, later, r;
        longint unsigned x;
        p = from_vector(V_HARQ_RV0);
        if (shapes[f] != "") set_sb4(p, shapes[f]);
        submit_and_send(p);
        wait_records();
        l = from_vector(V_HARQ_RV0);
        same_table(l, p);
        l.sb_addr = p.sb_addr;
        l.beat_delta = -1;
        l.packet_outcome = PKT_LENGTH;
        l.name = "new data, short packet";
        s1 = stored_job(p);
        s1.name = "stored on a length-error flush";
        submit_and_send(l);
        host.submit(s1);
        wait_records();

        q = from_vector(V_HARQ_RV0);
        if (shapes[f] != "") set_sb4(q, shapes[f]);
        x = q.sb_addr;
        submit_and_send(q);
        wait_records();
        dram.error_at(x, x + 31, 1, 1);
        a = from_vector(V_HARQ_RV0);
        same_table(a, q);
        a.sb_addr = x;
        a.send_packet = 0;
        a.packet_outcome = PKT_NONE;
        a.write_error = WERR_HEADER;
        a.name = "new data, no packet, flush header error";
        s2 = stored_job(q);
        s2.name = "stored on a failed flush";
        later = from_vector(V_SMOKE_BG2);
        host.submit(a);
        host.submit(s2);
        submit_and_send(later);
        wait_records();
        r = retransmission(q, V_HARQ_RV2);
        submit_and_send(r);
        wait_records();

        expect_seen_code(l, ST_LENGTH_ERROR);
        expect_no_buffer(s1, FL_HDR_REJECT);
        expect_seen_code(a, ST_NO_DATA);
        expect_flags(a, 1 << FL_WRITE_ERROR, 0);
        expect_seen_code(s2, ST_DECODED);
        expect_seen_code(later, ST_DECODED);
        expect_combined(r);
        if (shapes[f] == "") compare_repeat(q, s2, 0);
      end
    endtask

    // Stored jobs behind retransmissions whose data write or final header
    // write had an error response. Both headers are rejected, and the
    // retransmission after the stored job rejects them too.
    task t_stored_write_error();
      string shapes[2] = '{"", "spread"};
      int    kinds[2] = '{WERR_DATA, WERR_FINAL};
      host.init();
      load_table(0, "uniform", 1);
      foreach (shapes[f]) begin
        foreach (kinds[k]) begin
          tb_job           w, r, s, y;
          longint unsigned x;
          w = process_first(1, pick_small_zc(), shapes[f]);
          x = w.sb_addr;
          submit_and_send(w);
          wait_records();
          r = process_retx(w);
          r.write_error = kinds[k];
          r.name = kinds[k] == WERR_DATA ? "retx, data write error" : "retx, final header error";
          if (kinds[k] == WERR_DATA) dram.error_at(x + 64, x + 95, 1, 1);
          else dram.error_at(x, x + 31, 1, 1, 1);
          s = stored_job(r);
          s.name = {"stored behind ", r.name};
          y = process_retx(w);
          submit_and_send(r);
          host.submit(s);
          submit_and_send(y);
          wait_records();
          expect_flags(r, 1 << FL_WRITE_ERROR, 0);
          expect_no_buffer(s, FL_HDR_REJECT);
          expect_rejected(y);
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // Several stored jobs ahead of a write on their buffer
    // -------------------------------------------------------------------------
    // last data beat of every stored read burst at the buffer from log entry
    // from up to cycle upto
    function longint stored_last_beat(longint unsigned base, int span, int from, longint upto,
                                      output int bursts);
      longint last_beat = -1;
      bursts = 0;
      for (int i = from; i < dram.log.size(); i++) begin
        if (dram.log[i].cycle >= upto) break;
        if (dram.log[i].kind != LOG_AR || dram.log[i].id != AXI_ID_SOFT ||
            !dram.log[i].stored || dram.log[i].addr < base || dram.log[i].addr >= base + span)
          continue;
        bursts++;
        for (int n = i + 1; n < dram.log.size(); n++) begin
          if (dram.log[n].kind == LOG_R_LAST && dram.log[n].id == AXI_ID_SOFT &&
              dram.log[n].addr == dram.log[i].addr) begin
            if (dram.log[n].cycle > last_beat) last_beat = dram.log[n].cycle;
            break;
          end
        end
      end
      return last_beat;
    endfunction

    // Three stored jobs on one buffer with slow reads, then a retransmission
    // or a new-data job at once behind them with fast writes. Its first write
    // follows the last read beat of all three. The first and the third have
    // the same settings and agree exactly.
    task t_stored_run_then_retx();
      string cases[3] = '{"retx", "retx 4-bit", "new data"};
      host.init();
      load_table(0, "uniform", 1);
      load_weighted(1, "random");
      foreach (cases[c]) begin
        tb_job           w, y;
        tb_job           run[3];
        string           shape = cases[c] == "retx 4-bit" ? "recommended" : "";
        longint unsigned base;
        int              span, bursts;
        longint          write, last_beat, ready;
        w = process_first(1, ZC_MAX, shape);
        base = w.sb_addr;
        span = w.byte_span();
        submit_and_send(w);
        wait_records();

        dram.latency_at(base, base + span - 1, 0, 200, 1000);
        dram.latency_at(base, base + span - 1, 1, 60, 1000);
        dram.gap_pct = 40;
        foreach (run[i]) begin
          run[i] = stored_job(w);
          run[i].name = $sformatf("stored %0d of 3", i + 1);
        end
        run[1].ofs_bank = 1;
        set_termination(run[1], 2);
        run[1].max_iter = 12;
        if (cases[c] == "new data") begin
          y = process_first(1, w.zc, shape);
          y.sb_addr = base;
          y.name = "new data";
        end else begin
          y = process_retx(w);
        end
        foreach (run[i]) host.submit(run[i]);
        submit_and_send(y);
        wait_records();
        dram.lat_rules.delete();
        dram.gap_pct = 10;

        foreach (run[i]) expect_seen_code(run[i], ST_DECODED);
        if (y.new_data) expect_seen_code(y, ST_DECODED);
        else expect_combined(y);
        compare_repeat(run[0], run[2], 1);

        write = nth_access(LOG_AW, base, base + span - 1, run[0].log_start);
        last_beat = stored_last_beat(base, span, run[0].log_start, write < 0 ? 64'h7FFF_FFFF : write,
                                     bursts);
        ready = y.new_data ? y.accept_cycle : nth_access(LOG_AR, base, base, run[0].log_start, 3);
        tb_note($sformatf("%s: %0d stored read bursts before the first write, last read beat in cycle %0d; %s %s in cycle %0d, first write in cycle %0d",
                          cases[c], bursts, last_beat, y.describe(),
                          y.new_data ? "ready" : "header read", ready, write));
        tb_check(write > last_beat && bursts >= 3,
                 $sformatf("%s: first write of %s in cycle %0d, last stored read beat in cycle %0d, %0d bursts",
                           cases[c], y.describe(), write, last_beat, bursts));
        tb_check(stored_last_beat(base, span, run[0].log_start, 64'h7FFF_FFFF, bursts) == last_beat,
                 $sformatf("%s: a stored read burst of the buffer ends after the first write in cycle %0d",
                           cases[c], write));
        if (y.new_data)
          tb_check(ready >= 0 && ready < last_beat,
                   $sformatf("stimulus: %s: %s ready in cycle %0d, not before the last read beat in cycle %0d",
                             cases[c], y.describe(), ready, last_beat));
      end
    endtask

    // -------------------------------------------------------------------------
    // Descriptor fields of a stored job
    // -------------------------------------------------------------------------
    // qm, e, rv and llr_scale that break the stream rules have no effect on
    // a stored job, which decodes exactly as the plain stored job on the
    // same buffer.
    task t_stored_odd_fields();
      string shapes[2] = '{"", "recommended"};
      int    qms[6] = '{0, 3, 5, 7, 9, 15};
      int    es[4];
      es = '{0, E_MAX + 1, 65535, 7};
      host.init();
      load_table(0, "uniform", 1);
      foreach (shapes[f]) begin
        tb_job first, w, plain;
        tb_job odd[$];
        w = writer_process(1, first, shapes[f]);
        submit_and_send(first);
        submit_and_send(w);
        wait_records();
        plain = stored_job(w);
        host.submit(plain);
        for (int i = 0; i < 6; i++) begin
          tb_job s = stored_job(w);
          s.qm = qms[i];
          s.e = es[i % 4];
          s.rv = rng.range(0, 3);
          s.llr_scale = i % 2 == 0 ? 0 : 255;
          s.name = $sformatf("stored, qm %0d e %0d llr_scale %0d", s.qm, s.e, s.llr_scale);
          host.submit(s);
          odd.push_back(s);
        end
        wait_records();
        expect_seen_code(plain, ST_DECODED);
        foreach (odd[i]) begin
          expect_seen_code(odd[i], ST_DECODED);
          compare_repeat(plain, odd[i], 1);
        end
      end
    endtask

    // Stored jobs with min_iter equal to max_iter and early termination on,
    // at the iteration and the layer level, on buffers whose codeword passes
    // the termination test at once. No stop comes before max_iter.
    task t_stored_min_max_iter();
      int limits[4] = '{1, 2, 5, 32};
      host.init();
      load_table(0, "uniform", 1);
      for (int p = 0; p < 2; p++) begin
        tb_job first, w;
        tb_job runs[$];
        first = process_first(1 + p, pick_small_zc(), p == 1 ? "recommended" : "");
        clean_codeword(first);
        first.crc_type = 1 + p;
        first.et_enable = 1;
        first.min_iter = 1;
        first.max_iter = 4;
        submit_and_send(first);
        wait_records();
        w = first;
        foreach (limits[i]) begin
          for (int layer = 0; layer < 2; layer++) begin
            tb_job s = stored_job(w);
            s.min_iter = limits[i];
            s.max_iter = limits[i];
            s.et_enable = 1;
            s.et_layer = layer;
            s.name = $sformatf("stored, min = max = %0d, et_layer %0d", limits[i], layer);
            host.submit(s);
            runs.push_back(s);
          end
        end
        wait_records();
        foreach (runs[i]) begin
          tb_job s = runs[i];
          expect_seen_code(s, ST_DECODED);
          tb_check(s.recorded && s.record_iters() == s.max_iter &&
                   !s.record_raw[20+FL_EARLY_TERM] && !s.record_raw[20+FL_CAPPED] &&
                   s.record_stop() == s.record_raw[53:48] - 1,
                   $sformatf("%s: iterations %0d, stop_pos %0d of R %0d, status %h", s.describe(),
                             s.record_iters(), s.record_stop(), s.record_raw[53:48],
                             s.record_raw[31:16]));
        end
        tb_check(sk_model_job_iters(first.handle) == 1 && first.recorded &&
                 first.record_raw[20+FL_EARLY_TERM],
                 $sformatf("stimulus: %s ran %0d iterations", first.describe(),
                           sk_model_job_iters(first.handle)));
      end
    endtask

    // -------------------------------------------------------------------------
    // Deadlines, time loads and pairing
    // -------------------------------------------------------------------------
    // Stored jobs whose minimum iterations cannot fit, between stream jobs:
    // half jobs of one geometry behind a leader, where the skipped stored job
    // may pair, and full jobs, one deadline in the past and one ahead but
    // too close.
    task t_stored_deadline_between();
      tb_job w, v, lead, a, s, b, x, t, u, z;
      pair_setup();
      w = half_job(1, 8);
      v = full_job(2, 6);
      pair_submit(w);
      pair_submit(v);
      wait_records(300000);

      lead = leader_job();
      a = partner(w);
      s = stored_job(w);
      s.deadline = timer.time_at(sys.cycle) + 300;
      s.name = "stored, deadline too close";
      b = partner(w);
      pair_submit(lead);
      pair_submit(a);
      pair_submit(s);
      pair_submit(b);
      x = full_job(2, 4);
      t = stored_job(v);
      t.deadline = 100;
      t.name = "stored, deadline past";
      u = stored_job(v);
      u.deadline = timer.time_at(sys.cycle) + 3000;
      u.min_iter = 20;
      u.max_iter = 24;
      u.name = "stored, min_iter too long for the deadline";
      z = full_job(1, 4);
      pair_submit(x);
      pair_submit(t);
      pair_submit(u);
      pair_submit(z);
      wait_records(400000);
      expect_seen_code(s, ST_DEADLINE);
      expect_seen_code(t, ST_DEADLINE);
      expect_seen_code(u, ST_DEADLINE);
      expect_seen_code(a, ST_DECODED);
      expect_seen_code(b, ST_DECODED);
      expect_seen_code(x, ST_DECODED);
      expect_seen_code(z, ST_DECODED);
      tb_note($sformatf("%s paired %0b, %s paired %0b", a.describe(), a.paired, s.describe(),
                        s.paired));
    endtask

    // CTRL.pair_disable toggled at random while matching stored half jobs
    // are queued and loaded behind leaders. Ahead of the toggles, one stored
    // half pair is posted with pairing held off and one with it held on.
    task t_stored_pair_toggle();
      tb_job wa, wb;
      tb_job jobs[$];
      tb_job lone[$];
      tb_job held_on[$];
      bit    off = 0;
      int    toggles = 0;
      int    alone = 0;
      int    toggled_alone = 0;
      pair_setup();
      wa = half_job(1, 8);
      wb = partner(wa);
      pair_submit(wa);
      pair_submit(wb);
      wait_records(300000);

      // Set pair_disable before the lone stored jobs are posted and clear it
      // only after their records. Every decode start that could take either
      // of them then samples the bit set and starts it alone (Interface
      // Specification, section 17.3).
      pair_disable(1);
      pair_submit(leader_job(rng.range(3, 8)));
      for (int k = 0; k < 2; k++) begin
        tb_job s = stored_job(k == 0 ? wa : wb);
        s.name = "stored half, pairing held off";
        pair_submit(s);
        expect_alone(s);
        lone.push_back(s);
      end
      wait_records(300000);
      pair_disable(0);

      // stored pair with pairing held on
      pair_submit(leader_job(rng.range(3, 8)));
      for (int k = 0; k < 2; k++) begin
        tb_job s = stored_job(k == 0 ? wa : wb);
        s.name = "stored half, pairing held on";
        pair_submit(s);
        held_on.push_back(s);
      end
      expect_pair(held_on[0], held_on[1]);
      wait_records(300000);

      // groups under random toggles
      for (int g = 0; g < 4; g++) begin
        pair_submit(leader_job(rng.range(3, 8)));
        for (int k = 0; k < 2; k++) begin
          tb_job s = stored_job(k == 0 ? wa : wb);
          s.name = $sformatf("stored half, group %0d", g);
          pair_submit(s);
          jobs.push_back(s);
        end
        if (g == 2) begin
          tb_job p = partner(wa);
          pair_submit(p);
          pair_submit(stored_job(wb));
        end
      end
      while ((sb.outstanding() > 0 || toggles < 4) && toggles < 200) begin
        cycles(rng.range(150, 1500));
        off = !off;
        pair_disable(off);
        toggles++;
      end
      wait_records(400000);
      pair_disable(0);

      foreach (lone[i]) expect_seen_code(lone[i], ST_DECODED);
      foreach (held_on[i]) expect_seen_code(held_on[i], ST_DECODED);
      foreach (jobs[i]) expect_seen_code(jobs[i], ST_DECODED);
      foreach (lone[i]) if (lone[i].recorded && !lone[i].paired) alone++;
      foreach (jobs[i]) if (!jobs[i].paired) toggled_alone++;
      foreach (lone[i])
        tb_note($sformatf("%s decoded alone %0b, t_start %0d", lone[i].describe(),
                          lone[i].recorded && !lone[i].paired, lone[i].record_t_start));
      tb_note($sformatf("pair_disable toggled %0d times, %0d paired records, %0d of %0d toggled stored jobs alone",
                        toggles, sb.paired_count(), toggled_alone, jobs.size()));
      tb_check(toggles >= 4 && sb.paired_count() > 0 && alone > 0,
               $sformatf("stimulus: pair_disable toggled %0d times, %0d paired records, %0d stored jobs alone",
                         toggles, sb.paired_count(), alone));
    endtask

    // Time loads during stored decodes: forward so that a later boundary no
    // longer fits, forward past the deadline in the last iteration, and back
    task t_stored_time_load();
      tb_job  w;
      tb_job  runs[3];
      longint start, load_cycle;
      int     period;
      host.init();
      load_table(0, "zero");
      w = process_first(1, layout_zc());
      submit_and_send(w);
      wait_records();
      for (int c = 0; c < 3; c++) begin
        tb_job s = stored_job(w);
        s.et_enable = 0;
        s.min_iter = 1;
        s.max_iter = 10;
        s.deadline = timer.time_at(sys.cycle) + 400000;
        s.name = c == 0 ? "stored, stopped by a time load" :
                 c == 1 ? "stored, late after a time load" : "stored, time loaded back";
        host.submit(s);
        runs[c] = s;
        period = sk_model_period(s.bg - 1, sk_model_job_rows(s.handle));
        wait_decoding(s, start);
        case (c)
          0: begin
            load_cycle = start + decode_time(s, 3);
            timer.request_load(load_cycle, s.deadline - 2 * period - 10);
          end
          1: begin
            load_cycle = start + decode_time(s, s.max_iter - 1) + period / 2;
            timer.request_load(load_cycle, s.deadline - period / 4);
          end
          default: begin
            load_cycle = start + decode_time(s, 2);
            timer.request_load(load_cycle, 64'd1000);
          end
        endcase
        while (sys.cycle <= load_cycle + 1) @(posedge sys.clk);
        check_time_load_any(load_cycle, start, start + decode_time(s, s.max_iter));
        wait_records();
      end
      tb_check(runs[0].recorded && runs[0].record_iters() < runs[0].max_iter &&
               !runs[0].record_raw[20+FL_LATE],
               $sformatf("stimulus: %s ran %0d iterations", runs[0].describe(),
                         runs[0].record_iters()));
      tb_check(runs[1].recorded && runs[1].record_raw[20+FL_LATE] &&
               runs[1].record_iters() == runs[1].max_iter,
               $sformatf("%s: status %h, iterations %0d, expected LATE after %0d", runs[1].describe(),
                         runs[1].record_raw[31:16], runs[1].record_iters(), runs[1].max_iter));
      tb_check(runs[2].recorded && runs[2].record_iters() == runs[2].max_iter &&
               !runs[2].record_raw[20+FL_LATE] && runs[2].record_raw[19:16] == ST_DECODED,
               $sformatf("%s: status %h, iterations %0d", runs[2].describe(),
                         runs[2].record_raw[31:16], runs[2].record_iters()));
    endtask

    // a time load that lands inside the decode, in either direction
    function void check_time_load_any(longint load_cycle, longint start, longint finish);
      tb_note($sformatf("time load in cycle %0d: time %0d to %0d, decode from cycle %0d to %0d",
                        load_cycle, timer.time_at(load_cycle), timer.time_at(load_cycle + 1),
                        start, finish));
      tb_check(timer.loaded_between(load_cycle, load_cycle + 1) && load_cycle > start &&
               load_cycle < finish,
               $sformatf("stimulus: time load in cycle %0d outside the decode, cycles %0d to %0d",
                         load_cycle, start, finish));
    endfunction

    // -------------------------------------------------------------------------
    // Buffers the host wrote, and extreme level tables
    // -------------------------------------------------------------------------
    // header beat of a buffer, Interface Specification section 10.2
    function logic [255:0] host_header(tb_job j, logic [67:0] coverage, bit zero_old);
      logic [255:0] h = '0;
      h[15:0] = HDR_MAGIC;
      h[16] = j.bg == 2;
      h[19] = zero_old;
      h[20] = j.nibbles();
      h[40:32] = j.zc;
      h[63:48] = j.ncb;
      h[79:64] = j.filler;
      h[111:96] = 16'hBEEF;
      h[195:128] = coverage;
      for (int i = 1; i < SB_LEVELS; i++) h[192+8*i+:MAG_W] = j.sb_levels[i];
      return h;
    endfunction

    // Every byte of a buffer of the job's span from the testbench, with the
    // model told each one
    function void host_buffer(tb_job j, logic [255:0] header, ref logic [7:0] data[$]);
      int span = j.byte_span();
      for (int b = 0; b < span; b++) begin
        logic [7:0] value = b < 32 ? header[8*b+:8] : b - 32 < data.size() ? data[b-32] : 8'h00;
        dram.write_byte(j.sb_addr + b, value);
        sk_model_sb_set(j.sb_addr, b, value);
      end
      dram.add_buffer(j.sb_addr, span);
      sb.adopt_buffer(j.sb_addr, span);
    endfunction

    // R = max(4, c_max - Kb + 1), at most the graph's rows
    function int rows_of(tb_job j, logic [67:0] coverage);
      int c_max = -1;
      int rows;
      for (int c = 0; c < 68; c++) if (coverage[c]) c_max = c;
      rows = c_max - (j.bg == 1 ? 22 : 10) + 1;
      if (rows < 4) rows = 4;
      if (rows > (j.bg == 1 ? 46 : 42)) rows = j.bg == 1 ? 46 : 42;
      return rows;
    endfunction

    // Byte buffers written by the host: every byte value, fillers and the
    // tail past Ncb written with junk, zero_old set, level bits in a byte
    // header, and coverage empty, full, random or with a gap. 4-bit buffers
    // with every nibble, 0x8 included. Last, a BG2 coverage with a bit above
    // the graph's 52 columns, which gives R = 42.
    task t_stored_host_buffer();
      logic [67:0] coverages[4];
      tb_job       jobs[$];
      logic [67:0] used[$];
      int          outside = 0;
      int          negative_zero = 0;
      host.init();
      load_table(0, "uniform", 1);
      for (int n = 0; n < 9; n++) begin
        tb_job        j = new(next_id++, 1 + n % 2, pick_small_zc());
        logic [7:0]   data[$];
        logic [255:0] h;
        logic [67:0]  coverage;
        int           count;
        j.stored = 1;
        j.new_data = 0;
        j.send_packet = 0;
        j.filler = rng.chance(50) ? rng.range(1, j.zc) : 0;
        j.ncb = rng.chance(50) ? j.ncb : j.k_full() - 2 * j.zc + 1 + rng.range(0, 3 * j.zc);
        j.crc_type = rng.range(0, 3);
        j.max_iter = rng.range(2, 6);
        j.sb_addr = new_buffer();
        j.name = "host buffer";
        if (n >= 4) set_sb4(j, n % 2 == 0 ? "low" : "high");
        else level_table("random", j.sb_levels);
        coverages[0] = '0;
        coverages[1] = '0;
        coverages[2] = '0;
        coverages[2][(j.bg == 1 ? 22 : 10) + rng.range(4, 12)] = 1'b1;
        coverages[2][rng.range(0, 10)] = 1'b1;
        coverages[3] = '0;
        for (int c = 0; c < (j.bg == 1 ? 68 : 52); c++) begin
          coverages[1][c] = 1'b1;
          coverages[3][c] = rng.chance(50);
        end
        coverage = coverages[n % 4];
        if (n == 8) begin
          j.bg = 2;
          j.ncb = 50 * j.zc;
          j.filler = 0;
          coverage = '0;
          coverage[rng.range(52, 67)] = 1'b1;
          coverage[rng.range(0, 51)] = 1'b1;
          j.name = "host buffer, coverage above the BG2 columns";
        end
        count = j.nibbles() ? 32 * ((j.ncb + 63) / 64) : 32 * ((j.ncb + 31) / 32);
        for (int b = 0; b < count; b++) begin
          logic [7:0] value = 8'(rng.range(0, 255));
          data.push_back(value);
          if (!j.nibbles() && b < j.ncb && !j.filler_at(b) &&
              (int'(byte'(value)) > MAG_MAX || int'(byte'(value)) < -MAG_MAX))
            outside++;
          if (j.nibbles() && value[3:0] == 4'h8 && 2 * b < j.ncb) negative_zero++;
          if (j.nibbles() && value[7:4] == 4'h8 && 2 * b + 1 < j.ncb) negative_zero++;
        end
        if (!j.nibbles()) j.sb_levels[3] = 5'(rng.range(0, 31));
        h = host_header(j, coverage, n % 3 == 0);
        if (!j.nibbles()) for (int i = 1; i < SB_LEVELS; i++) h[192+8*i+:MAG_W] = 5'(rng.range(0, 31));
        host_buffer(j, h, data);
        // the last case goes in alone, after the others have their records
        if (n == 8) wait_records();
        host.submit(j);
        jobs.push_back(j);
        used.push_back(coverage);
      end
      wait_records();
      foreach (jobs[i]) begin
        expect_seen_code(jobs[i], ST_DECODED);
        tb_check(jobs[i].recorded && jobs[i].record_raw[53:48] == rows_of(jobs[i], used[i]),
                 $sformatf("%s: rows %0d, coverage %h gives R = %0d", jobs[i].describe(),
                           jobs[i].record_raw[53:48], used[i], rows_of(jobs[i], used[i])));
      end
      tb_note($sformatf("host buffers: %0d bytes beyond +-31, %0d nibbles 0x8", outside,
                        negative_zero));
      tb_check(outside > 0 && negative_zero > 0,
               "stimulus: no byte beyond +-31 or no nibble 0x8 in the host buffers");
    endtask

    // 4-bit HARQ processes with the lowest and the highest level tables, then
    // stored jobs on them in both termination modes
    task t_stored_sb4_extreme();
      string shapes[2] = '{"low", "high"};
      host.init();
      load_table(0, "uniform", 1);
      load_weighted(1, "random");
      foreach (shapes[f]) begin
        for (int p = 0; p < 2; p++) begin
          tb_job first, r, s1, s2;
          r = writer_process(1, first, shapes[f]);
          submit_and_send(first);
          submit_and_send(r);
          s1 = stored_job(r);
          s2 = stored_job(r);
          s2.ofs_bank = 1;
          set_termination(s2, 2);
          s2.max_iter = 12;
          host.submit(s1);
          host.submit(s2);
          wait_records();
          expect_combined(r);
          expect_seen_code(s1, ST_DECODED);
          expect_seen_code(s2, ST_DECODED);
          tb_note($sformatf("%s: %0d positions load other values than the writer's", s1.describe(),
                            loads_differing(r, s1)));
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // Packet order, latency and backpressure
    // -------------------------------------------------------------------------
    // A stored job at the head while packets of later stream jobs arrive out
    // of order: C's packet ends A and B, a late packet of A is drained as a
    // stray, D's packet is taken. Then stored jobs between every stream job
    // and a packet that skips one.
    task t_stored_out_of_order();
      tb_job w, s, a, b, c, d, s1, e, s2, g, s3, h;
      logic [31:0] value;
      host.dring_size = 16;
      host.init();
      load_table(0, "zero");
      w = from_vector(V_HARQ_RV0);
      submit_and_send(w);
      wait_records();

      s = stored_job(w);
      a = from_vector(V_SMOKE_BG2);
      b = from_vector(V_BG2_ZC32);
      c = from_vector(V_SMOKE_BG1);
      d = from_vector(V_SMOKE_BG2);
      a.send_packet = 0;
      a.packet_outcome = PKT_NONE;
      b.send_packet = 0;
      b.packet_outcome = PKT_NONE;
      host.submit(s);
      host.submit(a);
      host.submit(b);
      host.submit(c);
      host.submit(d);
      wait_head(host.tail);
      source.send(c);
      stored_packet(a.job_id, a.beats());
      source.send(d);
      wait_records();
      expect_seen_code(s, ST_DECODED);
      expect_seen_code(a, ST_NO_DATA);
      expect_seen_code(b, ST_NO_DATA);
      expect_seen_code(c, ST_DECODED);
      expect_seen_code(d, ST_DECODED);
      host.read(REG_STRAY_COUNT, value);
      tb_check(value == 1, $sformatf("STRAY_COUNT %0d, expected 1", value));

      s1 = stored_job(w);
      e = from_vector(V_SMOKE_BG2);
      s2 = stored_job(w);
      g = from_vector(V_BG2_ZC32);
      s3 = stored_job(w);
      h = from_vector(V_SMOKE_BG1);
      e.send_packet = 0;
      e.packet_outcome = PKT_NONE;
      host.submit(s1);
      host.submit(e);
      host.submit(s2);
      host.submit(g);
      host.submit(s3);
      host.submit(h);
      wait_head(host.tail);
      source.send(g);
      source.send(h);
      wait_records();
      expect_seen_code(e, ST_NO_DATA);
      expect_seen_code(s1, ST_DECODED);
      expect_seen_code(s2, ST_DECODED);
      expect_seen_code(s3, ST_DECODED);
      expect_seen_code(g, ST_DECODED);
      expect_seen_code(h, ST_DECODED);
      if (s1.recorded && e.recorded) cover_hit("stored_passed_over");
    endtask

    // Read latency fixed at the DRAM model's largest, 200 cycles, and an
    // output sink ready one cycle in ten, with stored jobs of both formats,
    // half stored pairs and retransmissions between them
    task t_stored_slow_axi();
      tb_job writers[$];
      pair_setup();
      dram.lat_min = 200;
      dram.lat_max = 200;
      sink.ready_pct = 10;
      for (int p = 0; p < 4; p++) begin
        tb_job first, r;
        if (p == 3) begin
          first = process_first(1, ZC_MAX, "recommended");
          r = process_retx(first);
        end else begin
          r = writer_process(1, first, p % 2 == 1 ? "recommended" : "");
        end
        submit_and_send(first);
        submit_and_send(r);
        writers.push_back(r);
      end
      wait_records(600000);
      for (int round = 0; round < 2; round++) begin
        foreach (writers[i]) begin
          tb_job s = stored_job(writers[i]);
          host.submit(s);
          if (round == 1 && i == 2) submit_and_send(process_retx(writers[i]));
        end
        begin
          tb_job a = half_job(1, 8);
          pair_submit(a);
          wait_records(600000);
          pair_submit(leader_job(4));
          pair_submit(stored_job(a));
          pair_submit(stored_job(a));
        end
      end
      wait_records(800000);
      sink.ready_pct = 70;
      dram.lat_min = 60;
      dram.lat_max = 200;
    endtask

    // -------------------------------------------------------------------------
    // Throughput
    // -------------------------------------------------------------------------
    // Back-to-back stored jobs at BG1, Zc 384 and 8 iterations on buffers that
    // HARQ processes wrote first
    task t_throughput_stored(string shape = "", bit traced = 0);
      tb_job  writers[$], jobs[$];
      int     count = 6;
      longint gap_max = 0;
      if (ZC_MAX < 384) begin
        tb_error("throughput_stored runs on the product build");
        return;
      end
      void'($value$plusargs("jobs=%d", count));
      host.init();
      load_table(0, "uniform", 1);
      source.gap_pct = 0;
      sink.ready_pct = 100;
      for (int i = 0; i < count; i++) begin
        tb_job first = large_job(1, 2, 25344, 0, 66 * 384, 0, 0);
        tb_job r;
        if (shape != "") set_sb4(first, shape);
        first.et_enable = 0;
        first.min_iter = 1;
        first.max_iter = 8;
        r = process_retx(first);
        r.qm = 8;
        r.e = 8 * 2000;
        noisy_zero_codeword(r);
        if (traced) begin
          trace_on(first);
          trace_on(r);
        end
        submit_and_send(first);
        submit_and_send(r);
        writers.push_back(r);
      end
      wait_records();
      foreach (writers[i]) begin
        tb_job s = stored_job(writers[i]);
        s.et_enable = 0;
        s.min_iter = 1;
        s.max_iter = 8;
        if (traced) trace_on(s);
        jobs.push_back(s);
        host.submit(s);
      end
      wait_records();
      if (traced) check_traces(jobs);

      foreach (jobs[i]) begin
        expect_seen_code(jobs[i], ST_DECODED);
        tb_check(sk_model_job_rows(jobs[i].handle) == 46,
                 $sformatf("stimulus: %s has R = %0d", jobs[i].describe(),
                           sk_model_job_rows(jobs[i].handle)));
      end
      for (int i = 1; i < jobs.size(); i++) begin
        longint gap = jobs[i].finish_cycle - jobs[i-1].finish_cycle;
        int decode_time = sk_model_job_cycles(jobs[i].handle);
        tb_note($sformatf("THROUGHPUT stored job %0d: finish %0d cycles after the previous, T = %0d, start %0d cycles after the previous finish",
                          jobs[i].job_id, gap, decode_time,
                          jobs[i].decode_cycle - jobs[i-1].finish_cycle));
        tb_check(jobs[i].finish_cycle >= 0 && gap <= decode_time + 64,
                 $sformatf("stored job %0d finished %0d cycles after the previous, limit T + 64 = %0d",
                           jobs[i].job_id, gap, decode_time + 64));
        if (gap > gap_max) gap_max = gap;
      end
      tb_note($sformatf("THROUGHPUT stored jobs (%s format): largest completion spacing %0d cycles, limit T + 64 = %0d",
                        shape == "" ? "byte" : "4-bit", gap_max,
                        sk_model_decode_time(0, 46, 8) + 64));
    endtask

    // =========================================================================
    // Convergence trace and decode counters
    // =========================================================================
    // -------------------------------------------------------------------------
    // Trace areas
    // -------------------------------------------------------------------------
    // A traced job gets a fresh area filled with the marker byte. With an
    // offset the address is moved off the area's start, and the next area is
    // kept free as well, so a burst at the moved address would land in
    // marked bytes.
    function void trace_on(tb_job j, int offset = 0);
      trace_at(j, trace_area(next_trace % TRACE_AREAS) + offset);
      next_trace++;
      if (offset != 0) begin
        mark_trace_area(trace_area(next_trace % TRACE_AREAS));
        next_trace++;
      end
    endfunction

    function void trace_at(tb_job j, longint unsigned addr);
      j.trace = 1;
      j.trace_addr = addr;
      mark_trace_area(addr & ~64'(TRACE_BYTES - 1));
    endfunction

    // trace bit 0 with an address of no use, in a marked area of its own
    function void trace_ignored(tb_job j);
      trace_on(j, rng.range(1, TRACE_BYTES - 1));
      j.trace = 0;
    endfunction

    function void mark_trace_area(longint unsigned addr);
      for (int i = 0; i < TRACE_BYTES; i++) dram.write_byte(addr + i, TRACE_MARK);
    endfunction

    function int trace_window(tb_job j);
      return j.trace_addr % TRACE_BYTES == 0 ? TRACE_BYTES : 2 * TRACE_BYTES;
    endfunction

    function bit trace_area_marked(tb_job j);
      longint unsigned base = j.trace_addr & ~64'(TRACE_BYTES - 1);
      for (int i = 0; i < trace_window(j); i++)
        if (dram.read_byte(base + i) !== TRACE_MARK) return 0;
      return 1;
    endfunction

    // word w of a trace sits in beat w / 8, bits 32 (w % 8) upwards
    function void trace_read(longint unsigned addr, output logic [31:0] words[TRACE_WORDS]);
      for (int w = 0; w < TRACE_WORDS; w++) begin
        logic [255:0] beat = dram.read_beat(addr + BEAT_BYTES * (w / TRACE_WORDS_PER_BEAT));
        words[w] = beat[32*(w%TRACE_WORDS_PER_BEAT)+:32];
      end
    endfunction

    function void compare_traces(tb_job a, tb_job b);
      int differ = 0;
      int first = -1;
      for (int i = 0; i < TRACE_BYTES; i++) begin
        if (dram.read_byte(a.trace_addr + i) !== dram.read_byte(b.trace_addr + i)) begin
          if (first < 0) first = i;
          differ++;
        end
      end
      tb_check(differ == 0,
               $sformatf("traces of %s and %s differ in %0d bytes, the first at byte %0d",
                         a.describe(), b.describe(), differ, first));
    endfunction

    // -------------------------------------------------------------------------
    // Trace and record writes on the bus
    // -------------------------------------------------------------------------
    // writes and responses of ID 3 that touch a job's trace window
    function void trace_log(tb_job j, output tb_axi_event_t writes[$],
                            output tb_axi_event_t responses[$]);
      longint unsigned lo = j.trace_addr & ~64'(TRACE_BYTES - 1);
      longint unsigned hi = lo + trace_window(j) - 1;
      writes.delete();
      responses.delete();
      for (int i = j.log_start; i < dram.log.size(); i++) begin
        tb_axi_event_t ev = dram.log[i];
        if (!(ev.kind inside {LOG_AW, LOG_B})) continue;
        if (ev.addr + BEAT_BYTES * (ev.len + 1) - 1 < lo || ev.addr > hi) continue;
        if (ev.kind == LOG_AW) writes.push_back(ev);
        else responses.push_back(ev);
      end
    endfunction

    function bit in_cring(longint unsigned addr);
      return addr >= host.cring_base && addr < host.cring_base + CPL_BYTES * host.cring_size;
    endfunction

    // The record write of a job: the cycle of its address, of its response and
    // whether the response was an error; -1 for a record never written
    function void record_events(tb_job j, output longint issued, output longint done,
                                output bit err);
      int at = -1;
      issued = -1;
      done = -1;
      err = 0;
      for (int i = j.log_start; i < dram.log.size() && at < 0; i++)
        if (dram.log[i].kind == LOG_B && dram.log[i].id == AXI_ID_CPL &&
            in_cring(dram.log[i].addr) && dram.log[i].word0[15:0] == j.job_id[15:0])
          at = i;
      if (at < 0) return;
      done = dram.log[at].cycle;
      err = dram.log[at].err;
      for (int i = at - 1; i >= j.log_start && issued < 0; i--)
        if (dram.log[i].kind == LOG_AW && dram.log[i].id == AXI_ID_CPL &&
            dram.log[i].addr == dram.log[at].addr)
          issued = dram.log[i].cycle;
    endfunction

    function longint record_done(tb_job j);
      longint issued, done;
      bit     err;
      record_events(j, issued, done, err);
      return err ? -1 : done;
    endfunction

    // -------------------------------------------------------------------------
    // Trace check
    // -------------------------------------------------------------------------
    // A job without a trace writes nothing to its window. A traced job that
    // is not INVALID has one 4-beat burst at its address, answered before the
    // record's address is issued, and trace_error as that answer. Its words
    // are 0 unless DECODED and past the iterations run, within the count
    // bounds, and agree with the termination flags: an iteration from min_iter
    // on with a zero word ends a decode with termination on, and with et_layer
    // 0 NOT_CONFIRMED is set exactly when the last word is not 0.
    function void check_trace(tb_job j);
      tb_axi_event_t writes[$], responses[$];
      logic [31:0]   words[TRACE_WORDS];
      logic [15:0]   status;
      longint        issued, done;
      bit            record_err;
      int            iters, rows, stop, edges;
      string         name = j.describe();
      if (!j.recorded) begin
        tb_error($sformatf("%s: no record to check its trace against", name));
        return;
      end
      status = j.record_raw[31:16];
      trace_log(j, writes, responses);
      if (!j.trace || status[3:0] == ST_INVALID) begin
        tb_check(!j.record_raw[CPL_TRACE_ERROR],
                 $sformatf("%s: trace_error set without a trace", name));
        if (j.trace_addr == 0) return;
        tb_check(writes.size() == 0 && trace_area_marked(j),
                 $sformatf("%s (trace %0b, status %h): %0d writes at its trace address %h, area %s",
                           name, j.trace, status, writes.size(), j.trace_addr,
                           trace_area_marked(j) ? "unchanged" : "changed"));
        return;
      end

      tb_check(writes.size() == 1 && responses.size() == 1,
               $sformatf("%s: %0d trace writes and %0d responses at %h, expected one", name,
                         writes.size(), responses.size(), j.trace_addr));
      if (writes.size() == 0 || responses.size() == 0) return;
      tb_check(writes[0].id == AXI_ID_CPL && writes[0].addr == j.trace_addr &&
               writes[0].len == int'(AXI_LEN_TRACE),
               $sformatf("%s: trace write of ID %0d at %h with %0d beats, expected ID %0d at %h with %0d",
                         name, writes[0].id, writes[0].addr, writes[0].len + 1, AXI_ID_CPL,
                         j.trace_addr, AXI_LEN_TRACE + 1));
      record_events(j, issued, done, record_err);
      tb_check(issued > responses[0].cycle,
               $sformatf("%s: record issued in cycle %0d, its trace's response came in cycle %0d",
                         name, issued, responses[0].cycle));
      tb_check(j.record_raw[CPL_TRACE_ERROR] == responses[0].err,
               $sformatf("%s: trace_error %0b after a trace response %s", name,
                         j.record_raw[CPL_TRACE_ERROR], responses[0].err ? "with an error" : "OKAY"));
      if (responses[0].err) return;

      trace_read(j.trace_addr, words);
      if (status[3:0] != ST_DECODED) begin
        foreach (words[w])
          if (words[w] !== '0) begin
            tb_error($sformatf("%s: status %h, trace word %0d is %h, expected 0", name, status, w,
                               words[w]));
            break;
          end
        check_count++;
        return;
      end

      iters = int'(j.record_raw[37:32]);
      rows = int'(j.record_raw[53:48]);
      stop = j.record_stop();
      edges = j.bg == 1 ? EDGES_BG1 : EDGES_BG2;
      foreach (words[w]) begin
        int unsat = int'(words[w][TRACE_UNSAT_W-1:0]);
        int flips = int'(words[w][TRACE_WORD_W-1:TRACE_UNSAT_W]);
        int counted = w == iters - 1 ? stop + 1 : rows;
        if ($isunknown(words[w])) begin
          tb_error($sformatf("%s: trace word %0d unknown", name, w));
          return;
        end
        if (w >= iters) begin
          tb_check(words[w] == 0, $sformatf("%s: %0d iterations, trace word %0d is %h", name,
                                            iters, w, words[w]));
          continue;
        end
        tb_check(unsat <= counted * j.zc && flips <= edges * j.zc,
                 $sformatf("%s: iteration %0d unsat %0d flips %0d, bounds %0d and %0d", name,
                           w + 1, unsat, flips, counted * j.zc, edges * j.zc));
      end
      if (iters == 0) return;
      if (!j.et_enable || !j.et_layer)
        tb_check(status[4+FL_NOT_CONFIRMED] == (words[iters-1] != 0),
                 $sformatf("%s: NOT_CONFIRMED %0b, last word (iteration %0d) %h", name,
                           status[4+FL_NOT_CONFIRMED], iters, words[iters-1]));
      else if (!status[4+FL_NOT_CONFIRMED])
        tb_check(words[iters-1] == 0,
                 $sformatf("%s: confirmed after position %0d of iteration %0d, its word %h", name,
                           stop, iters, words[iters-1]));
      if (j.et_enable)
        for (int k = j.min_iter; k < iters; k++)
          tb_check(words[k-1] != 0,
                   $sformatf("%s: iteration %0d of %0d clean (word 0) with min_iter %0d, but the decode went on",
                             name, k, iters, j.min_iter));
    endfunction

    function void check_traces(tb_job jobs[$]);
      foreach (jobs[i]) check_trace(jobs[i]);
    endfunction

    // -------------------------------------------------------------------------
    // Counters
    // -------------------------------------------------------------------------
    task count_clear(output longint cycle);
      logic [31:0] rdata;
      bit          err;
      host.access(1, REG_CTRL, host.ctrl_value | (1 << CTRL_COUNT_CLEAR), 4'hF, rdata, err);
      tb_check(!err, "count_clear write gave PSLVERR");
      cycle = host.access_cycle;
      counter_since = cycle;
      tb_note($sformatf("count_clear in cycle %0d", cycle));
    endtask

    // Reads the nine counters, keeping each value with its access cycle for
    // the check at the end of the test. strays is the stray count that the
    // test knows at the read, -1 when it does not.
    task read_counters(output logic [31:0] values[TB_COUNTERS], input int strays = -1);
      for (int i = 0; i < TB_COUNTERS; i++) begin
        counter_read_t r;
        host.read(COUNTER_REGS[i], values[i]);
        r.cycle = host.access_cycle;
        r.since = counter_since;
        r.index = i;
        r.value = values[i];
        r.strays = strays;
        counter_reads.push_back(r);
      end
    endtask

    // one counter read back to back, each read kept for the check
    task poll_counter(int index, int reads);
      for (int n = 0; n < reads; n++) begin
        counter_read_t r;
        host.read(COUNTER_REGS[index], r.value);
        r.cycle = host.access_cycle;
        r.since = counter_since;
        r.index = index;
        r.strays = -1;
        counter_reads.push_back(r);
      end
    endtask

    // The cycles that BUSY_CYCLES counts for a job's decode: from t_s + 5 to
    // t_f + 4, because the count waits for the iteration caps
    function bit decode_span(tb_job j, output longint first, output longint last);
      longint start;
      if (j.handle < 0 || j.writes_seen == 0 || !sk_model_job_decoded(j.handle)) return 0;
      start = j.decode_cycle >= 0 ? j.decode_cycle :
              j.write_cycle[0] - sk_model_job_write_cycle(j.handle, 0);
      first = start + BUSY_LAG;
      last = start + sk_model_job_cycles(j.handle) + BUSY_LAG - 1;
      return 1;
    endfunction

    // Events from cycle since to cycle upto. A record counts at its OKAY
    // response until the writer halts. A decode start counts every cycle up to
    // the later finish of its jobs, and decodes never overlap otherwise.
    function longint unsigned counter_expect(tb_job jobs[$], int index, longint since,
                                             longint upto);
      longint unsigned n = 0;
      if (index == C_BUSY) begin
        longint last_of[longint];
        foreach (jobs[i]) begin
          longint first, last;
          if (!decode_span(jobs[i], first, last)) continue;
          if (!last_of.exists(first) || last_of[first] < last) last_of[first] = last;
        end
        foreach (last_of[first]) begin
          longint lo = first > since ? first : since;
          longint hi = last_of[first] < upto ? last_of[first] : upto;
          if (hi >= lo) n += hi - lo + 1;
        end
        return n;
      end
      foreach (jobs[i]) begin
        tb_job       j = jobs[i];
        longint      done;
        logic [15:0] status;
        if (!j.recorded) continue;
        done = record_done(j);
        if (done < 0 || done < since || done > upto) continue;
        if (counters_halted >= 0 && done > counters_halted) continue;
        status = j.record_raw[31:16];
        case (index)
          C_JOB:      n++;
          C_DECODE:   if (status[3:0] == ST_DECODED) n++;
          C_ITER:     if (status[3:0] == ST_DECODED) n += j.record_raw[37:32];
          C_ET:       if (status[4+FL_EARLY_TERM]) n++;
          C_CRC_FAIL: if (status[4+FL_CRC_FAIL]) n++;
          C_SKIP:     if (status[3:0] == ST_DEADLINE) n++;
          C_CAPPED:   if (status[4+FL_CAPPED]) n++;
          default:      ;
        endcase
      end
      return n;
    endfunction

    // Every counter read of the test: a read returns the events from the
    // last clear or reset up to the cycle before its access. Jobs without a
    // record that still decoded are listed in unrecorded.
    function void check_counter_reads();
      tb_job jobs[$] = sb.finished;
      int    wrong = 0;
      foreach (unrecorded[i]) jobs.push_back(unrecorded[i]);
      foreach (counter_reads[k]) begin
        counter_read_t   r = counter_reads[k];
        longint unsigned want;
        if (r.index == C_STRAY) begin
          if (r.strays < 0) continue;
          want = r.strays;
        end else begin
          want = counter_expect(jobs, r.index, r.since, r.cycle - 1);
        end
        if (r.value != 32'(want)) wrong++;
        tb_check(r.value == 32'(want),
                 $sformatf("%s read in cycle %0d is %0d, expected %0d (events from cycle %0d)",
                           COUNTER_NAMES[r.index], r.cycle, r.value, want, r.since));
      end
      tb_note($sformatf("counters: %0d reads checked, %0d wrong", counter_reads.size(), wrong));
    endfunction

    // Writes count_clear so that its access cycle is the cycle of a record's
    // write response. Once the record's last beat is in, the memory answers
    // in the due cycle when it draws no gap and no other ID is due, so a
    // clear set up for that cycle lands on it or the try is repeated.
    task clear_at_record_response(output longint clear_cycle, output bit placed);
      int held_gap = dram.gap_pct;
      int tries = 0;
      placed = 0;
      clear_cycle = -1;
      host.service_on = 0;
      dram.gap_pct = 0;
      while (host.apb_busy) @(posedge sys.clk);
      while (!placed && tries < 16) begin
        longint          due = -1;
        longint unsigned addr = 0;
        int              waited = 0;
        while (due < 0 && waited < 50000) begin
          @(negedge sys.clk);
          waited++;
          foreach (dram.b_q[i]) begin
            if (dram.b_q[i].id != AXI_ID_CPL) continue;
            if (in_cring(dram.b_q[i].addr) && dram.b_q[i].due > sys.cycle + 3) begin
              due = dram.b_q[i].due;
              addr = dram.b_q[i].addr;
            end
            break;
          end
        end
        if (due < 0) break;
        tries++;
        while (sys.cycle < due - 2) @(negedge sys.clk);
        count_clear(clear_cycle);
        cycles(3);
        for (int i = dram.log.size() - 1; i >= 0 && dram.log[i].cycle >= clear_cycle - 1; i--)
          if (dram.log[i].kind == LOG_B && dram.log[i].id == AXI_ID_CPL &&
              dram.log[i].addr == addr && dram.log[i].cycle == clear_cycle)
            placed = 1;
      end
      dram.gap_pct = held_gap;
      host.service_on = 1;
      tb_note($sformatf("count_clear in cycle %0d %s a record's write response, after %0d tries",
                        clear_cycle, placed ? "with" : "without", tries));
    endtask

    // A stray is drained only while a job awaits data and every descriptor
    // is fetched, so one job is queued without its packet, the stray sent,
    // and the job's packet after it.
    task send_stray(int tid, output tb_job waiting);
      tb_packet stray = new();
      waiting = from_vector(V_SMOKE_BG2);
      waiting.name = "behind a stray";
      host.submit(waiting);
      wait_head(host.tail);
      stray.tid = tid;
      for (int b = 0; b < 3; b++) begin
        stray.data.push_back({8{32'hA5A5_5A5A}});
        stray.last.push_back(b == 2);
      end
      source.send_raw(stray);
      source.send(waiting);
    endtask

    task wait_strays(int count);
      logic [31:0] value;
      int          polls = 0;
      do begin
        cycles(50);
        host.read(REG_STRAY_COUNT, value);
        polls++;
      end while (value != count && polls < 400);
      tb_check(value == count, $sformatf("STRAY_COUNT %0d, expected %0d", value, count));
    endtask

    // -------------------------------------------------------------------------
    // Jobs
    // -------------------------------------------------------------------------
    // 512-byte buffers packed into the slots of new_buffer
    function longint unsigned small_buffer();
      if (small_used == 0 || 512 * (small_used + 1) > SB_STRIDE) begin
        small_base = new_buffer();
        small_used = 0;
      end
      return small_base + 512 * small_used++;
    endfunction

    // BG2 at Zc 2 with R 4 and one iteration, the shortest decode
    function tb_job smallest_job(longint unsigned sb_addr);
      tb_job j = new(next_id++, 2, 2);
      j.qm = 2;
      j.e = 24;
      j.rv = 0;
      j.crc_type = 0;
      j.min_iter = 1;
      j.max_iter = 1;
      j.et_enable = 0;
      j.sb_addr = sb_addr;
      j.name = "smallest";
      noisy_zero_codeword(j);
      return j;
    endfunction

    // Noise drawn until the model ends the decode unconfirmed, so that the
    // last word run is not 0. Returns R.
    function int unconfirmed_noise(tb_job j, int flip_pct = 25);
      int status, iters, stop, rows;
      for (int t = 0; t < 300; t++) begin
        layer_noise(j, flip_pct, 1, 30);
        layer_probe(j, status, iters, stop, rows);
        if ((status & 15) == ST_DECODED && status[4+FL_NOT_CONFIRMED]) return rows;
      end
      tb_error($sformatf("stimulus: no noise found that leaves %s unconfirmed", j.describe()));
      return rows;
    endfunction

    // the same descriptor, LLRs and termination on a buffer of its own
    function tb_job twin_of(tb_job j);
      tb_job t = copy_job(j, j.ofs_bank);
      t.et_layer = j.et_layer;
      t.name = {j.name, " twin"};
      return t;
    endfunction

    // Each job decodes again alone in the lower side, traced, one at a time
    // so that nothing is loaded beside it. Trace, record and packet must
    // equal those of the first decode.
    task twins_alone(tb_job jobs[$]);
      tb_job twins[$];
      foreach (jobs[i]) begin
        tb_job t = twin_of(jobs[i]);
        trace_on(t);
        twins.push_back(t);
        pair_submit(t);
        wait_records();
        tb_check(t.app_sides == SIDES_LOWER || !t.half(),
                 $sformatf("stimulus: %s decoded on sides %b, not alone in the lower side",
                           t.describe(), t.app_sides));
        check_trace(t);
        compare_traces(jobs[i], t);
      end
      compare_runs(jobs, twins);
    endtask

    function void expect_sides(tb_job j, sides_t sides);
      tb_check(j.app_sides == sides, $sformatf("%s decoded on sides %b, expected %b", j.describe(),
                                               j.app_sides, sides));
    endfunction

    // -------------------------------------------------------------------------
    // How the decode ended
    // -------------------------------------------------------------------------
    // At caps of 1, 5 and 32 on noise no decode clears, with termination off
    // and on, a clean decode that runs on to its cap, and a cap that the
    // deadline sets. Untraced twins with an address of no use must end the same.
    task t_trace_cap();
      tb_job jobs[$], twins[$];
      tb_job capped;
      int    caps[3] = '{1, 5, 32};
      host.dring_size = 32;
      host.init();
      load_table(0, "uniform", 1);

      capped = from_vector(V_BG1_ZC32);
      capped.et_enable = 1;
      capped.et_layer = 1;
      capped.min_iter = 1;
      capped.max_iter = 32;
      void'(unconfirmed_noise(capped));
      capped.name = "deadline cap";
      capped.deadline = timer.time_at(sys.cycle) + 8000;
      trace_on(capped);
      submit_and_send(capped);

      foreach (caps[i]) begin
        tb_job j = from_vector(i == 1 ? V_BG1_ZC32 : V_BG2_ZC32);
        j.et_enable = i == 1;
        j.min_iter = 1;
        j.max_iter = caps[i];
        void'(unconfirmed_noise(j));
        j.name = "no convergence";
        jobs.push_back(j);
      end
      begin
        tb_job j = from_vector(V_BG2_ZC32);
        j.et_enable = 0;
        j.max_iter = 6;
        noisy_zero_codeword(j);
        j.name = "clean, runs on";
        jobs.push_back(j);
      end
      foreach (jobs[i]) begin
        tb_job t = twin_of(jobs[i]);
        trace_ignored(t);
        twins.push_back(t);
        trace_on(jobs[i]);
      end
      foreach (jobs[i]) begin
        submit_and_send(jobs[i]);
        submit_and_send(twins[i]);
      end
      wait_records(400000);

      jobs.push_back(capped);
      foreach (jobs[i]) begin
        tb_job j = jobs[i];
        expect_code(j, ST_DECODED);
        tb_check(j.record_iters() == int'(j.record_raw[45:40]),
                 $sformatf("%s: %0d iterations, cap %0d", j.describe(), j.record_iters(),
                           j.record_raw[45:40]));
      end
      foreach (caps[i])
        tb_check(jobs[i].record_iters() == caps[i] && jobs[i].record_raw[20+FL_NOT_CONFIRMED],
                 $sformatf("%s: %0d iterations, status %h, expected %0d unconfirmed",
                           jobs[i].describe(), jobs[i].record_iters(), jobs[i].record_raw[31:16],
                           caps[i]));
      tb_check(capped.record_raw[20+FL_CAPPED] && capped.record_iters() < capped.max_iter,
               $sformatf("stimulus: %s status %h, %0d iterations, not capped by its deadline",
                         capped.describe(), capped.record_raw[31:16], capped.record_iters()));
      check_traces(jobs);
      check_traces(twins);
      jobs.pop_back();
      compare_runs(jobs, twins);
    endtask

    // Iteration-level termination after noisy codewords and vectors, some
    // with min_iter above 1, and a clean codeword held to min_iter 3
    task t_trace_early_term();
      int    order[5] = '{V_SMOKE_BG1, V_BG1_REP, V_SMOKE_BG2, V_BG2_RV3, V_BG1_ZC32};
      tb_job jobs[$];
      int    early = 0;
      host.dring_size = 32;
      host.init();
      load_table(0, "uniform", 1);
      foreach (order[i]) begin
        tb_job j = from_vector(order[i]);
        j.et_enable = 1;
        j.min_iter = 1 + i % 3;
        j.max_iter = 8;
        jobs.push_back(j);
      end
      for (int i = 0; i < 4; i++) begin
        tb_job j = random_job(pick_small_zc());
        j.et_enable = 1;
        j.et_layer = 0;
        j.min_iter = 1 + i % 2;
        j.max_iter = 10;
        j.crc_type = 0;
        noisy_zero_codeword(j);
        j.name = "noisy";
        jobs.push_back(j);
      end
      begin
        tb_job j = from_vector(V_BG2_ZC32);
        j.et_enable = 1;
        j.min_iter = 3;
        j.max_iter = 8;
        clean_codeword(j);
        j.name = "clean, min_iter 3";
        jobs.push_back(j);
      end
      foreach (jobs[i]) begin
        trace_on(jobs[i]);
        submit_and_send(jobs[i]);
      end
      wait_records(400000);
      check_traces(jobs);
      foreach (jobs[i]) begin
        logic [31:0] words[TRACE_WORDS];
        if (!jobs[i].record_raw[20+FL_EARLY_TERM]) continue;
        early++;
        trace_read(jobs[i].trace_addr, words);
        tb_check(jobs[i].record_iters() >= jobs[i].min_iter &&
                 jobs[i].record_iters() < jobs[i].record_raw[45:40] &&
                 words[jobs[i].record_iters()-1] == 0 && words[jobs[i].record_iters()] == 0,
                 $sformatf("%s: early termination after %0d iterations (cap %0d), words %h and %h",
                           jobs[i].describe(), jobs[i].record_iters(), jobs[i].record_raw[45:40],
                           words[jobs[i].record_iters()-1], words[jobs[i].record_iters()]));
      end
      tb_check(early >= 4, $sformatf("stimulus: %0d early terminations, expected at least 4", early));
      tb_check(jobs[jobs.size()-1].record_iters() == 3,
               $sformatf("%s: %0d iterations, expected 3", jobs[jobs.size()-1].describe(),
                         jobs[jobs.size()-1].record_iters()));
    endtask

    // Layer-level stops after positions 0 and R - 1 and between, on both
    // graphs, at R 4 and with every row, and a stop that min_iter defers
    task t_trace_layer_stop();
      tb_job jobs[$];
      int    want[$];
      int    largest[2] = '{46, 42};
      layer_setup();
      for (int bg = 1; bg <= 2; bg++) begin
        for (int b = 0; b < 4; b++) begin
          tb_job j = layer_job(bg, 16, 0);
          void'(layer_find(j, b));
          jobs.push_back(j);
          want.push_back(b);
        end
        for (int k = 0; k < 3; k++) begin
          tb_job j = layer_job(bg, 4, 1);
          int    b = k == 0 ? 0 : k == 1 ? largest[bg-1] - 1 : 1 + rng.range(1, largest[bg-1] - 3);
          void'(layer_find(j, b));
          jobs.push_back(j);
          want.push_back(b);
        end
      end
      begin
        tb_job j = layer_job(2, 16, 1);
        clean_codeword(j);
        j.min_iter = 3;
        j.name = "layer deferred";
        jobs.push_back(j);
        want.push_back(-1);
      end
      foreach (jobs[i]) begin
        trace_on(jobs[i]);
        submit_and_send(jobs[i]);
      end
      wait_records(400000);
      foreach (jobs[i]) begin
        tb_job       j = jobs[i];
        logic [31:0] words[TRACE_WORDS];
        int          iters = j.record_iters();
        if (want[i] >= 0) expect_stop(j, sk_model_job_iters(j.handle), want[i], 1);
        else expect_stop(j, 3, int'(j.record_raw[53:48]) - 1, 1);
        trace_read(j.trace_addr, words);
        tb_check(iters > 0 && words[iters-1] == 0 && (iters == TRACE_WORDS || words[iters] == 0),
                 $sformatf("%s: stop after position %0d of iteration %0d, words %h and %h",
                           j.describe(), j.record_stop(), iters, words[iters > 0 ? iters - 1 : 0],
                           words[iters < TRACE_WORDS ? iters : 0]));
      end
      check_traces(jobs);
    endtask

    // Decodes that the boundary check after a time load ends after iteration
    // 3 of 8: termination off, iteration-level, layer-level, and one made
    // late. BUSY_CYCLES counts their decode times, not their time stamps.
    task t_trace_time_load();
      tb_job       jobs[$];
      logic [31:0] values[TB_COUNTERS];
      longint      cleared;
      string       kinds[4] = '{"off", "iteration", "layer", "late"};
      layer_setup();
      count_clear(cleared);
      foreach (kinds[n]) begin
        tb_job           j = layer_job(1 + n % 2, 4, 1);
        int              rows;
        longint          start, load_cycle;
        longint unsigned loaded;
        j.et_enable = kinds[n] != "off";
        j.et_layer = kinds[n] == "layer";
        j.max_iter = 8;
        rows = unconfirmed_noise(j);
        j.name = {"time load, ", kinds[n]};
        trace_on(j);
        jobs.push_back(j);
        time_load_run(j, rows, 3, 10, kinds[n] == "late", start, load_cycle, loaded);
        tb_check(j.recorded && j.record_iters() == 3 && j.record_raw[45:40] == 8 &&
                 j.record_raw[20+FL_LATE] == (kinds[n] == "late"),
                 $sformatf("%s: status %h, %0d iterations, cap %0d, expected 3 of 8", j.describe(),
                           j.record_raw[31:16], j.record_iters(), j.record_raw[45:40]));
      end
      read_counters(values);
      check_traces(jobs);
      check_counter_reads();
      tb_check(jobs[3].record_raw[255:192] - jobs[3].record_raw[191:128] !=
               longint'(sk_model_job_cycles(jobs[3].handle)),
               "stimulus: the late job's time stamps span its decode time");
    endtask

    // -------------------------------------------------------------------------
    // Jobs without a decode
    // -------------------------------------------------------------------------
    // Every code without a decode gets an all-zero trace
    task t_trace_no_decode();
      tb_job nodata, later, length, skip, no_bank, writer, no_buffer, after;
      tb_job jobs[$];
      host.dring_size = 32;
      host.init();
      load_table(0, "uniform", 1);
      invalidate_bank_1();

      nodata = from_vector(V_SMOKE_BG2);
      nodata.send_packet = 0;
      nodata.packet_outcome = PKT_NONE;
      later = from_vector(V_BG2_ZC32);
      length = from_vector(V_SMOKE_BG1);
      length.beat_delta = -1;
      length.packet_outcome = PKT_LENGTH;
      skip = from_vector(V_SMOKE_BG2);
      skip.deadline = 100;
      no_bank = from_vector(V_BG2_ZC32);
      no_bank.ofs_bank = 1;
      writer = from_vector(V_HARQ_RV0);
      no_buffer = stored_job(writer);
      no_buffer.sb_addr = new_buffer();
      no_buffer.name = "stored, never written";
      after = from_vector(V_SMOKE_BG1);
      jobs = '{nodata, later, length, skip, no_bank, no_buffer, after};
      foreach (jobs[i]) begin
        trace_on(jobs[i]);
        submit_and_send(jobs[i]);
      end
      wait_records();
      expect_code(nodata, ST_NO_DATA);
      expect_code(later, ST_DECODED);
      expect_code(length, ST_LENGTH_ERROR);
      expect_code(skip, ST_DEADLINE);
      expect_code(no_bank, ST_BANK_INVALID);
      expect_no_buffer(no_buffer, FL_HDR_REJECT);
      expect_code(after, ST_DECODED);
      check_traces(jobs);
    endtask

    // A traced job with trace_addr off its 128-byte boundary is INVALID and
    // writes no trace, stream or stored. An untraced job ignores any address,
    // and a traced one may use every address bit.
    task t_trace_unaligned();
      int    offsets[5] = '{64, 32, 1, 127, 96};
      tb_job writer, stored, high, other_rule, ignored, after;
      tb_job bad[$], jobs[$];
      host.dring_size = 32;
      host.init();
      load_table(0, "uniform", 1);
      writer = from_vector(V_SMOKE_BG1);
      submit_and_send(writer);
      wait_records();

      foreach (offsets[i]) begin
        tb_job j = from_vector(i % 2 == 0 ? V_SMOKE_BG2 : V_BG2_ZC32);
        trace_on(j, offsets[i]);
        j.name = $sformatf("trace address +%0d", offsets[i]);
        bad.push_back(j);
      end
      stored = stored_job(writer);
      trace_on(stored, 64);
      stored.name = "stored, trace address +64";
      bad.push_back(stored);
      other_rule = from_vector(V_SMOKE_BG2);
      other_rule.zc = 17;
      trace_on(other_rule);
      other_rule.name = "traced, Zc not a lifting size";
      bad.push_back(other_rule);

      ignored = from_vector(V_SMOKE_BG2);
      trace_ignored(ignored);
      ignored.name = "untraced, odd trace address";
      high = from_vector(V_BG2_ZC32);
      trace_at(high, {8'hA5, 32'(trace_area(next_trace++ % TRACE_AREAS))});
      high.name = "trace address above 4 GiB";
      after = from_vector(V_SMOKE_BG1);
      trace_on(after);
      jobs = bad;
      jobs.push_back(ignored);
      jobs.push_back(high);
      jobs.push_back(after);
      foreach (jobs[i]) submit_and_send(jobs[i]);
      wait_records();
      foreach (bad[i]) expect_code(bad[i], ST_INVALID);
      expect_code(ignored, ST_DECODED);
      expect_code(high, ST_DECODED);
      expect_code(after, ST_DECODED);
      check_traces(jobs);
    endtask

    // -------------------------------------------------------------------------
    // Stored jobs
    // -------------------------------------------------------------------------
    // A stored job with its writer's settings repeats the writer's trace byte
    // for byte. Stored jobs with other banks and limits, in a pair, and
    // without a decode are traced as well.
    task t_trace_stored();
      tb_job writers[$], repeats[$], jobs[$];
      tb_job a, b, stored_a, stored_b, late, no_bank, no_buffer, invalid;
      host.dring_size = 32;
      host.init();
      load_table(0, "uniform", 1);
      load_table(1, "random", 1, 1, 1);
      for (int mode = 0; mode < 3; mode++) begin
        tb_job first, r, s, o;
        r = writer_process(mode, first);
        set_termination(first, mode);
        set_termination(r, mode);
        r.max_iter = rng.range(2, 10);
        r.min_iter = rng.range(1, r.max_iter);
        s = stored_job(r);
        s.name = "stored repeat";
        o = stored_job(r);
        o.ofs_bank = 1;
        o.max_iter = rng.range(1, 12);
        o.min_iter = 1;
        o.name = "stored, other bank and limits";
        trace_on(first);
        trace_on(r);
        trace_on(s);
        trace_on(o);
        submit_and_send(first);
        submit_and_send(r);
        host.submit(s);
        host.submit(o);
        writers.push_back(r);
        repeats.push_back(s);
        jobs.push_back(first);
        jobs.push_back(r);
        jobs.push_back(s);
        jobs.push_back(o);
      end
      wait_records(400000);
      foreach (writers[i]) begin
        compare_repeat(writers[i], repeats[i], 0);
        compare_traces(writers[i], repeats[i]);
      end

      // a pair of stored jobs on the buffers of a pair's writers
      a = half_job(1, 8);
      b = partner(a);
      trace_on(a);
      trace_on(b);
      pair_submit(a);
      pair_submit(b);
      wait_records();
      stored_a = stored_job(a);
      stored_b = stored_job(b);
      trace_on(stored_a);
      trace_on(stored_b);
      pair_submit(leader_job());
      pair_submit(stored_a);
      pair_submit(stored_b);
      expect_pair(stored_a, stored_b);
      wait_records(300000);
      compare_traces(a, stored_a);
      compare_traces(b, stored_b);
      jobs.push_back(a);
      jobs.push_back(b);
      jobs.push_back(stored_a);
      jobs.push_back(stored_b);

      // stored jobs without a decode
      invalidate_bank_1();
      late = stored_job(writers[0]);
      late.deadline = timer.time_at(sys.cycle);
      late.name = "stored, deadline past";
      no_bank = stored_job(writers[1]);
      no_bank.ofs_bank = 1;
      no_bank.name = "stored, invalid bank";
      no_buffer = stored_job(writers[2]);
      no_buffer.sb_addr = new_buffer();
      no_buffer.name = "stored, never written";
      invalid = stored_job(writers[0]);
      invalid.new_data = 1;
      invalid.name = "stored with new_data";
      trace_on(late);
      trace_on(no_bank);
      trace_on(no_buffer);
      trace_on(invalid);
      host.submit(late);
      host.submit(no_bank);
      host.submit(no_buffer);
      host.submit(invalid);
      wait_records();
      expect_seen_code(late, ST_DEADLINE);
      expect_seen_code(no_bank, ST_BANK_INVALID);
      expect_no_buffer(no_buffer, FL_HDR_REJECT);
      expect_seen_code(invalid, ST_INVALID);
      jobs.push_back(late);
      jobs.push_back(no_bank);
      jobs.push_back(no_buffer);
      jobs.push_back(invalid);
      check_traces(jobs);
    endtask

    // -------------------------------------------------------------------------
    // Pairs and half jobs
    // -------------------------------------------------------------------------
    // Pairs in which either job stops first, one or both traced, and a job
    // with a layer stop. Each traced job's trace equals that of its twin
    // decoded alone in the lower side.
    task t_trace_pairs();
      tb_job traced[$], jobs[$];
      int    sizes[4] = '{8, HALF_LANES, 2, 4};
      pair_setup();
      for (int g = 0; g < 4; g++) begin
        tb_job a = half_job(g % 2 == 0 ? 1 : 2, sizes[g]);
        tb_job b = partner(a);
        tb_job early = g == 1 ? b : a;
        tb_job long_run = g == 1 ? a : b;
        early.et_enable = 1;
        clean_codeword(early);
        early.name = "stops first";
        long_run.et_enable = 0;
        long_run.max_iter = 8;
        void'(unconfirmed_noise(long_run));
        long_run.name = "runs to its cap";
        if (g == 3) begin
          b.et_enable = 1;
          b.et_layer = 1;
          layer_noise(b, 4, 4, 40);
          b.name = "layer termination";
        end
        if (g != 3) begin
          trace_on(a);
          traced.push_back(a);
        end
        if (g != 2) begin
          trace_on(b);
          traced.push_back(b);
        end
        pair_submit(leader_job());
        pair_submit(a);
        pair_submit(b);
        expect_pair(a, b);
        jobs.push_back(a);
        jobs.push_back(b);
      end
      wait_records(400000);
      for (int k = 0; k < jobs.size(); k += 2) begin
        expect_sides(jobs[k], SIDES_LOWER);
        expect_sides(jobs[k+1], SIDES_UPPER);
      end
      check_traces(jobs);
      twins_alone(traced);
    endtask

    // C1 of the design review: pair_disable, two matching half jobs, the
    // second decodes alone in the upper side and ends unconfirmed. Its
    // trace must count its own lanes.
    task t_trace_upper_alone();
      tb_job x, y;
      int    zc = HALF_LANES >= 64 ? 64 : 8;
      pair_setup();
      pair_disable(1);
      pair_submit(leader_job());
      x = half_job(2, zc);
      y = partner(x);
      y.et_enable = 0;
      y.max_iter = 2;
      void'(unconfirmed_noise(y));
      y.name = "upper alone";
      trace_on(x);
      trace_on(y);
      pair_submit(x);
      pair_submit(y);
      pair_submit(full_job(1, 4));
      expect_alone(x);
      expect_alone(y);
      wait_records(300000);
      expect_sides(x, SIDES_LOWER);
      expect_sides(y, SIDES_UPPER);
      tb_check(y.record_raw[20+FL_NOT_CONFIRMED],
               $sformatf("stimulus: %s status %h, not unconfirmed", y.describe(), y.record_raw[31:16]));
      check_traces('{x, y});
      twins_alone('{x, y});
    endtask

    // A half job whose neighbour differs in R: both decode alone, the second
    // in the upper side
    task t_trace_pair_partner_rows();
      tb_job a, b;
      pair_setup();
      pair_submit(leader_job());
      a = half_job(1, HALF_LANES >= 64 ? 64 : 8);
      b = partner(a);
      b.e = qm_multiple(b.ncb / 3);
      b.et_enable = 0;
      b.max_iter = 3;
      void'(unconfirmed_noise(b));
      b.name = "fewer rows";
      trace_on(a);
      trace_on(b);
      pair_submit(a);
      pair_submit(b);
      pair_submit(full_job(2, 4));
      tb_check(sk_model_job_rows(a.handle) != sk_model_job_rows(b.handle),
               "stimulus: rows of the two jobs alike");
      expect_alone(a);
      expect_alone(b);
      wait_records(300000);
      expect_sides(a, SIDES_LOWER);
      expect_sides(b, SIDES_UPPER);
      check_traces('{a, b});
      twins_alone('{a, b});
    endtask

    // C2 of the design review: BG1 half jobs at R 46 that run 32 iterations,
    // alone, in a pair and alone in the upper side, with one-beat packets
    // and an open sink, so each hand-on follows its finish closely
    task t_trace_bg1_r46();
      tb_job jobs[$], upper[$];
      tb_job a, b, c, x, y;
      if (ZC_MAX < 384) begin
        tb_error("trace_bg1_r46 runs on the product build");
        return;
      end
      pair_setup();
      sink.ready_pct = 100;
      a = half_job(1, 2);
      b = half_job(1, 2);
      c = partner(b);
      x = half_job(1, 2);
      y = partner(x);
      y.name = "upper alone";
      jobs = '{a, b, c, y};
      foreach (jobs[i]) begin
        jobs[i].et_enable = 0;
        jobs[i].min_iter = 1;
        jobs[i].max_iter = 32;
        void'(unconfirmed_noise(jobs[i], 30));
        trace_on(jobs[i]);
      end
      x.max_iter = 2;
      trace_on(x);

      pair_submit(leader_job());
      pair_submit(a);
      pair_submit(full_job(1, 2));
      pair_submit(leader_job());
      pair_submit(b);
      pair_submit(c);
      expect_alone(a);
      expect_pair(b, c);
      wait_records(300000);
      pair_disable(1);
      pair_submit(leader_job());
      pair_submit(x);
      pair_submit(y);
      expect_alone(x);
      expect_alone(y);
      wait_records(300000);
      pair_disable(0);

      expect_sides(y, SIDES_UPPER);
      foreach (jobs[i]) begin
        logic [31:0] words[TRACE_WORDS];
        trace_read(jobs[i].trace_addr, words);
        tb_check(jobs[i].record_iters() == 32 && jobs[i].record_raw[53:48] == 46 &&
                 words[TRACE_WORDS-1] != 0,
                 $sformatf("%s: %0d iterations at R %0d, last word %h", jobs[i].describe(),
                           jobs[i].record_iters(), jobs[i].record_raw[53:48],
                           words[TRACE_WORDS-1]));
        tb_check(jobs[i].out_packet != null && jobs[i].out_packet.data.size() == 1,
                 $sformatf("stimulus: %s without a one-beat packet", jobs[i].describe()));
      end
      jobs.push_back(x);
      check_traces(jobs);
      upper.push_back(y);
      twins_alone(upper);
    endtask

    // one-beat packets at Zc 2 on both graphs, every termination mode, R 4
    // and every row, alone and in a pair, with an open sink
    task t_trace_one_beat();
      tb_job jobs[$];
      tb_job a, b;
      layer_setup();
      sink.ready_pct = 100;
      for (int i = 0; i < 12; i++) begin
        tb_job j = layer_job(1 + i % 2, 2, i % 4 < 2);
        j.et_enable = i % 3 > 0;
        j.et_layer = i % 3 == 2;
        j.max_iter = rng.range(1, 8);
        j.min_iter = rng.range(1, j.max_iter);
        if (i % 5 == 0) void'(unconfirmed_noise(j));
        j.name = "Zc 2";
        trace_on(j);
        jobs.push_back(j);
        submit_and_send(j);
      end
      wait_records();
      pair_submit(leader_job());
      a = half_job(2, 2);
      b = partner(a);
      b.et_enable = 1;
      trace_on(a);
      trace_on(b);
      pair_submit(a);
      pair_submit(b);
      expect_pair(a, b);
      wait_records();
      jobs.push_back(a);
      jobs.push_back(b);
      foreach (jobs[i])
        tb_check(jobs[i].out_packet != null && jobs[i].out_packet.data.size() == 1,
                 $sformatf("stimulus: %s without a one-beat packet", jobs[i].describe()));
      check_traces(jobs);
    endtask

    // -------------------------------------------------------------------------
    // Record writer queue
    // -------------------------------------------------------------------------
    // Smallest jobs: the first traced with a trace response 8,000 cycles late,
    // the third traced as well. The queue of four takes jobs 0 to 3, job 4
    // sends its packet and waits at the hand-on, job 5 decodes and its packet
    // waits, and job 6 waits for a hard-decision buffer. Records wait in job
    // order, and the third job's trace goes out meanwhile.
    task t_trace_slow_response();
      tb_job         jobs[$];
      tb_axi_event_t writes[$], responses[$], second[$], unused[$];
      longint        held_until;
      longint        previous = -1;
      host.dring_size = 32;
      host.cring_size = 32;
      host.init();
      load_table(0, "uniform", 1);
      source.gap_pct = 0;
      sink.ready_pct = 100;
      for (int i = 0; i < 10; i++) begin
        tb_job j = smallest_job(small_buffer());
        if (i == 0 || i == 2) trace_on(j);
        jobs.push_back(j);
      end
      dram.latency_at(jobs[0].trace_addr, jobs[0].trace_addr + TRACE_BYTES - 1, 1, 8000);
      foreach (jobs[i]) submit_and_send(jobs[i]);
      wait_records();
      check_traces(jobs);
      trace_log(jobs[0], writes, responses);
      trace_log(jobs[2], second, unused);
      if (writes.size() != 1 || responses.size() != 1 || second.size() != 1) begin
        tb_error("slow trace response: trace writes missing, nothing more checked");
        return;
      end
      held_until = responses[0].cycle;
      tb_note($sformatf("first trace issued in cycle %0d, answered in cycle %0d; third job's trace issued in cycle %0d",
                        writes[0].cycle, held_until, second[0].cycle));
      tb_check(second[0].cycle < held_until,
               $sformatf("third job's trace issued in cycle %0d, after the first trace's response in cycle %0d",
                         second[0].cycle, held_until));
      foreach (jobs[i]) begin
        longint issued, done;
        bit     err;
        record_events(jobs[i], issued, done, err);
        tb_note($sformatf("%s: decode start %0d, TLAST %0d, record issued %0d", jobs[i].describe(),
                          jobs[i].decode_cycle, jobs[i].tlast_cycle, issued));
        tb_check(issued > held_until && issued > previous,
                 $sformatf("%s: record issued in cycle %0d, the first trace answered in cycle %0d, the previous record issued in cycle %0d",
                           jobs[i].describe(), issued, held_until, previous));
        previous = issued;
      end
      for (int i = 0; i <= 5; i++)
        tb_check(jobs[i].decode_cycle >= 0 && jobs[i].decode_cycle < held_until,
                 $sformatf("%s: decode start in cycle %0d, the queue was full only from job 4 on",
                           jobs[i].describe(), jobs[i].decode_cycle));
      for (int i = 0; i <= 4; i++)
        tb_check(jobs[i].tlast_cycle >= 0 && jobs[i].tlast_cycle < held_until,
                 $sformatf("%s: TLAST in cycle %0d, the queue held it before its packet",
                           jobs[i].describe(), jobs[i].tlast_cycle));
      tb_check(jobs[5].tlast_cycle > held_until,
               $sformatf("%s: TLAST in cycle %0d while the queue of four was full until cycle %0d",
                         jobs[5].describe(), jobs[5].tlast_cycle, held_until));
      tb_check(jobs[6].decode_cycle > held_until,
               $sformatf("%s: decode start in cycle %0d while both buffers were held until cycle %0d",
                         jobs[6].describe(), jobs[6].decode_cycle, held_until));
    endtask

    // -------------------------------------------------------------------------
    // Write errors and resets
    // -------------------------------------------------------------------------
    // An error response caused by the first or the last beat of a trace sets
    // trace_error and nothing else. The record is written, and the jobs after
    // it and the block's status are as without the error.
    task t_trace_error(bit last);
      tb_job       a, b, c;
      logic [31:0] value;
      longint      beat_addr;
      host.init();
      load_table(0, "uniform", 1);
      a = from_vector(V_SMOKE_BG2);
      b = from_vector(V_BG2_ZC32);
      c = from_vector(V_SMOKE_BG1);
      trace_on(a);
      trace_on(b);
      beat_addr = a.trace_addr + (last ? TRACE_BYTES - BEAT_BYTES : 0);
      dram.error_at(beat_addr, beat_addr + BEAT_BYTES - 1, 1, 1);
      submit_and_send(a);
      submit_and_send(b);
      submit_and_send(c);
      wait_records();
      check_traces('{a, b, c});
      tb_check(a.recorded && a.record_raw[CPL_TRACE_ERROR] && !b.record_raw[CPL_TRACE_ERROR],
               $sformatf("trace_error %0b and %0b after an error on the %s beat of the first trace",
                         a.record_raw[CPL_TRACE_ERROR], b.record_raw[CPL_TRACE_ERROR],
                         last ? "last" : "first"));
      expect_code(a, ST_DECODED);
      host.read(REG_STATUS, value);
      tb_check(!value[STAT_FATAL] && !host.int_causes[INT_FATAL],
               $sformatf("STATUS %h, interrupt causes %h after a trace write error", value,
                         host.int_causes));
      host.read(REG_JOB_COUNT, value);
      tb_check(value == 3, $sformatf("JOB_COUNT %0d, expected 3", value));
    endtask

    // A record write error halts the writer. The traced jobs handed on after
    // the error response write neither trace nor record, while they still
    // decode and send their packets, so BUSY_CYCLES goes on.
    task t_trace_after_cpl_error();
      tb_job       a, b, c, d;
      tb_job       halted[$];
      logic [31:0] values[TB_COUNTERS];
      logic [31:0] value;
      longint      issued, done;
      bit          err;
      int          waited = 0;
      host.init();
      load_table(0, "uniform", 1);
      a = from_vector(V_SMOKE_BG2);
      b = from_vector(V_BG2_ZC32);
      c = from_vector(V_BG1_ZC32);
      c.et_enable = 0;
      c.max_iter = 16;
      c.name = "long decode";
      d = from_vector(V_SMOKE_BG2);
      halted = '{b, c, d};
      foreach (halted[i]) halted[i].expect_record = 0;
      trace_on(a);
      trace_on(b);
      trace_on(c);
      trace_on(d);
      dram.error_at(host.cring_base + CPL_BYTES, host.cring_base + 2 * CPL_BYTES - 1, 1, 1);
      submit_and_send(a);
      submit_and_send(b);
      submit_and_send(c);
      submit_and_send(d);
      wait_records();
      while (sb.packets.size() < 3 && waited < 200000) begin
        @(posedge sys.clk);
        waited++;
      end
      foreach (halted[i]) sb.finish_unrecorded(halted[i]);
      cycles(3000);

      record_events(b, issued, done, err);
      counters_halted = done;
      tb_check(err, $sformatf("stimulus: %s record response %0d without an error", b.describe(),
                              done));
      tb_check(c.tlast_cycle > done,
               $sformatf("stimulus: %s packet ended in cycle %0d, before the error response in cycle %0d",
                         c.describe(), c.tlast_cycle, done));
      check_trace(a);
      begin
        tb_axi_event_t writes[$], responses[$];
        trace_log(b, writes, responses);
        tb_check(writes.size() == 1 && responses.size() == 1 && responses[0].cycle < issued,
                 $sformatf("%s: %0d trace writes before its failed record", b.describe(),
                           writes.size()));
        foreach (halted[i]) begin
          if (i == 0) continue;
          trace_log(halted[i], writes, responses);
          tb_check(writes.size() == 0 && trace_area_marked(halted[i]),
                   $sformatf("%s: %0d trace writes after the fatal completion error",
                             halted[i].describe(), writes.size()));
        end
      end
      host.read(REG_STATUS, value);
      tb_check(value[STAT_FATAL_CPL], $sformatf("STATUS %h after a completion write error", value));
      host.read(REG_CRING_TAIL, value);
      tb_check(value == 1, $sformatf("CRING_TAIL %0d, expected 1", value));
      read_counters(values, 0);
      unrecorded = halted;
      check_counter_reads();
    endtask

    // count_clear after a drained stray, in mid-traffic while a decode runs,
    // and in the cycle of a record's write response. Every counter read is
    // checked against the records and decodes after its clear. A ring reset
    // leaves the counters, writes to them are refused, and the bit reads 0.
    task t_count_clear_mid();
      tb_job       jobs[$];
      tb_job       waiting;
      logic [31:0] values[TB_COUNTERS];
      logic [31:0] value, rdata;
      longint      cleared, mid_decode;
      bit          placed, err;
      bit          spanned = 0;
      int          waited = 0;
      host.dring_size = 32;
      host.cring_size = 64;
      host.init();
      load_table(0, "uniform", 1);
      load_table(1, "random", 1, 1, 1);
      send_stray(16'hBEEF, waiting);
      jobs.push_back(waiting);
      wait_strays(1);
      read_counters(values, 1);

      for (int i = 0; i < 16; i++) begin
        tb_job j = random_job();
        if (i == 3) j.deadline = 100;
        if (i == 6) begin
          j.max_iter = 32;
          j.et_enable = 0;
          j.deadline = timer.time_at(sys.cycle) + 20000;
        end
        if (i % 2 == 0) trace_on(j);
        jobs.push_back(j);
        submit_and_send(j);
      end
      while (!(sb.records >= 3 && sb.decode_job != null &&
               sb.decode_job.writes_seen < sk_model_job_writes(sb.decode_job.handle)) &&
             waited < 200000) begin
        @(posedge sys.clk);
        waited++;
      end
      count_clear(cleared);
      mid_decode = cleared;
      read_counters(values, 0);

      // BUSY_CYCLES read in every third cycle across decode starts and ends
      poll_counter(C_BUSY, 1000);
      tb_check(values[C_JOB] < 3 && values[C_STRAY] == 0,
               $sformatf("JOB_COUNT %0d and STRAY_COUNT %0d just after count_clear", values[C_JOB],
                         values[C_STRAY]));
      clear_at_record_response(cleared, placed);
      tb_check(placed, "stimulus: no count_clear placed in the cycle of a record's response");
      read_counters(values, 0);
      wait_records(400000);
      read_counters(values, 0);

      send_stray(16'hBEEE, waiting);
      jobs.push_back(waiting);
      wait_strays(1);
      read_counters(values, 1);
      wait_records();

      // ring_reset leaves the counters
      wait_idle();
      host.write(REG_CTRL, host.ctrl_value | (1 << CTRL_RING_RESET));
      host.tail = 0;
      host.chead = 0;
      host.read(REG_CRING_TAIL, value);
      tb_check(value == 0, $sformatf("CRING_TAIL %0d after a ring reset", value));
      read_counters(values, 1);

      // counters refuse writes, count_clear reads 0
      foreach (COUNTER_REGS[i]) begin
        host.access(1, COUNTER_REGS[i], 32'hFFFF_FFFF, 4'hF, rdata, err);
        tb_check(err, $sformatf("write to %s without PSLVERR", COUNTER_NAMES[i]));
      end
      host.read(REG_CTRL, value);
      tb_check(!value[CTRL_COUNT_CLEAR], $sformatf("CTRL reads %h, count_clear must read 0", value));
      read_counters(values, 1);

      for (int i = 0; i < 3; i++) begin
        tb_job j = random_job();
        trace_on(j);
        jobs.push_back(j);
        submit_and_send(j);
      end
      wait_records();

      // count_clear and ring_reset in one write while idle: both act
      wait_idle();
      host.access(1, REG_CTRL, host.ctrl_value | (1 << CTRL_RING_RESET) | (1 << CTRL_COUNT_CLEAR),
                  4'hF, rdata, err);
      tb_check(!err, "CTRL write of ring_reset and count_clear gave PSLVERR");
      counter_since = host.access_cycle;
      host.tail = 0;
      host.chead = 0;
      host.read(REG_CRING_TAIL, value);
      tb_check(value == 0, $sformatf("CRING_TAIL %0d after a ring reset with count_clear", value));
      read_counters(values, 0);

      for (int i = 0; i < 2; i++) begin
        tb_job j = random_job();
        if (i == 0) trace_on(j);
        jobs.push_back(j);
        submit_and_send(j);
      end
      wait_records();
      read_counters(values, 0);
      check_traces(jobs);
      check_counter_reads();
      host.check_counters();
      foreach (sb.finished[i]) begin
        longint first, last;
        if (decode_span(sb.finished[i], first, last) && first < mid_decode && last >= mid_decode)
          spanned = 1;
      end
      tb_check(spanned, $sformatf("stimulus: no decode ran across the clear in cycle %0d",
                                  mid_decode));
    endtask

    // A reset while a trace burst has some of its beats taken, an access in
    // the first cycle after it, every counter at 0, then traced jobs as usual
    task t_trace_reset_mid();
      tb_job       jobs[$];
      logic [31:0] values[TB_COUNTERS];
      int          waited = 0;
      int          beats = 0;
      host.init();
      load_table(0, "uniform", 1);
      dram.ready_pct = 30;
      for (int i = 0; i < 4; i++) begin
        tb_job j = from_vector(i % 2 == 0 ? V_SMOKE_BG2 : V_BG2_ZC32);
        trace_on(j);
        submit_and_send(j);
      end
      while (beats == 0 && waited < 200000) begin
        @(posedge sys.clk);
        waited++;
        if (host.apb_busy) continue;
        foreach (dram.aw_q[i])
          if (dram.aw_q[i].id == AXI_ID_CPL && dram.aw_q[i].len == int'(AXI_LEN_TRACE) &&
              dram.aw_q[i].beat > 0)
            beats = dram.aw_q[i].beat;
      end
      tb_check(beats > 0, "stimulus: no trace burst under way");
      tb_note($sformatf("reset in cycle %0d with %0d of 4 trace beats taken", sys.cycle + 1, beats));
      reset_first_access();
      dram.ready_pct = 75;
      counter_since = sys.cycle;
      read_counters(values, 0);
      foreach (values[i])
        tb_check(values[i] == 0, $sformatf("%s %0d after reset", COUNTER_NAMES[i], values[i]));

      host.init();
      load_table(0, "uniform", 1);
      for (int i = 0; i < 5; i++) begin
        tb_job j = from_vector(i % 2 == 0 ? V_BG2_ZC32 : V_SMOKE_BG1);
        if (i != 2) trace_on(j);
        jobs.push_back(j);
        submit_and_send(j);
      end
      wait_records();
      read_counters(values, 0);
      check_traces(jobs);
      check_counter_reads();
    endtask

    // -------------------------------------------------------------------------
    // Rate with every job traced
    // -------------------------------------------------------------------------
    // Back-to-back smallest jobs, first untraced and then traced, at the
    // default memory latency. A run lasts from the doorbell to the last
    // record's response. With stored set, the runs are stored jobs on the
    // buffers of writers posted before.
    task t_trace_rate(bit stored);
      tb_job  writers[$];
      longint spans[2];
      longint more;
      int     count = 160;
      string  kind = stored ? "stored" : "stream";
      if (ZC_MAX < 384) begin
        tb_error("trace_rate runs on the product build");
        return;
      end
      void'($value$plusargs("jobs=%d", count));
      host.dring_size = count + 8;
      host.cring_size = count + 8;
      sb.release_models = 1;
      host.init();
      load_table(0, "uniform", 1);
      source.gap_pct = 0;
      sink.ready_pct = 100;
      if (stored) begin
        for (int i = 0; i < count; i++) begin
          tb_job w = smallest_job(small_buffer());
          writers.push_back(w);
          submit_and_send(w);
        end
        wait_records(400000);
      end

      for (int run = 0; run < 2; run++) begin
        tb_job  jobs[$];
        longint first;
        longint last = -1;
        for (int i = 0; i < count; i++) begin
          tb_job j = stored ? stored_job(writers[i]) : smallest_job(small_buffer());
          if (run == 1) trace_on(j);
          jobs.push_back(j);
          host.submit(j, 0);
          if (!stored) source.send(j);
        end
        host.doorbell();
        first = host.access_cycle;
        wait_records(400000);
        foreach (jobs[i]) begin
          longint done = record_done(jobs[i]);
          if (done > last) last = done;
          tb_check(jobs[i].recorded && (jobs[i].final_status & 15) == ST_DECODED &&
                   jobs[i].record_iters() == 1 && jobs[i].record_raw[53:48] == 4,
                   $sformatf("stimulus: %s status %h, %0d iterations at R %0d", jobs[i].describe(),
                             jobs[i].record_raw[31:16], jobs[i].record_iters(),
                             jobs[i].record_raw[53:48]));
        end
        if (run == 1) check_traces(jobs);
        spans[run] = last - first;
      end
      more = spans[0] > 0 ? (spans[1] - spans[0]) * 1000 / spans[0] : 0;
      $display("TRACE_RATE %s jobs %0d: untraced %0d cycles, traced %0d cycles (%s%0d.%0d%%), limit +10%%",
               kind, count, spans[0], spans[1], more < 0 ? "-" : "+", (more < 0 ? -more : more) / 10,
               (more < 0 ? -more : more) % 10);
      tb_check(spans[0] > 0 && spans[1] * 10 <= spans[0] * 11,
               $sformatf("%s jobs traced took %0d cycles, untraced %0d, limit %0d", kind, spans[1],
                         spans[0], spans[0] * 11 / 10));
    endtask

  endclass

endpackage
