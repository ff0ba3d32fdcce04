// =============================================================================
// tb_pkg.sv : top-level testbench models, monitors and scoreboard
// =============================================================================
package sk_tb_pkg;

  import sk_pkg::*;
  import sk_model_dpi::*;

  // ===========================================================================
  // Reporting
  // ===========================================================================
  int unsigned error_count = 0;
  int unsigned check_count = 0;
  int unsigned error_print_limit = 40;

  function automatic void tb_error(string text);
    error_count++;
    if (error_count <= error_print_limit) $display("[%0t] ERROR: %s", $time, text);
  endfunction

  function automatic void tb_check(bit ok, string text);
    check_count++;
    if (!ok) tb_error(text);
  endfunction

  function automatic void tb_note(string text);
    $display("[%0t] %s", $time, text);
  endfunction

  // ===========================================================================
  // Reset cycles
  // ===========================================================================
  // Interface Specification, section 3.1: the block registers rst_n once, so
  // when rst_n is low in cycles a to b and high from cycle b + 1, the reset
  // cycles are a to b + 1 and cycle b + 2 is the first cycle after reset.
  // reset_release_cycle is cycle b + 1 of the last release, which the
  // environment sets in the falling edge in which it raises rst_n.
  longint reset_release_cycle = -1;

  // The cycle in sys.cycle, the one being driven at a falling edge or ending
  // at a rising edge, is not a reset cycle.
  function automatic bit out_of_reset(virtual sk_tb_sys_if sys);
    return sys.rst_n === 1'b1 && sys.cycle > reset_release_cycle;
  endfunction

  // ===========================================================================
  // Offset images
  // ===========================================================================
  // bytes a load of each format reads and checks
  function automatic int ofs_image_bytes(int format);
    return format == OFS_FORMAT_1 ? OFS_IMAGE1_BYTES : OFS_IMAGE0_BYTES;
  endfunction

  // CRC-32 of IEEE 802.3 over the first length bytes, then the tag byte if
  // asked for, written apart from the model to cross-check it
  function automatic int unsigned crc32_image(byte image[], int length, bit add_tag = 0,
                                              byte tag = 8'h01);
    int unsigned crc = 32'hFFFF_FFFF;
    for (int i = 0; i < length + add_tag; i++) begin
      byte value = i < length ? (i < image.size() ? image[i] : 8'h00) : tag;
      crc = crc ^ 32'(value & 8'hFF);
      for (int b = 0; b < 8; b++) crc = (crc >> 1) ^ (32'hEDB8_8320 & (32'h0 - (crc & 1)));
    end
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  // weight codes on the edges of row 0, which every decode runs, for each
  // table iteration
  localparam int ROW0_EDGES = 8;

  // ===========================================================================
  // Cover points
  // Hits are counted by hand and printed per run, because Verilator reports
  // no covergroup coverage. The regression sums them over every run.
  // ===========================================================================
  string       cover_names[$] = '{
      "repeat_position", "min_zc", "header_read_waits", "ofs_load_bank_busy",
      "deadline_past_at_start", "reset_axi_outstanding", "apb_first_cycle",
      "stores_full_packet_waits", "hd_buffers_full_decode_waits", "et_speculative_cancel",
      "scoreboard_stall_same_cycle", "write_port_delay", "read_error_after_writes",
      "pending_header_error", "flush_without_packet", "time_load_stop",
      "code_decoded", "code_invalid", "code_no_data", "code_length_error",
      "code_deadline_skip", "code_bank_invalid", "flag_crc_fail", "flag_not_confirmed",
      "flag_early_term", "flag_capped", "flag_zero_old", "flag_read_error",
      "flag_write_error", "flag_late", "flag_hdr_reject",
      "pair_formed", "pair_refused_full", "pair_refused_differ", "pair_refused_not_loaded",
      "pair_refused_partner_error", "pair_refused_bank_invalid", "pair_refused_disabled",
      "pair_first_out_early", "pair_one_skipped", "pair_upper_alone", "pair_full_behind_halves",
      "pair_hd_buffers_full",
      "wgt_fmt1_load_pass", "wgt_fmt1_crc_fail", "wgt_fmt1_decode", "wgt_code8_applied",
      "wgt_code7_applied", "wgt_clamp_31",
      "tb_closed_pass", "tb_crc_fail_seen", "tb_incomplete_seen", "tb_abandon_seen",
      "tb_orphan_seen", "tb_context_3_used", "tb_single_crc16", "tb_crc_end_last_byte",
      "sb4_job", "sb4_odd_walk", "sb4_even_walk", "sb4_tie", "sb4_reject_format",
      "sb4_reject_levels", "sb4_restart", "sb4_flush", "sb4_pair", "sb4_write_error",
      "et_layer_stop_first_bg1", "et_layer_stop_first_bg2", "et_layer_stop_last_bg1",
      "et_layer_stop_last_bg2", "et_layer_stop_between_bg1", "et_layer_stop_between_bg2",
      "et_layer_stop_deferred", "et_layer_pair_split",
      "stored_decoded", "stored_sb4", "stored_skip", "stored_reject", "stored_read_error",
      "stored_drain", "stored_write_waits_read", "stored_passed_over", "stored_pair",
      "trace_decoded", "trace_not_decoded", "trace_invalid", "trace_error", "trace_layer_stop",
      "trace_pair", "trace_stored", "trace_after_fatal", "counters_checked", "counters_cleared"
  };
  int unsigned cover_hits[string];

  function automatic void cover_hit(string name);
    if (!cover_hits.exists(name)) cover_hits[name] = 0;
    cover_hits[name]++;
  endfunction

  function automatic void cover_report();
    foreach (cover_names[i])
      $display("COVER %s %0d", cover_names[i],
               cover_hits.exists(cover_names[i]) ? cover_hits[cover_names[i]] : 0);
  endfunction

  // status code names and flag names by bit, for the status cover
  function automatic void cover_status(int status);
    string codes[7] = '{"code_decoded", "code_invalid", "code_no_data", "code_length_error",
                        "code_deadline_skip", "code_bank_invalid", "code_no_buffer"};
    string flags[9] = '{"flag_crc_fail", "flag_not_confirmed", "flag_early_term", "flag_capped",
                        "flag_zero_old", "flag_read_error", "flag_write_error", "flag_late",
                        "flag_hdr_reject"};
    if ((status & 15) < 7) cover_hit(codes[status & 15]);
    for (int b = 0; b < 9; b++) if (status[4+b]) cover_hit(flags[b]);
  endfunction

  // ===========================================================================
  // Random numbers
  // The testbench draws from its own generator, so one seed gives the same
  // stimulus in every simulator.
  // ===========================================================================
  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int range(int lo, int hi);
      longint unsigned span;
      if (hi <= lo) return lo;
      span = longint'(hi - lo + 1);
      return lo + int'(next() % span);
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  // ===========================================================================
  // Frame timer and time history
  // ===========================================================================
  class tb_timer;
    virtual sk_tb_sys_if sys;
    longint          seg_cycle[$];
    longint unsigned seg_value[$];
    longint          load_req_cycle[$];
    longint unsigned load_req_value[$];

    function new(virtual sk_tb_sys_if sys);
      this.sys = sys;
    endfunction

    // time is 0 in the first cycle after reset
    function void restart(longint first_cycle);
      seg_cycle.delete();
      seg_value.delete();
      seg_cycle.push_back(first_cycle);
      seg_value.push_back(0);
      load_req_cycle.delete();
      load_req_value.delete();
    endfunction

    function longint unsigned time_at(longint c);
      for (int i = seg_cycle.size() - 1; i >= 0; i--)
        if (seg_cycle[i] <= c) return seg_value[i] + longint'(c - seg_cycle[i]);
      return 0;
    endfunction

    function bit loaded_between(longint after_cycle, longint upto_cycle);
      for (int i = 1; i < seg_cycle.size(); i++)
        if (seg_cycle[i] > after_cycle && seg_cycle[i] <= upto_cycle) return 1;
      return 0;
    endfunction

    // latest cycle at or before upto_cycle that shows the given time
    function longint cycle_of(longint unsigned t, longint upto_cycle);
      for (int i = seg_cycle.size() - 1; i >= 0; i--) begin
        longint c;
        if (t < seg_value[i]) continue;
        c = seg_cycle[i] + longint'(t - seg_value[i]);
        if (c <= upto_cycle && (i == seg_cycle.size() - 1 || c < seg_cycle[i+1])) return c;
      end
      return -1;
    endfunction

    function void request_load(longint at_cycle, longint unsigned value);
      load_req_cycle.push_back(at_cycle);
      load_req_value.push_back(value);
    endfunction

    // drives time_load in cycle c, so time(c + 1) = value
    task run();
      forever begin
        @(negedge sys.clk);
        sys.time_load  = 1'b0;
        sys.time_value = '0;
        if (load_req_cycle.size() > 0 && load_req_cycle[0] <= sys.cycle && out_of_reset(sys)) begin
          sys.time_load  = 1'b1;
          sys.time_value = load_req_value[0];
          seg_cycle.push_back(sys.cycle + 1);
          seg_value.push_back(load_req_value[0]);
          void'(load_req_cycle.pop_front());
          void'(load_req_value.pop_front());
        end
      end
    endtask
  endclass

  // ===========================================================================
  // Transport blocks
  // ===========================================================================
  // TB flags as status bits 15:13
  localparam int TBF_CLOSED = 1;
  localparam int TBF_CRC_FAIL = 2;
  localparam int TBF_INCOMPLETE = 4;
  localparam int TB_CRC24B_BITS = 24;

  // generator polynomials without the x^L term
  localparam int POLY_CRC24A = 32'h0086_4CFB;
  localparam int POLY_CRC16 = 32'h0000_1021;

  // one bit-serial CRC step, initial state 0
  function automatic int crc_advance(int state, bit value, int length, int poly);
    bit top = state[length-1] ^ value;
    int mask = (1 << length) - 1;
    state = (state << 1) & mask;
    if (top) state = state ^ poly;
    return state;
  endfunction

  // A TB as the generator built it: the bit sequence b (payload followed by
  // the TB CRC) and the LLRs of every codeblock
  class tb_transport;
    string name;
    int    group;
    int    bg;
    int    zc;
    int    filler;
    int    crc_type;
    int    count;
    int    kprime;
    int    size;
    int    qm;
    int    e;
    int    llr_scale;
    bit    altered;
    int    tb_crc_bits;
    bit    bits[$];
    byte   llr[$];

    // payload as a host holds it, first bit of each byte in bit 7
    byte   host_bytes[$];

    function int cb_crc_bits();
      return count > 1 ? TB_CRC24B_BITS : 0;
    endfunction

    function int part_bits();
      return kprime - cb_crc_bits();
    endfunction

    // share of codeblock r of a TB of C codeblocks with this K'
    function int share_bits(int r, int c);
      return r == c - 1 ? part_bits() - tb_crc_bits : part_bits();
    endfunction

    function bit part_bit(int part, int i);
      return bits[part * part_bits() + i];
    endfunction

    function byte llr_of(int part, int i);
      return llr[part * e + i];
    endfunction
  endclass

  // ===========================================================================
  // Soft values and their 4-bit stored form
  // Written from the specification apart from the model and the design, as a
  // second reference for 4-bit buffers.
  // ===========================================================================
  // level table L0 = 0 to L7
  typedef int sb_table_t[SB_LEVELS];

  function automatic int sat31(int value);
    return value > MAG_MAX ? MAG_MAX : value < -MAG_MAX ? -MAG_MAX : value;
  endfunction

  // scaled and quantized LLR, Numerics Specification section 3.1
  function automatic int channel_value(int llr, int scale);
    return sat31((llr * scale + 8) >>> 4);
  endfunction

  function automatic int sb_threshold(sb_table_t levels, int i);
    return (levels[i-1] + levels[i] + 1) / 2;
  endfunction

  // a threshold that lies exactly between its two levels
  function automatic bit sb_tie(sb_table_t levels, int i);
    return (levels[i-1] + levels[i]) % 2 == 0;
  endfunction

  function automatic int sb_code_of(int value, sb_table_t levels);
    int magnitude = value < 0 ? -value : value;
    int index = 0;
    for (int i = 1; i < SB_LEVELS; i++) if (magnitude >= sb_threshold(levels, i)) index++;
    return value < 0 && index > 0 ? 8 | index : index;
  endfunction

  function automatic int sb_level_of(int code, sb_table_t levels);
    int magnitude = levels[code & 7];
    return code & 8 ? -magnitude : magnitude;
  endfunction

  function automatic bit sb_table_valid(sb_table_t levels);
    if (levels[1] <= 0 || levels[SB_LEVELS-1] > MAG_MAX) return 0;
    for (int i = 2; i < SB_LEVELS; i++) if (levels[i] <= levels[i-1]) return 0;
    return 1;
  endfunction

  function automatic string sb_table_text(sb_table_t levels);
    string text = $sformatf("%0d", levels[1]);
    for (int i = 2; i < SB_LEVELS; i++) text = $sformatf("%s,%0d", text, levels[i]);
    return text;
  endfunction

  // ===========================================================================
  // Trace areas
  // ===========================================================================
  // 64 KiB of 128-byte areas far above the rings, tables and soft buffers of
  // every test
  localparam longint unsigned TRACE_BASE = 40'h80_0000_0000;
  localparam int TRACE_AREAS = 512;

  function automatic longint unsigned trace_area(int n);
    return TRACE_BASE + longint'(TRACE_BYTES) * longint'(n);
  endfunction

  // ===========================================================================
  // Job: descriptor, stimulus and expected outcome
  // ===========================================================================
  // header verdicts of tb_job.header_verdict
  localparam int HDR_USABLE = 0;
  localparam int HDR_BASE = 1;
  localparam int HDR_FORMAT = 2;
  localparam int HDR_LEVELS = 3;

  typedef class tb_out_packet;

  class tb_job;
    int              job_id;
    int              bg;
    int              zc;
    int              qm;
    int              e;
    int              rv;
    int              ncb;
    int              filler;
    int              crc_type;
    int              llr_scale;
    longint unsigned sb_addr;
    bit              new_data;
    bit              et_enable;
    bit              et_layer;
    int              min_iter;
    int              max_iter;
    int              ofs_bank;
    longint unsigned deadline;
    bit              stored = 0;

    byte             llr[$];
    bit              send_packet = 1;
    int              packet_outcome = PKT_OK;
    int              beat_delta = 0;
    int              tid;
    int              read_error = 0;
    int              write_error = WERR_NONE;
    bit              expect_record = 1;
    string           name = "";

    // transport-block marking, descriptor dw5
    bit              tb_mark = 0;
    int              tb_context = 0;
    int              cb_index = 0;
    int              cb_count = 0;
    tb_transport     transport;
    int              part_index = -1;
    int              want_tb_flags = -1;
    int              record_tb_flags = -1;

    // convergence trace, descriptor dw0 bit 23, dw12 and dw13
    bit              trace = 0;
    longint unsigned trace_addr = 0;

    // soft-buffer format and levels, descriptor dw10 and dw11, with bits of
    // their reserved positions
    int              sb_format = SB_FORMAT_BYTE;
    sb_table_t       sb_levels = '{default: 0};
    logic [63:0]     sb_reserved = '0;

    // the buffer header that the job found, and what its 4-bit check saw
    logic [255:0]    old_header;
    bit              old_header_known = 0;
    logic [15:0]     codes_seen = '0;
    logic [15:0]     thresholds_met = '0;
    int              ties_seen = 0;
    int              codes_kept = 0;

    int              handle = -1;
    int              ring_index;
    int              log_start = 0;
    int              writes_seen = 0;
    longint          write_cycle[$];
    bit              recorded = 0;
    bit              sb_checked = 0;
    int              final_status;
    longint          submit_cycle;
    longint          record_cycle = -1;
    longint          decode_cycle = -1;
    longint          finish_cycle = -1;
    longint          tlast_cycle = -1;
    longint          accept_cycle = -1;

    // soft-buffer read bursts of a stored job, charged by the DRAM model
    int              stored_beats = 0;
    int              stored_bursts = 0;
    int              stored_outside = 0;

    // a stored job's window without writes, and the posting of the first
    // later job on its buffer
    int              quiet_window = -1;
    longint          later_posted = -1;

    // second model run with the table of a load requested on the job's bank,
    // taken if the load was requested before the decode start
    int              alt_handle = -1;
    longint          alt_load_cycle = -1;
    bit              alt_taken = 0;

    // format and row-0 weight codes of the table each model run used
    int              table_format = 0;
    logic [15:0]     table_codes[OFS_ITERS];
    int              alt_table_format = 0;
    logic [15:0]     alt_table_codes[OFS_ITERS];
    int              first_entries[$];
    int              alt_first_entries[$];

    // buffer bytes of a stored job before it, from the header on
    logic [7:0]      sb_before[$];
    bit              sb_before_known = 0;

    // the trace burst and record write of the job, as indices of the DRAM
    // model's completion-writer log
    int              trace_write = -1;
    int              record_write = -1;
    bit              model_final = 0;

    // what the block returned, for tests that compare two runs
    logic [255:0]    record_raw;
    tb_out_packet    out_packet;

    // pair decoding, as seen in the APP writes and the record
    int              order = -1;
    sides_t          app_sides = SIDES_NONE;
    bit              paired = 0;
    int              record_code = -1;
    int              record_rows = -1;
    longint unsigned record_t_start;
    tb_job           partner;
    bit              dropped = 0;

    // what the test requires: paired -1 free, 0 alone, 1 paired
    int              want_paired = -1;
    tb_job           want_partner;

    function new(int job_id, int bg, int zc);
      this.job_id    = job_id;
      this.tid       = job_id;
      this.bg        = bg;
      this.zc        = zc;
      this.qm        = 2;
      this.rv        = 0;
      this.ncb       = (bg == 1 ? 66 : 50) * zc;
      this.filler    = 0;
      this.crc_type  = 0;
      this.llr_scale = 16;
      this.sb_addr   = 40'h10_0000;
      this.new_data  = 1;
      this.et_enable = 0;
      this.et_layer  = 0;
      this.min_iter  = 1;
      this.max_iter  = 8;
      this.ofs_bank  = 0;
      this.deadline  = 64'hFFFF_FFFF_FFFF_FFFF;
      this.e         = 0;
    endfunction

    function bit half();
      return zc <= HALF_LANES;
    endfunction

    function int k_full();
      return (bg == 1 ? 22 : 10) * zc;
    endfunction

    function int beats();
      return (e + 31) / 32;
    endfunction

    function bit levels_written();
      foreach (sb_levels[i]) if (sb_levels[i] != 0) return 1;
      return 0;
    endfunction

    function bit nibbles();
      return sb_format == SB_FORMAT_NIBBLE;
    endfunction

    // The header rule of the Interface Specification, section 10.3, for this
    // job: HDR_USABLE, or why the header is rejected
    function int header_verdict(logic [255:0] h);
      bit table_differs = 0;
      if (h[15:0] != HDR_MAGIC || h[17] || h[18] || h[16] != (bg == 2) || h[40:32] != zc ||
          h[63:48] != ncb || h[79:64] != filler)
        return HDR_BASE;
      if (h[20] != sb_format[0]) return HDR_FORMAT;
      for (int i = 1; i < SB_LEVELS; i++) if (h[192+8*i+:MAG_W] != sb_levels[i]) table_differs = 1;
      return nibbles() && table_differs ? HDR_LEVELS : HDR_USABLE;
    endfunction

    // verdict on the old header the job read, HDR_USABLE when it read none
    function int old_header_verdict();
      return old_header_known ? header_verdict(old_header) : HDR_USABLE;
    endfunction

    // fields of the completion record the job received
    function int record_status();
      return int'(record_raw[31:16]);
    endfunction

    function int record_iters();
      return int'(record_raw[37:32]);
    endfunction

    function int record_stop();
      return int'(record_raw[85:80]);
    endfunction

    // bytes of the buffer in the byte format, the most that either format spans
    function int byte_span();
      return 32 * (1 + (ncb + 31) / 32);
    endfunction

    // the job reads the buffer header: a valid stored job, or a stream job
    // without new data whose packet arrives whole
    function bit reads_header();
      if (handle < 0 || !sk_model_job_valid(handle) || new_data) return 0;
      return stored || packet_outcome == PKT_OK;
    endfunction

    // soft-buffer beats, the header included, Interface Specification 10.1
    function int sb_span();
      return 32 * (1 + (nibbles() ? (ncb + 63) / 64 : (ncb + 31) / 32));
    endfunction

    // 32-position walk beats of the combine
    function int walk_beats();
      return (ncb + 31) / 32;
    endfunction

    function bit filler_at(int p);
      return p >= k_full() - 2 * zc - filler && p < k_full() - 2 * zc;
    endfunction

    // New sum and coverage of every position, Numerics Specification sections
    // 3.2 to 3.5
    function void new_sums(ref int sums[], ref bit covered[]);
      int starts[2][4] = '{'{0, 17, 33, 56}, '{0, 13, 25, 43}};
      int n = (bg == 1 ? 66 : 50) * zc;
      int k0 = ((starts[bg-1][rv] * ncb) / n) * zc;
      int h = e / qm;
      int step = 0;
      sums = new[ncb];
      covered = new[ncb];
      for (int k = 0; k < e;) begin
        int p = (k0 + step) % ncb;
        step++;
        if (filler_at(p)) continue;
        sums[p] += channel_value(int'(llr[(k % h) * qm + k / h]), llr_scale);
        covered[p] = 1;
        k++;
      end
    endfunction

    // Descriptor image, Interface Specification section 6.2
    function logic [511:0] pack();
      logic [511:0] raw;
      raw = '0;
      raw[15:0]    = job_id[15:0];
      raw[16]      = (bg == 2);
      raw[17]      = new_data;
      raw[18]      = et_enable;
      raw[19]      = et_layer;
      raw[21:20]   = crc_type[1:0];
      raw[22]      = stored;
      raw[27:24]   = qm[3:0];
      raw[29:28]   = rv[1:0];
      raw[31]      = ofs_bank[0];
      raw[40:32]   = zc[8:0];
      raw[63:48]   = filler[15:0];
      raw[79:64]   = e[15:0];
      raw[111:96]  = ncb[15:0];
      raw[133:128] = min_iter[5:0];
      raw[141:136] = max_iter[5:0];
      raw[151:144] = llr_scale[7:0];
      raw[231:192] = sb_addr[39:0];
      raw[319:256] = deadline;
      raw[160]     = tb_mark;
      raw[165:164] = tb_context[1:0];
      raw[175:168] = cb_index[7:0];
      raw[183:176] = cb_count[7:0];
      raw[383:320] = sb_reserved;
      raw[320]     = sb_format[0];
      for (int i = 1; i < SB_LEVELS; i++) raw[320+8*i+:MAG_W] = sb_levels[i][MAG_W-1:0];
      raw[23]      = trace;
      raw[415:384] = trace_addr[31:0];
      raw[423:416] = trace_addr[39:32];
      return raw;
    endfunction

    // hands the job to the model and runs it up to the decode
    function void prepare();
      handle = sk_model_job_open(job_id, bg == 1 ? 0 : 1, zc, qm, e, rv, ncb, filler, crc_type,
                                 llr_scale, sb_addr, new_data, et_enable, min_iter, max_iter,
                                 ofs_bank, deadline);
      if (tb_mark || tb_context != 0 || cb_index != 0 || cb_count != 0)
        sk_model_job_tb(handle, tb_mark, tb_context, cb_index, cb_count);
      if (sb_format != SB_FORMAT_BYTE || levels_written())
        sk_model_job_sb_format(handle, sb_format, sb_levels[1], sb_levels[2], sb_levels[3],
                               sb_levels[4], sb_levels[5], sb_levels[6], sb_levels[7]);
      for (int i = 0; i < e && i < llr.size(); i++) sk_model_job_llr(handle, i, int'(llr[i]));
      sk_model_job_packet(handle, packet_outcome);
      sk_model_job_inject(handle, read_error, write_error);
      sk_model_job_et_layer(handle, et_layer);
      if (stored) sk_model_job_stored(handle, 1);
      if (trace || trace_addr != 0) sk_model_job_trace(handle, trace, trace_addr);
      void'(sk_model_job_prepare(handle));
      note_table();
    endfunction

    // the model decodes with the bank as it stands when the job is prepared
    function void note_table();
      int bgi = bg == 1 ? 0 : 1;
      table_format = sk_model_ofs_format(ofs_bank);
      first_entries.delete();
      if (sk_model_ofs_valid(ofs_bank))
        for (int e = 0; e < (bg == 1 ? EDGES_BG1 : EDGES_BG2); e++)
          first_entries.push_back(sk_model_ofs_get(ofs_bank, bgi, 1, e));
      for (int k = 0; k < OFS_ITERS; k++) begin
        table_codes[k] = '0;
        if (!sk_model_ofs_valid(ofs_bank)) continue;
        for (int e = 0; e < ROW0_EDGES; e++)
          table_codes[k][(sk_model_ofs_get(ofs_bank, bgi, k + 1, e) >> 4) & 15] = 1'b1;
      end
    endfunction

    // the model run and table kept aside become the compared ones
    function void swap_tables();
      int          held_handle = handle;
      int          held_format = table_format;
      logic [15:0] held_codes[OFS_ITERS] = table_codes;
      int          held_entries[$] = first_entries;
      handle = alt_handle;
      table_format = alt_table_format;
      table_codes = alt_table_codes;
      first_entries = alt_first_entries;
      alt_handle = held_handle;
      alt_table_format = held_format;
      alt_table_codes = held_codes;
      alt_first_entries = held_entries;
    endfunction

    // weight codes that row 0 met in the first iters iterations
    function logic [15:0] codes_applied(int iters);
      logic [15:0] mask = '0;
      for (int k = 0; k < iters && k < OFS_ITERS; k++) mask |= table_codes[k];
      return mask;
    endfunction

    function string describe();
      string marking = "";
      if (tb_mark) marking = $sformatf(" TB context %0d r %0d C %0d", tb_context, cb_index, cb_count);
      if (nibbles()) marking = {marking, " 4-bit ", sb_table_text(sb_levels)};
      if (stored) marking = {marking, " stored"};
      if (trace) marking = {marking, $sformatf(" trace %h", trace_addr)};
      return $sformatf("job %0d (%s BG%0d Zc %0d Qm %0d E %0d rv %0d Ncb %0d F %0d%s)", job_id,
                       name, bg, zc, qm, e, rv, ncb, filler, marking);
    endfunction

    function int kprime();
      return k_full() - filler;
    endfunction

    // TB CRC length for this job's C and crc_type
    function int tb_crc_length();
      return cb_count > 1 || crc_type != int'(CRC_16) ? 24 : 16;
    endfunction

  endclass

  // ===========================================================================
  // DRAM model behind the AXI4 manager port
  // ===========================================================================
  typedef struct {
    int              id;
    longint unsigned addr;
    int              len;
    longint          due;
    int              beat;
    bit              err;
    logic [31:0]     word0;
    int              prior_headers;
    int              prior_data;
    bit              prior_open;
    bit              flush;
    bit              stored_read;
    longint unsigned base;
    int              window;
    int              cpl_index;
  } tb_txn_t;

  // A write of the completion writer's ID, a record (one beat) or a trace
  // burst, in AW order. The data is kept as driven, whatever the response.
  typedef struct {
    longint                            aw_cycle;
    longint                            b_cycle;
    longint unsigned                   addr;
    int                                len;
    int                                beats;
    bit                                err;
    bit                                claimed;
    logic [TRACE_BEATS*AXI_DATA_W-1:0] data;
  } tb_cpl_write_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit              is_write;
    int              count;
    int              skip;
  } tb_err_rule_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit              is_write;
    int              count;
    int              skip;
    int              latency;
  } tb_lat_rule_t;

  // AXI log entry kinds
  localparam int LOG_AR = 0;
  localparam int LOG_AW = 1;
  localparam int LOG_B = 2;
  localparam int LOG_R_ERROR = 3;
  localparam int LOG_R_LAST = 4;

  typedef struct {
    longint          cycle;
    int              kind;
    int              id;
    longint unsigned addr;
    int              len;
    bit              err;
    logic [31:0]     word0;
    bit              stored;
  } tb_axi_event_t;

  typedef struct {
    longint unsigned addr;
    int              len;
    int              id;
    bit              err;
    bit              pending;
  } tb_wr_event_t;

  typedef struct {
    longint          cycle;
    longint unsigned addr;
    int              len;
    int              id;
  } tb_aw_seen_t;

  class tb_dram;
    virtual sk_tb_axi_if vif;
    virtual sk_tb_sys_if sys;
    tb_rng               rng;
    logic [255:0]        mem[longint unsigned];
    int                  lat_min = 60;
    int                  lat_max = 200;
    int                  ready_pct = 75;
    int                  gap_pct = 10;
    tb_txn_t             rd_q[$];
    tb_txn_t             aw_q[$];
    tb_txn_t             b_q[$];
    tb_err_rule_t        rules[$];
    int                  txn_err_id = -1;
    bit                  txn_err_write;
    int                  txn_err_nth;
    int                  rd_count[16];
    int                  wr_count[16];
    tb_wr_event_t        events[$];
    int                  r_sel = -1;
    bit                  r_err = 0;
    int                  b_sel = -1;
    int                  reads_accepted = 0;
    int                  writes_accepted = 0;
    tb_lat_rule_t        lat_rules[$];
    tb_axi_event_t       log[$];
    longint unsigned     buffer_span[longint unsigned];
    longint              final_header_b[longint unsigned];
    int                  data_writes_since_header[longint unsigned];
    int                  headers_out[longint unsigned];
    int                  data_out[longint unsigned];
    bit                  data_open[longint unsigned];
    longint              desc_done[longint unsigned];
    longint unsigned     watch_lo = 0;
    longint unsigned     watch_hi = 0;
    int                  watch_hits = 0;
    int                  aw_hold_id = -1;
    longint              aw_hold_until = 0;
    int                  wr_stall_min = 0;
    int                  wr_stall_max = 0;
    int                  wr_open_min = 0;
    int                  wr_open_max = 0;
    longint              wr_stall_from = 0;
    longint              wr_stall_until = 0;
    int                  wr_stalls = 0;

    // Header readers of each buffer in job order, 1 for a stored job. A read
    // burst belongs to the job whose header read at that buffer came last.
    bit                  header_readers[longint unsigned][$];
    bit                  reader_stored[longint unsigned];
    tb_job               header_jobs[longint unsigned][$];
    tb_job               reader_job[longint unsigned];
    int                  stored_reads_out[longint unsigned];
    longint              stored_read_done[longint unsigned];
    int                  stored_bursts = 0;

    // a stored job's walk at its header beat and at its first error response:
    // read bursts still lacking their last beat
    bit                  stored_drain_header[longint unsigned];
    bit                  stored_drain_error[longint unsigned];
    bit                  stored_error_seen[longint unsigned];

    // Windows without writes, one a stored job from its header read. A
    // write that comes once every burst of the job has its last beat, with a
    // later job on the buffer posted, is held until the job issues another
    // burst or takes its record.
    tb_job               window_job[int];
    int                  window_reads[int];
    bit                  window_recorded[int];
    tb_aw_seen_t         window_held[int][$];
    int                  reader_window[longint unsigned];
    int                  window_next = 0;
    int                  windows_opened = 0;
    int                  window_writes = 0;

    // Completion writer's records and traces, and the regions that the
    // block may write besides the soft buffers
    tb_cpl_write_t       cpl_writes[$];
    longint unsigned     region_lo[$];
    longint unsigned     region_hi[$];
    int                  outside_writes = 0;

    function new(virtual sk_tb_axi_if vif, virtual sk_tb_sys_if sys, tb_rng rng);
      this.vif = vif;
      this.sys = sys;
      this.rng = rng;
    endfunction

    // -------------------------------------------------------------------------
    // Backdoor access
    // -------------------------------------------------------------------------
    function logic [255:0] read_beat(longint unsigned addr);
      longint unsigned key = addr >> 5;
      return mem.exists(key) ? mem[key] : '0;
    endfunction

    function void write_byte(longint unsigned addr, byte value);
      logic [255:0] beat = read_beat(addr);
      beat[8*(addr%32)+:8] = value;
      mem[addr >> 5] = beat;
    endfunction

    function logic [7:0] read_byte(longint unsigned addr);
      logic [255:0] beat = read_beat(addr);
      return beat[8*(addr%32)+:8];
    endfunction

    function void write_bytes(longint unsigned addr, logic [511:0] raw, int count);
      for (int i = 0; i < count; i++) write_byte(addr + i, raw[8*i+:8]);
    endfunction

    // -------------------------------------------------------------------------
    // Error injection
    // -------------------------------------------------------------------------
    // the rule passes its first skip matching beats
    function void error_at(longint unsigned lo, longint unsigned hi, bit is_write, int count,
                           int skip = 0);
      tb_err_rule_t r;
      r.lo = lo;
      r.hi = hi;
      r.is_write = is_write;
      r.count = count;
      r.skip = skip;
      rules.push_back(r);
    endfunction

    // fixed latency for bursts that touch lo to hi, after skip matching bursts
    function void latency_at(longint unsigned lo, longint unsigned hi, bit is_write, int latency,
                             int count = 1, int skip = 0);
      tb_lat_rule_t r;
      r.lo = lo;
      r.hi = hi;
      r.is_write = is_write;
      r.latency = latency;
      r.count = count;
      r.skip = skip;
      lat_rules.push_back(r);
    endfunction

    function void error_on_txn(int id, bit is_write, int nth);
      txn_err_id = id;
      txn_err_write = is_write;
      txn_err_nth = nth;
    endfunction

    function bit hit_rule(longint unsigned lo, longint unsigned hi, bit is_write);
      foreach (rules[i]) begin
        if (rules[i].count > 0 && rules[i].is_write == is_write && lo <= rules[i].hi &&
            hi >= rules[i].lo) begin
          if (rules[i].skip > 0) begin
            rules[i].skip--;
            continue;
          end
          rules[i].count--;
          return 1;
        end
      end
      return 0;
    endfunction

    function void expect_header_read(longint unsigned base, bit stored, tb_job job = null);
      header_readers[base].push_back(stored);
      header_jobs[base].push_back(job);
    endfunction

    // in-flight state is dropped, memory contents stay
    function void reset();
      header_readers.delete();
      reader_stored.delete();
      header_jobs.delete();
      reader_job.delete();
      stored_reads_out.delete();
      drop_windows();
      cpl_writes.delete();
      rd_q.delete();
      aw_q.delete();
      b_q.delete();
      r_sel = -1;
      b_sel = -1;
      foreach (buffer_span[base]) begin
        headers_out[base] = 0;
        data_out[base] = 0;
        data_open[base] = 0;
        data_writes_since_header[base] = 0;
      end
      for (int i = 0; i < 16; i++) begin
        rd_count[i] = 0;
        wr_count[i] = 0;
      end
    endfunction

    function int latency();
      return rng.range(lat_min, lat_max);
    endfunction

    function int burst_latency(longint unsigned addr, int len, bit is_write);
      longint unsigned hi = addr + 32 * (len + 1) - 1;
      foreach (lat_rules[i]) begin
        if (lat_rules[i].count > 0 && lat_rules[i].is_write == is_write &&
            addr <= lat_rules[i].hi && hi >= lat_rules[i].lo) begin
          if (lat_rules[i].skip > 0) begin
            lat_rules[i].skip--;
            continue;
          end
          lat_rules[i].count--;
          return lat_rules[i].latency;
        end
      end
      return latency();
    endfunction

    function int outstanding();
      return rd_q.size() + aw_q.size() + b_q.size();
    endfunction

    // -------------------------------------------------------------------------
    // Soft buffers known to the testbench, for the ordering checks and covers
    // -------------------------------------------------------------------------
    function void add_buffer(longint unsigned base, longint unsigned span);
      if (!buffer_span.exists(base)) begin
        headers_out[base] = 0;
        data_out[base] = 0;
        data_open[base] = 0;
        data_writes_since_header[base] = 0;
      end
      if (!buffer_span.exists(base) || buffer_span[base] < span) buffer_span[base] = span;
    endfunction

    function bit buffer_of(longint unsigned addr, output longint unsigned base);
      foreach (buffer_span[b]) begin
        if (addr >= b && addr < b + buffer_span[b]) begin
          base = b;
          return 1;
        end
      end
      return 0;
    endfunction

    function void log_event(int kind, int id, longint unsigned addr, int len, bit err,
                            logic [31:0] word0);
      tb_axi_event_t ev;
      ev.cycle = sys.cycle;
      ev.kind = kind;
      ev.id = id;
      ev.addr = addr;
      ev.len = len;
      ev.err = err;
      ev.word0 = word0;
      log.push_back(ev);
    endfunction

    // A pending header opens a write-back and waits for the earlier one to
    // end. A final header waits for every data response of its walk.
    function void check_header_order(tb_txn_t t, bit pending);
      if (pending)
        tb_check(t.prior_headers == 0 && t.prior_data == 0 && !t.prior_open,
                 $sformatf("pending header at %h issued during a write-back (%0d header and %0d data writes open, data phase %0b)",
                           t.addr, t.prior_headers, t.prior_data, t.prior_open));
      else
        tb_check(t.prior_data == 0,
                 $sformatf("final header at %h issued with %0d data writes without a response",
                           t.addr, t.prior_data));
    endfunction

    // a soft-buffer read never overlaps a soft-buffer write without its response
    function void check_read_order(longint unsigned addr, int len);
      longint unsigned hi = addr + 32 * (len + 1) - 1;
      foreach (aw_q[i])
        if (aw_q[i].id == AXI_ID_SOFT && addr <= aw_q[i].addr + 32 * (aw_q[i].len + 1) - 1 &&
            hi >= aw_q[i].addr)
          tb_error($sformatf("soft-buffer read at %h overtakes the write at %h", addr,
                             aw_q[i].addr));
      foreach (b_q[i])
        if (b_q[i].id == AXI_ID_SOFT && addr <= b_q[i].addr + 32 * (b_q[i].len + 1) - 1 &&
            hi >= b_q[i].addr)
          tb_error($sformatf("soft-buffer read at %h overtakes the write at %h before its response",
                             addr, b_q[i].addr));
      check_count++;
    endfunction

    // A stored job's reads are ordered ahead of every later write to its
    // buffer, the flush header included.
    function void check_write_after_read(longint unsigned addr);
      longint unsigned base;
      if (!buffer_of(addr, base) || !stored_reads_out.exists(base)) return;
      if (stored_reads_out[base] > 0)
        tb_error($sformatf("soft-buffer write at %h issued while %0d read bursts of a stored job at %h lack their last beat",
                           addr, stored_reads_out[base], base));
      else if (stored_read_done.exists(base) && sys.cycle - stored_read_done[base] <= 32)
        cover_hit("stored_write_waits_read");
      check_count++;
    endfunction

    // The burst's job by its buffer's last header read. The DMA takes one
    // job at a time, so every burst up to the next header read at the buffer
    // is charged to that job, and a stored job's bursts to the job itself.
    function void claim_read(ref tb_txn_t t);
      longint unsigned base;
      tb_job           job;
      t.stored_read = 0;
      t.window = -1;
      if (!buffer_of(t.addr, base)) return;
      t.base = base;
      if (t.addr == base) begin
        bit stored = 0;
        job = null;
        if (header_readers.exists(base) && header_readers[base].size() > 0) begin
          stored = header_readers[base].pop_front();
          job = header_jobs[base].pop_front();
        end
        reader_stored[base] = stored;
        reader_job[base] = job;
        reader_window[base] = stored && job != null ? open_window(job) : -1;
      end
      if (!reader_stored.exists(base) || !reader_stored[base]) return;
      t.stored_read = 1;
      if (!stored_reads_out.exists(base)) stored_reads_out[base] = 0;
      stored_reads_out[base]++;
      stored_bursts++;
      if (reader_window.exists(base) && reader_window[base] >= 0 &&
          window_job.exists(reader_window[base])) begin
        t.window = reader_window[base];
        window_burst(t);
      end
      job = reader_job.exists(base) ? reader_job[base] : null;
      if (job == null) return;
      job.stored_bursts++;
      job.stored_beats += t.len + 1;
      if (t.addr < base || t.addr + 32 * (t.len + 1) > base + job.sb_span()) job.stored_outside++;
    endfunction

    // -------------------------------------------------------------------------
    // No write to a stored job's buffer, Interface Specification 10.4 and 19
    // -------------------------------------------------------------------------
    function int open_window(tb_job job);
      int w = window_next++;
      window_job[w] = job;
      window_reads[w] = 0;
      window_recorded[w] = 0;
      window_held[w] = {};
      job.quiet_window = w;
      windows_opened++;
      return w;
    endfunction

    function void drop_window(int w);
      window_job.delete(w);
      window_reads.delete(w);
      window_recorded.delete(w);
      window_held.delete(w);
    endfunction

    // a reset abandons the reads and leaves the jobs without a record
    function void drop_windows();
      window_job.delete();
      window_reads.delete();
      window_recorded.delete();
      window_held.delete();
      reader_window.delete();
    endfunction

    function void window_error(int w, tb_aw_seen_t s, string when);
      tb_error($sformatf("%s: write at %h (ID %0d, %0d beats) in cycle %0d %s",
                         window_job[w].describe(), s.addr, s.id, s.len + 1, s.cycle, when));
    endfunction

    // every write address, whatever its ID, against the buffer in the
    // stored job's format
    function void check_window_write(int id, longint unsigned addr, int len);
      tb_aw_seen_t s;
      s.cycle = sys.cycle;
      s.addr = addr;
      s.len = len;
      s.id = id;
      foreach (window_job[w]) begin
        tb_job job = window_job[w];
        if (addr >= job.sb_addr + job.sb_span() || addr + 32 * (len + 1) <= job.sb_addr) continue;
        window_writes++;
        if (window_reads[w] > 0) begin
          window_error(w, s, "while its read bursts lack their last beat");
          check_count++;
        end else if (window_recorded[w]) begin
          check_count++;
        end else if (job.later_posted < 0 || job.later_posted > s.cycle) begin
          window_error(w, s, "after its last read beat, with no later job on the buffer posted");
          check_count++;
        end else begin
          window_held[w].push_back(s);
        end
      end
    endfunction

    // a burst of the job: every write held so far came before its last read
    // beat
    function void window_burst(tb_txn_t t);
      int w = t.window;
      foreach (window_held[w][i])
        window_error(w, window_held[w][i],
                     $sformatf("before its read burst at %h in cycle %0d", t.addr, sys.cycle));
      check_count += window_held[w].size();
      window_held[w].delete();
      window_reads[w]++;
    endfunction

    function void window_last_beat(int w);
      if (w < 0 || !window_job.exists(w)) return;
      window_reads[w]--;
      if (window_reads[w] == 0 && window_recorded[w]) drop_window(w);
    endfunction

    // The record ends the window. Writes held since the job's last read beat
    // came from a later job posted before them.
    function void window_record(tb_job job);
      int w = job.quiet_window;
      if (w < 0 || !window_job.exists(w) || window_job[w] != job) return;
      check_count += window_held[w].size();
      window_held[w].delete();
      if (window_reads[w] == 0) drop_window(w);
      else window_recorded[w] = 1;
    endfunction

    function void note_stored_beat(tb_txn_t t, bit err);
      bit more = t.beat < t.len || stored_reads_out[t.base] > 1;
      if (t.addr == t.base && t.beat == 0) begin
        stored_drain_header[t.base] = more;
        stored_drain_error[t.base] = 0;
        stored_error_seen[t.base] = 0;
      end
      if (err && !stored_error_seen[t.base]) begin
        stored_error_seen[t.base] = 1;
        stored_drain_error[t.base] = more;
      end
    endfunction

    // at most four records and four traces outstanding on the completion
    // writer's ID, before a new write address of either kind
    function void check_cpl_outstanding(bit trace_burst);
      int open = 0;
      foreach (cpl_writes[i])
        if (cpl_writes[i].b_cycle < 0 && (cpl_writes[i].len != 0) == trace_burst) open++;
      tb_check(open < 4, $sformatf("%s write address in cycle %0d with %0d %s writes outstanding",
                                   trace_burst ? "trace" : "record", sys.cycle, open,
                                   trace_burst ? "trace" : "record"));
    endfunction

    // -------------------------------------------------------------------------
    // Writes only to rings, soft buffers and trace areas
    // -------------------------------------------------------------------------
    function void allow_write(longint unsigned lo, longint unsigned hi);
      foreach (region_lo[i]) if (region_lo[i] == lo && region_hi[i] == hi) return;
      region_lo.push_back(lo);
      region_hi.push_back(hi);
    endfunction

    function bit writable(longint unsigned addr);
      longint unsigned base;
      if (buffer_of(addr, base)) return 1;
      foreach (region_lo[i]) if (addr >= region_lo[i] && addr <= region_hi[i]) return 1;
      return 0;
    endfunction

    // every beat of a write burst, whatever its ID
    function void check_write_region(int id, longint unsigned addr, int len);
      for (int b = 0; b <= len; b++) begin
        longint unsigned a = addr + 32 * b;
        if (writable(a) && writable(a + 31)) continue;
        outside_writes++;
        tb_error($sformatf("write burst at %h (ID %0d, %0d beats) in cycle %0d reaches %h, outside the rings, soft buffers and trace areas",
                           addr, id, len + 1, sys.cycle, a));
        return;
      end
      check_count++;
    endfunction

    function void check_addr(string channel, int id, longint unsigned addr, int len,
                             logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                             logic [2:0] prot);
      tb_check(size == AXI_SIZE_32B, $sformatf("%s size %0d", channel, size));
      tb_check(burst == AXI_BURST_INCR, $sformatf("%s burst %0d", channel, burst));
      tb_check(cache == 4'b0011 && prot == 3'b000, $sformatf("%s cache/prot %h/%h", channel, cache,
                                                             prot));
      tb_check(addr[4:0] == 0, $sformatf("%s address %h not beat aligned", channel, addr));
      tb_check(len < 16, $sformatf("%s length %0d beats", channel, len + 1));
      tb_check((addr % 4096) + 32 * (len + 1) <= 4096,
               $sformatf("%s burst at %h crosses 4 KiB", channel, addr));
      tb_check(id < 4, $sformatf("%s id %0d unused by the block", channel, id));
    endfunction

    // oldest transaction of its ID whose latency has passed
    function int pick(ref tb_txn_t q[$]);
      int candidates[$];
      bit seen[16];
      for (int i = 0; i < 16; i++) seen[i] = 0;
      foreach (q[i]) begin
        if (!seen[q[i].id]) begin
          seen[q[i].id] = 1;
          if (q[i].due <= sys.cycle) candidates.push_back(i);
        end
      end
      if (candidates.size() == 0) return -1;
      return candidates[rng.range(0, candidates.size() - 1)];
    endfunction

    // -------------------------------------------------------------------------
    // Channel engine: sample at the rising edge, drive at the falling edge
    // -------------------------------------------------------------------------
    task run();
      vif.awready = 0;
      vif.wready  = 0;
      vif.bvalid  = 0;
      vif.bid     = 0;
      vif.bresp   = 0;
      vif.arready = 0;
      vif.rvalid  = 0;
      vif.rid     = 0;
      vif.rdata   = '0;
      vif.rresp   = 0;
      vif.rlast   = 0;
      forever begin
        @(posedge vif.clk);
        if (out_of_reset(sys)) sample();
        @(negedge vif.clk);
        drive();
      end
    endtask

    function void sample();
      if (vif.arvalid && vif.arready) begin
        tb_txn_t t;
        check_addr("AR", vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arcache,
                   vif.arprot);
        t.id = vif.arid;
        t.addr = vif.araddr;
        t.len = vif.arlen;
        t.due = sys.cycle + burst_latency(t.addr, t.len, 0);
        t.beat = 0;
        rd_count[t.id]++;
        t.err = (txn_err_id == t.id && !txn_err_write && txn_err_nth == rd_count[t.id]);
        t.stored_read = 0;
        if (t.id == AXI_ID_SOFT) begin
          check_read_order(t.addr, t.len);
          claim_read(t);
          if (buffer_span.exists(t.addr))
            tb_check(headers_out[t.addr] == 0 && data_out[t.addr] == 0 && !data_open[t.addr],
                     $sformatf("header read at %h during a write-back (%0d header and %0d data writes open, data phase %0b)",
                               t.addr, headers_out[t.addr], data_out[t.addr], data_open[t.addr]));
          if (final_header_b.exists(t.addr) && sys.cycle - final_header_b[t.addr] <= 32)
            cover_hit("header_read_waits");
        end
        log_event(LOG_AR, t.id, t.addr, t.len, 0, '0);
        log[log.size() - 1].stored = t.stored_read;
        rd_q.push_back(t);
        reads_accepted++;
      end
      if (vif.awvalid && vif.awready) begin
        tb_txn_t t;
        check_addr("AW", vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awcache,
                   vif.awprot);
        t.id = vif.awid;
        t.addr = vif.awaddr;
        t.len = vif.awlen;
        t.beat = 0;
        t.word0 = '0;
        t.flush = 0;
        wr_count[t.id]++;
        t.err = (txn_err_id == t.id && txn_err_write && txn_err_nth == wr_count[t.id]);
        check_window_write(t.id, t.addr, t.len);
        check_write_region(t.id, t.addr, t.len);
        t.cpl_index = -1;
        if (t.id == AXI_ID_CPL) begin
          tb_cpl_write_t w;
          check_cpl_outstanding(t.len != 0);
          w.aw_cycle = sys.cycle;
          w.b_cycle = -1;
          w.addr = t.addr;
          w.len = t.len;
          w.beats = 0;
          w.err = 0;
          w.claimed = 0;
          w.data = '0;
          t.cpl_index = cpl_writes.size();
          cpl_writes.push_back(w);
        end
        if (t.id == AXI_ID_SOFT) begin
          longint unsigned base;
          check_write_after_read(t.addr);
          if (buffer_span.exists(t.addr)) begin
            data_writes_since_header[t.addr] = 0;
            t.prior_headers = headers_out[t.addr];
            t.prior_data = data_out[t.addr];
            t.prior_open = data_open[t.addr];
            headers_out[t.addr]++;
            data_open[t.addr] = 0;
          end else if (buffer_of(t.addr, base)) begin
            data_writes_since_header[base]++;
            tb_check(data_open[base],
                     $sformatf("data write at %h issued before the pending header's response", t.addr));
            data_out[base]++;
          end
        end
        log_event(LOG_AW, t.id, t.addr, t.len, 0, '0);
        aw_q.push_back(t);
        writes_accepted++;
      end
      if (vif.wvalid && vif.wready) begin
        if (aw_q.size() == 0) begin
          tb_error("W beat without a write address");
        end else begin
          longint unsigned a = aw_q[0].addr + 32 * aw_q[0].beat;
          tb_check(vif.wstrb == '1, $sformatf("W strobes %h at %h", vif.wstrb, a));
          tb_check(vif.wlast == (aw_q[0].beat == aw_q[0].len),
                   $sformatf("WLAST %0b on beat %0d of %0d at %h", vif.wlast, aw_q[0].beat,
                             aw_q[0].len + 1, a));
          if (hit_rule(a, a + 31, 1)) aw_q[0].err = 1;
          if (!aw_q[0].err) mem[a >> 5] = vif.wdata;
          if (!aw_q[0].err && a >= watch_lo && a < watch_hi) watch_hits++;
          if (aw_q[0].beat == 0) begin
            aw_q[0].word0 = vif.wdata[31:0];
            aw_q[0].flush = vif.wdata[17] && vif.wdata[195:128] == 0;
            if (aw_q[0].id == AXI_ID_SOFT && buffer_span.exists(aw_q[0].addr))
              check_header_order(aw_q[0], vif.wdata[17]);
          end
          if (aw_q[0].cpl_index >= 0 && aw_q[0].beat < TRACE_BEATS) begin
            cpl_writes[aw_q[0].cpl_index].data[AXI_DATA_W*aw_q[0].beat+:AXI_DATA_W] = vif.wdata;
            cpl_writes[aw_q[0].cpl_index].beats++;
          end
          aw_q[0].beat++;
          if (aw_q[0].beat > aw_q[0].len) begin
            tb_txn_t t = aw_q.pop_front();
            t.due = sys.cycle + burst_latency(t.addr, t.len, 1);
            b_q.push_back(t);
          end
        end
      end
      if (vif.rvalid && vif.rready) begin
        longint unsigned a = rd_q[r_sel].addr + 32 * rd_q[r_sel].beat;
        if (vif.rresp != 0) begin
          longint unsigned base;
          log_event(LOG_R_ERROR, rd_q[r_sel].id, a, 0, 1, '0);
          if (rd_q[r_sel].id == AXI_ID_SOFT && buffer_of(a, base) &&
              data_writes_since_header[base] > 0)
            cover_hit("read_error_after_writes");
        end
        if (rd_q[r_sel].stored_read) note_stored_beat(rd_q[r_sel], vif.rresp != 0);
        if (vif.rlast) begin
          log_event(LOG_R_LAST, rd_q[r_sel].id, rd_q[r_sel].addr, rd_q[r_sel].len, 0, '0);
          if (rd_q[r_sel].id == AXI_ID_DESC) desc_done[rd_q[r_sel].addr] = sys.cycle;
          if (rd_q[r_sel].stored_read) begin
            stored_reads_out[rd_q[r_sel].base]--;
            if (stored_reads_out[rd_q[r_sel].base] == 0)
              stored_read_done[rd_q[r_sel].base] = sys.cycle;
            window_last_beat(rd_q[r_sel].window);
          end
        end
        rd_q[r_sel].beat++;
        if (rd_q[r_sel].beat > rd_q[r_sel].len) rd_q.delete(r_sel);
        r_sel = -1;
      end
      if (vif.bvalid && vif.bready) begin
        tb_wr_event_t ev;
        ev.addr = b_q[b_sel].addr;
        ev.len = b_q[b_sel].len;
        ev.id = b_q[b_sel].id;
        ev.err = b_q[b_sel].err;
        ev.pending = b_q[b_sel].word0[17];
        events.push_back(ev);
        log_event(LOG_B, ev.id, ev.addr, ev.len, ev.err, b_q[b_sel].word0);
        if (b_q[b_sel].cpl_index >= 0) begin
          cpl_writes[b_q[b_sel].cpl_index].b_cycle = sys.cycle;
          cpl_writes[b_q[b_sel].cpl_index].err = ev.err;
        end
        if (ev.id == AXI_ID_SOFT) begin
          longint unsigned base;
          if (buffer_span.exists(ev.addr)) begin
            if (b_q[b_sel].word0[17] && ev.err) cover_hit("pending_header_error");
            if (!b_q[b_sel].word0[17] && !ev.err) final_header_b[ev.addr] = sys.cycle;
            headers_out[ev.addr]--;
            // a flush writes its pending header alone
            if (b_q[b_sel].word0[17] && !b_q[b_sel].flush && !ev.err && headers_out[ev.addr] == 0)
              data_open[ev.addr] = 1;
          end else if (buffer_of(ev.addr, base)) begin
            data_out[base]--;
          end
        end
        b_q.delete(b_sel);
        b_sel = -1;
      end
    endfunction

    function void drive();
      if (!out_of_reset(sys)) begin
        vif.arready = 0;
        vif.awready = 0;
        vif.wready  = 0;
        vif.rvalid  = 0;
        vif.bvalid  = 0;
        return;
      end
      vif.arready = rng.chance(ready_pct);
      vif.awready = rng.chance(ready_pct);
      if (vif.awvalid === 1'b1 && vif.awid == aw_hold_id && sys.cycle < aw_hold_until)
        vif.awready = 0;
      vif.wready  = aw_q.size() > 0 && rng.chance(ready_pct);

      // write stalls
      // Both write channels are held while reads keep their own timing. The
      // next stall is drawn only when the knob is set, so other runs keep
      // their random stream.
      if (wr_stall_max > 0) begin
        if (sys.cycle >= wr_stall_until && sys.cycle >= wr_stall_from) begin
          wr_stall_until = sys.cycle + rng.range(wr_stall_min, wr_stall_max);
          wr_stall_from  = wr_stall_until + rng.range(wr_open_min, wr_open_max);
          wr_stalls++;
        end
        if (sys.cycle < wr_stall_until) begin
          vif.awready = 0;
          vif.wready  = 0;
        end
      end

      // read data, interleaved across IDs beat by beat
      // a beat is picked afresh after every handshake, so its error is drawn once
      if (r_sel < 0 && !rng.chance(gap_pct)) begin
        r_sel = pick(rd_q);
        if (r_sel >= 0) begin
          longint unsigned a = rd_q[r_sel].addr + 32 * rd_q[r_sel].beat;
          r_err = rd_q[r_sel].err | hit_rule(a, a + 31, 0);
        end
      end
      if (r_sel >= 0) begin
        longint unsigned a = rd_q[r_sel].addr + 32 * rd_q[r_sel].beat;
        vif.rvalid = 1;
        vif.rid    = rd_q[r_sel].id[3:0];
        vif.rdata  = read_beat(a);
        vif.rresp  = r_err ? 2'b10 : 2'b00;
        vif.rlast  = rd_q[r_sel].beat == rd_q[r_sel].len;
      end else begin
        vif.rvalid = 0;
        vif.rdata  = '0;
        vif.rlast  = 0;
        vif.rresp  = 0;
      end

      // write responses
      if (b_sel < 0 && !rng.chance(gap_pct)) b_sel = pick(b_q);
      if (b_sel >= 0) begin
        vif.bvalid = 1;
        vif.bid    = b_q[b_sel].id[3:0];
        vif.bresp  = b_q[b_sel].err ? 2'b10 : 2'b00;
      end else begin
        vif.bvalid = 0;
        vif.bresp  = 0;
      end
    endfunction
  endclass

  // ===========================================================================
  // Demapper stream source
  // ===========================================================================
  typedef class tb_packet;

  // stream packets whose last beat the block took, in order
  tb_packet completed_packets[$];

  class tb_packet;
    int           tid;
    logic [255:0] data[$];
    bit           last[$];
    tb_job        job;
    bit           held_seen = 0;
    int           held_cycles = 0;
    int           held_run = 0;
    longint       first_cycle = -1;
    longint       last_cycle = -1;
  endclass

  class tb_llr_source;
    virtual sk_tb_llr_if vif;
    virtual sk_tb_sys_if sys;
    tb_rng               rng;
    tb_packet            queue[$];
    int                  gap_pct = 20;
    int                  sent = 0;
    bit                  flush_req = 0;
    tb_packet            current;
    int                  current_beat = -1;

    function new(virtual sk_tb_llr_if vif, virtual sk_tb_sys_if sys, tb_rng rng);
      this.vif = vif;
      this.sys = sys;
      this.rng = rng;
    endfunction

    // beats of E values, random bytes past E, TLAST moved for length errors
    function tb_packet build(tb_job j);
      tb_packet p = new();
      int n = j.beats() + j.beat_delta;
      p.tid = j.tid;
      p.job = j;
      for (int b = 0; b < n; b++) begin
        logic [255:0] beat;
        for (int i = 0; i < 32; i++) begin
          int k = 32 * b + i;
          beat[8*i+:8] = (k < j.e && k < j.llr.size()) ? j.llr[k] : 8'(rng.range(0, 255));
        end
        p.data.push_back(beat);
        p.last.push_back(b == n - 1);
      end
      return p;
    endfunction

    function void send(tb_job j);
      if (j.stored) return;
      queue.push_back(build(j));
    endfunction

    function void send_raw(tb_packet p);
      queue.push_back(p);
    endfunction

    function void flush();
      queue.delete();
      flush_req = 1;
    endfunction

    // A beat offered and not taken in the cycle that ended at this rising
    // edge
    function bit waiting();
      return vif.tvalid === 1'b1 && vif.tready === 1'b0;
    endfunction

    // Called at the falling edge where rst_n goes low, after the flush, while
    // a beat waits: TVALID drops in cycle a, as a demapper reset with the
    // block drops it. The run loop below leaves a waiting beat only at the
    // next rising edge, so it does not drive TVALID again in cycle a.
    function void withdraw();
      vif.tvalid = 0;
    endfunction

    task run();
      vif.tvalid = 0;
      vif.tdata  = '0;
      vif.tid    = 0;
      vif.tlast  = 0;
      forever begin
        tb_packet p;
        longint   beat_cycle;
        @(negedge vif.clk);
        flush_req = 0;
        vif.tvalid = 0;
        if (queue.size() == 0 || !out_of_reset(sys)) continue;
        p = queue[0];
        current = p;
        for (int b = 0; b < p.data.size(); b++) begin
          current_beat = b;
          while (rng.chance(gap_pct)) begin
            vif.tvalid = 0;
            @(negedge vif.clk);
          end
          vif.tvalid = 1;
          vif.tdata  = p.data[b];
          vif.tid    = p.tid[15:0];
          vif.tlast  = p.last[b];
          do @(posedge vif.clk); while (!(vif.tready && out_of_reset(sys)) && !flush_req);
          beat_cycle = sys.cycle;
          @(negedge vif.clk);
          vif.tvalid = 0;
          if (flush_req) break;
          if (b == 0) p.first_cycle = beat_cycle;
          if (b == p.data.size() - 1) p.last_cycle = beat_cycle;
        end
        current = null;
        current_beat = -1;
        if (!flush_req && queue.size() > 0) begin
          void'(queue.pop_front());
          sent++;
          completed_packets.push_back(p);
        end
      end
    endtask
  endclass

  // ===========================================================================
  // Output stream sink
  // ===========================================================================
  class tb_out_packet;
    int              job_id;
    logic [63:0]     data[$];
    int              status;
    longint          cycle;
  endclass

  class tb_hd_sink;
    virtual sk_tb_hd_if  vif;
    virtual sk_tb_sys_if sys;
    tb_rng               rng;
    int                  ready_pct = 70;
    longint              hold_until = 0;
    longint              ready_cycle = -1;
    tb_out_packet        current;
    tb_out_packet        done[$];

    function new(virtual sk_tb_hd_if vif, virtual sk_tb_sys_if sys, tb_rng rng);
      this.vif = vif;
      this.sys = sys;
      this.rng = rng;
    endfunction

    function void flush();
      current = null;
    endfunction

    task run();
      vif.tready = 0;
      forever begin
        @(posedge vif.clk);
        if (out_of_reset(sys) && vif.tvalid && vif.tready) begin
          if (current == null) begin
            current = new();
            current.job_id = vif.tuser[15:0];
          end
          tb_check(vif.tuser[15:0] == current.job_id[15:0],
                   $sformatf("output TUSER job id %0d within packet of job %0d", vif.tuser[15:0],
                             current.job_id));
          current.data.push_back(vif.tdata);
          if (vif.tlast) begin
            current.status = vif.tuser[31:16];
            current.cycle = sys.cycle;
            done.push_back(current);
            current = null;
          end else begin
            tb_check(vif.tuser[31:16] == 0, "output TUSER status nonzero before TLAST");
          end
        end
        @(negedge vif.clk);
        // ready_cycle offers TREADY in one cycle whatever the reset, to try a
        // transfer in a reset cycle
        vif.tready = sys.cycle == ready_cycle ||
                     (out_of_reset(sys) && sys.cycle >= hold_until && rng.chance(ready_pct));
      end
    endtask
  endclass

  // ===========================================================================
  // Counters
  // ===========================================================================
  localparam int TB_COUNTERS = 9;
  localparam int C_STRAY = 0;
  localparam int C_JOB = 1;
  localparam int C_DECODE = 2;
  localparam int C_ITER = 3;
  localparam int C_ET = 4;
  localparam int C_CRC_FAIL = 5;
  localparam int C_SKIP = 6;
  localparam int C_CAPPED = 7;
  localparam int C_BUSY = 8;

  // The busy count runs this many cycles behind the decode, since a start is
  // known to decode only when its caps arrive (Interface Specification,
  // section 20.5)
  localparam int BUSY_DELAY = 5;

  localparam logic [APB_ADDR_W-1:0] COUNTER_REGS[TB_COUNTERS] = '{
      REG_STRAY_COUNT, REG_JOB_COUNT, REG_DECODE_COUNT, REG_ITER_COUNT, REG_ET_COUNT,
      REG_CRC_FAIL_COUNT, REG_SKIP_COUNT, REG_CAPPED_COUNT, REG_BUSY_CYCLES
  };
  localparam string COUNTER_NAMES[TB_COUNTERS] = '{
      "STRAY_COUNT", "JOB_COUNT", "DECODE_COUNT", "ITER_COUNT", "ET_COUNT", "CRC_FAIL_COUNT",
      "SKIP_COUNT", "CAPPED_COUNT", "BUSY_CYCLES"
  };

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  class tb_posting;
    tb_job jobs[$];
  endclass

  class tb_scoreboard;
    virtual sk_tb_sys_if sys;
    tb_timer             timer;
    tb_dram              dram;
    tb_job               pending[$];
    tb_job               finished[$];
    tb_job               awaiting_packet[$];
    tb_job               decode_job;
    tb_out_packet        packets[$];
    int                  records = 0;
    int                  app_writes = 0;
    int                  stray_writes = 0;
    bit                  check_write_cycles = 1;
    bit                  check_app_writes = 1;
    logic [31:0]         header_mask = 0;
    longint              ofs_load_cycle[$];
    int                  ofs_load_bank[$];
    bit                  clamp_scan = 1;
    int                  clamps_proven = 0;

    // pair decoding
    tb_job               side_job[SIDES];
    tb_job               pair_open;
    tb_job               last_recorded;
    tb_job               expectations[$];
    int                  next_order = 0;
    int                  paired_records = 0;
    int                  pairs_formed = 0;
    bit                  expect_no_pairs = 0;
    longint              ctrl_cycle[$];
    logic [31:0]         ctrl_value[$];

    // TB contexts as the rules give them, kept apart from the model
    bit                  context_open[TB_CONTEXTS];
    int                  context_next[TB_CONTEXTS];
    int                  context_count[TB_CONTEXTS];
    int                  context_kprime[TB_CONTEXTS];
    int                  context_crc[TB_CONTEXTS];
    bit                  context_incomplete[TB_CONTEXTS];
    bit                  context_unknown[TB_CONTEXTS];

    // TBs posted whole, whose shares must give the payload
    tb_posting           postings[$];
    int                  tbs_reassembled = 0;
    int                  shares_checked = 0;
    bit [7:0]            share_residues = '0;
    bit [7:0]            crc_end_bytes = '0;

    // The model holds 256 jobs, so a run with more gives back the slots of
    // jobs whose record and packet are checked.
    bit                  release_models = 0;

    // Last header and 4-bit data seen at each buffer address: the old buffer
    // of the next job there
    logic [255:0]        last_header[longint unsigned];
    logic [7:0]          shadow[longint unsigned][$];
    int                  log_mark[longint unsigned];
    int                  sb4_checked = 0;
    int                  sb4_reference_skipped = 0;

    // Completion writer's log: the next record and trace write to claim
    int                  record_scan = 0;
    int                  trace_scan = 0;
    int                  traces_checked = 0;
    int                  not_confirmed_checked = 0;

    // counter events count from the cycle after the last reset cycle, and
    // from the access cycle of the last count_clear
    longint              reset_cycle = -1;
    longint              clear_cycle = -1;
    longint              ring_reset_cycles[$];

    function new(virtual sk_tb_sys_if sys, tb_timer timer, tb_dram dram);
      this.sys = sys;
      this.timer = timer;
      this.dram = dram;
      // diagnostic only: header dw0 bits left out of the compare
      void'($value$plusargs("header_mask=%h", header_mask));
    endfunction

    function void add(tb_job j);
      j.order = next_order++;
      j.later_posted = -1;
      foreach (pending[i])
        if (pending[i].stored && pending[i].later_posted < 0 && overlaps(pending[i], j))
          pending[i].later_posted = j.submit_cycle;
      pending.push_back(j);
      if (j.stored) take_snapshots();
    endfunction

    // -------------------------------------------------------------------------
    // Stored jobs: the buffer before and after
    // -------------------------------------------------------------------------
    function bit writes_buffer(tb_job j);
      return j.handle >= 0 && sk_model_job_sb_mode(j.handle) != SB_UNTOUCHED;
    endfunction

    function int untouched_span(tb_job j);
      int span = j.byte_span();
      if (dram.buffer_span.exists(j.sb_addr) && dram.buffer_span[j.sb_addr] > span)
        span = dram.buffer_span[j.sb_addr];
      return span;
    endfunction

    // buffers of two jobs overlap, so that one can write what the other reads
    function bit overlaps(tb_job a, tb_job b);
      return a.sb_addr < b.sb_addr + untouched_span(b) && b.sb_addr < a.sb_addr + untouched_span(a);
    endfunction

    // Once no earlier job on its buffer lacks its record, a stored job's
    // buffer is the one it reads. An invalid stored job may name an address
    // inside another job's buffer.
    function void take_snapshots();
      foreach (pending[i]) begin
        tb_job j = pending[i];
        bit    earlier = 0;
        if (!j.stored || j.sb_before_known) continue;
        for (int k = 0; k < i; k++)
          if (overlaps(pending[k], j) && writes_buffer(pending[k])) earlier = 1;
        if (earlier) continue;
        j.sb_before.delete();
        for (int b = 0; b < untouched_span(j); b++)
          j.sb_before.push_back(dram.read_byte(j.sb_addr + b));
        j.sb_before_known = 1;
      end
    endfunction

    // Every byte of the buffer as before the job, unless a later job on the
    // buffer may already have written it.
    function void check_untouched(tb_job j, string when);
      int differ = 0;
      int first = -1;
      if (!j.sb_before_known) return;
      foreach (pending[i])
        if (pending[i] != j && pending[i].order > j.order && overlaps(pending[i], j) &&
            writes_buffer(pending[i]))
          return;
      foreach (j.sb_before[b]) begin
        if (dram.read_byte(j.sb_addr + b) === j.sb_before[b]) continue;
        if (first < 0) first = b;
        differ++;
      end
      tb_check(differ == 0, $sformatf("%s %s: %0d soft-buffer bytes changed, the first at byte %0d (%02h, before %02h)",
                                      j.describe(), when, differ, first,
                                      first < 0 ? 8'h00 : dram.read_byte(j.sb_addr + first),
                                      first < 0 ? 8'h00 : j.sb_before[first]));
      cover_hit("stored_untouched_checked");
    endfunction

    // flags and codes a stored job may carry, Interface Specification 13.1
    function void check_stored_status(tb_job j, logic [15:0] seen);
      int code = seen[3:0];
      bit reject = seen[4+FL_HDR_REJECT];
      bit read = seen[4+FL_READ_ERROR];
      tb_check(!seen[4+FL_ZERO_OLD] && !seen[4+FL_WRITE_ERROR],
               $sformatf("%s stored job status %h carries ZERO_OLD or WRITE_ERROR", j.describe(), seen));
      tb_check(!(code inside {ST_NO_DATA, ST_LENGTH_ERROR}),
               $sformatf("%s stored job ended with code %0d", j.describe(), code));
      if (code == ST_NO_BUFFER)
        tb_check(reject != read, $sformatf("%s NO_BUFFER status %h, expected exactly one of HDR_REJECT and READ_ERROR",
                                           j.describe(), seen));
      else
        tb_check(!reject && !read, $sformatf("%s stored job status %h carries a buffer flag",
                                             j.describe(), seen));
      case (code)
        ST_DECODED: cover_hit(j.nibbles() ? "stored_sb4" : "stored_decoded");
        ST_DEADLINE, ST_BANK_INVALID: cover_hit("stored_skip");
        ST_NO_BUFFER: cover_hit(reject ? "stored_reject" : "stored_read_error");
        default: ;
      endcase
    endfunction

    // Beats read by a stored job, Interface Specification sections 10.3, 19.3
    // and 19.5: the whole buffer of its format once the header is usable, and
    // after a rejected header or a read error the bursts already issued, at
    // least the header's and never past the buffer. A header event comes
    // while the header's burst is still open, and read bursts of one ID
    // return in order, so at most eight bursts are then issued.
    function void check_stored_reads(tb_job j, logic [15:0] seen);
      int    data = j.nibbles() ? (j.walk_beats() + 1) / 2 : j.walk_beats();
      int    code = seen[3:0];
      string name = j.describe();
      if (!j.reads_header()) begin
        tb_check(j.stored_bursts == 0,
                 $sformatf("%s read %0d soft-buffer beats without a header read", name,
                           j.stored_beats));
        return;
      end
      tb_check(j.stored_outside == 0,
               $sformatf("%s %0d read bursts reach past its %0d beats", name, j.stored_outside,
                         j.sb_span() / 32));
      if (code != ST_NO_BUFFER) begin
        tb_check(j.stored_beats == 1 + data,
                 $sformatf("%s read %0d beats, expected %0d", name, j.stored_beats, 1 + data));
        return;
      end
      tb_check(j.stored_beats >= 1 && j.stored_beats <= 1 + data,
               $sformatf("%s NO_BUFFER read %0d beats, expected 1 to %0d", name, j.stored_beats,
                         1 + data));
      if (seen[4+FL_HDR_REJECT])
        tb_check(j.stored_bursts <= 8,
                 $sformatf("%s read %0d bursts after a rejected header, at most 8", name,
                           j.stored_bursts));
    endfunction

    // Bursts were out at the beat that ended a NO_BUFFER job: its header beat
    // for a rejected header, or its first error response.
    function void cover_drain(tb_job j, bit read_error);
      if (read_error ? dram.stored_drain_error.exists(j.sb_addr) && dram.stored_drain_error[j.sb_addr] :
          dram.stored_drain_header.exists(j.sb_addr) && dram.stored_drain_header[j.sb_addr])
        cover_hit("stored_drain");
    endfunction

    // A reset drops every job in flight. The first job of a pair may already
    // have its record, and its partner then never gets one.
    function void drop_all();
      foreach (pending[i]) if (pending[i].stored) check_untouched(pending[i], "after reset");
      foreach (pending[i]) begin
        if (pending[i].handle >= 0) sk_model_job_close(pending[i].handle);
        sk_model_sb_forget(pending[i].sb_addr);
        last_header.delete(pending[i].sb_addr);
        shadow.delete(pending[i].sb_addr);
        log_mark[pending[i].sb_addr] = dram.log.size() - 1;
        pending[i].dropped = 1;
      end
      pending.delete();
      awaiting_packet.delete();
      packets.delete();
      decode_job = null;
      for (int s = 0; s < SIDES; s++) side_job[s] = null;
      pair_open = null;
      last_recorded = null;
      record_scan = 0;
      trace_scan = 0;
      tb_reset();
    endfunction

    // -------------------------------------------------------------------------
    // TB contexts
    // -------------------------------------------------------------------------
    function void tb_reset();
      for (int c = 0; c < TB_CONTEXTS; c++) begin
        context_open[c] = 0;
        context_next[c] = 0;
        context_count[c] = 0;
        context_kprime[c] = 0;
        context_crc[c] = 0;
        context_incomplete[c] = 0;
        context_unknown[c] = 0;
      end
    endfunction

    // The TB step of a marked job that is not INVALID, in job order. Returns
    // the TB flags. The part is taken as sent unless its codeblock CRC failed,
    // and a TB holding such a part has an unknown CRC result (bit 3).
    function int tb_shadow_step(tb_job j, int status);
      int  c = j.tb_context;
      int  flags = 0;
      int  length = j.tb_crc_length();
      int  poly = length == 16 ? POLY_CRC16 : POLY_CRC24A;
      if (j.cb_index == 0) begin
        if (context_open[c]) flags |= TBF_INCOMPLETE;
        context_open[c] = 1;
        context_incomplete[c] = 0;
        context_unknown[c] = 0;
        context_crc[c] = 0;
      end else if (!context_open[c] || j.cb_index != context_next[c] ||
                   j.cb_count != context_count[c] || j.kprime() != context_kprime[c]) begin
        if (!context_open[c]) context_crc[c] = 0;
        context_open[c] = 1;
        context_incomplete[c] = 1;
      end
      context_count[c] = j.cb_count;
      context_kprime[c] = j.kprime();

      if ((status & 15) == ST_DECODED) begin
        if (j.transport == null || status[4+FL_CRC_FAIL]) context_unknown[c] = 1;
        else
          for (int i = 0; i < j.transport.part_bits(); i++)
            context_crc[c] = crc_advance(context_crc[c], j.transport.part_bit(j.part_index, i),
                                         length, poly);
      end else begin
        context_incomplete[c] = 1;
      end
      context_next[c] = j.cb_index + 1;

      if (j.cb_index == j.cb_count - 1) begin
        flags |= TBF_CLOSED;
        if (context_incomplete[c]) flags |= TBF_INCOMPLETE;
        else if (context_unknown[c]) flags |= 8;
        else if (context_crc[c] != 0) flags |= TBF_CRC_FAIL;
        context_open[c] = 0;
      end
      return flags;
    endfunction

    // the model's TB step, the rules' flags and the cover points of a job
    function int tb_step(tb_job j, int status, logic [15:0] seen);
      bit was_open = j.tb_context < TB_CONTEXTS ? context_open[j.tb_context] : 0;
      int stepped = sk_model_tb_step(j.handle);
      int expected;
      bit stepping = j.tb_mark && (status & 15) != ST_INVALID;
      tb_check(sk_model_job_status(j.handle) == stepped,
               $sformatf("%s model status %h after the TB step, which returned %h", j.describe(),
                         sk_model_job_status(j.handle), stepped));
      tb_check(stepped[12:0] == status[12:0],
               $sformatf("%s TB step changed the status from %h to %h", j.describe(), status,
                         stepped));
      if (!stepping) begin
        tb_check(stepped[15:13] == 0, $sformatf("%s %s job with TB flags %h", j.describe(),
                                                j.tb_mark ? "INVALID" : "unmarked", stepped));
        return stepped;
      end
      expected = tb_shadow_step(j, status);

      // A TB closed complete but with a codeblock whose CRC failed can give
      // either CRC result, and an r = 0 job still reports the TB it abandoned.
      if (expected & 8)
        tb_check(stepped[13] && stepped[15] == expected[2],
                 $sformatf("%s TB flags %b from the model, expected closed, complete and TB_INCOMPLETE %0b for an abandoned TB",
                           j.describe(), stepped[15:13], expected[2]));
      else
        tb_check(stepped[15:13] == expected[2:0],
                 $sformatf("%s TB flags %b from the model, %b by the TB rules", j.describe(),
                           stepped[15:13], expected[2:0]));
      if (j.want_tb_flags >= 0)
        tb_check(seen[15:13] == j.want_tb_flags[2:0],
                 $sformatf("%s TB flags %b in the record, the test expects %b", j.describe(),
                           seen[15:13], j.want_tb_flags[2:0]));

      // cover points from what the block reported
      if (seen[13] && !seen[14] && !seen[15]) begin
        cover_hit("tb_closed_pass");
        if (j.cb_count == 1 && j.crc_type == int'(CRC_16)) cover_hit("tb_single_crc16");
        if ((status & 15) == ST_DECODED && (j.kprime() - (j.cb_count > 1 ? 24 : 0)) % 64 == 0)
          cover_hit("tb_crc_end_last_byte");
      end
      if (seen[14]) cover_hit("tb_crc_fail_seen");
      if (seen[15]) cover_hit("tb_incomplete_seen");
      if (seen[15] && j.cb_index == 0 && was_open) cover_hit("tb_abandon_seen");
      if (j.cb_index > 0 && !was_open) cover_hit("tb_orphan_seen");
      if (j.tb_context == 3) cover_hit("tb_context_3_used");
      if (seen[13] && (status & 15) == ST_DECODED)
        crc_end_bytes[((j.kprime() - (j.cb_count > 1 ? 24 : 0)) / 8 - 1) % 8] = 1'b1;
      return stepped;
    endfunction

    // dw3 copies the marking fields of the descriptor
    function void check_record_marking(tb_job j, logic [255:0] raw);
      tb_check(raw[96] == j.tb_mark && raw[101:100] == j.tb_context[1:0] &&
               raw[111:104] == j.cb_index[7:0] && raw[119:112] == j.cb_count[7:0],
               $sformatf("%s record dw3 %h, expected mark %0b context %0d r %0d C %0d", j.describe(),
                         raw[127:96], j.tb_mark, j.tb_context, j.cb_index, j.cb_count));
      tb_check(raw[95:86] == 0 && raw[99:97] == 0 && raw[103:102] == 0 && raw[127:120] == 0 &&
               raw[63:59] == 0 && raw[55:54] == 0 && raw[47:46] == 0 && raw[39:38] == 0,
               $sformatf("%s record reserved bits set: %h", j.describe(), raw));
    endfunction

    // dw2 bits 21:16 hold the stop position, R - 1 for a decode that ends at
    // an iteration boundary and 0 for a job that is not decoded
    function void check_record_stop(tb_job j, logic [255:0] raw);
      int rows = sk_model_job_rows(j.handle);
      int expected = sk_model_job_stop_pos(j.handle);
      tb_check(raw[85:80] == expected[5:0],
               $sformatf("%s stop_pos %0d, expected %0d", j.describe(), raw[85:80], expected));
      if (!sk_model_job_decoded(j.handle))
        tb_check(expected == 0, $sformatf("%s model stop_pos %0d on a job not decoded",
                                          j.describe(), expected));
      else if (!(j.et_enable && j.et_layer))
        tb_check(expected == rows - 1,
                 $sformatf("%s model stop_pos %0d without layer termination, R %0d", j.describe(),
                           expected, rows));
    endfunction

    // Finish cycle from the published terms, T = T_START + (k - 1) * P + W(b) + 1
    function int stop_time(int bgi, int rows, int iters, int stop_pos);
      return sk_model_t_start() + (iters - 1) * sk_model_period(bgi, rows) +
             sk_model_sched_w(bgi, rows, stop_pos) + 1;
    endfunction

    function int finish_time(tb_job j, int iters, int stop_pos);
      return stop_time(j.bg == 1 ? 0 : 1, sk_model_job_rows(j.handle), iters, stop_pos);
    endfunction

    // -------------------------------------------------------------------------
    // Shares against the TB bit sequence
    // -------------------------------------------------------------------------
    // A marked packet carries the first S bits of its part, S as the
    // descriptor's r and C give it. An unmarked packet of a TB codeblock
    // carries the whole part first. Checked only with the codeblock CRC passing.
    function void check_share(tb_job j, tb_out_packet p);
      int bits;
      if (j.transport == null || j.part_index < 0 || j.final_status[4+FL_CRC_FAIL]) return;
      if (j.tb_mark) begin
        bits = j.transport.share_bits(j.cb_index, j.cb_count);
        tb_check(sk_model_job_share_bits(j.handle) == bits,
                 $sformatf("%s model share of %0d bits, expected %0d", j.describe(),
                           sk_model_job_share_bits(j.handle), bits));
        tb_check(p.data.size() == (bits + 63) / 64,
                 $sformatf("%s share packet of %0d beats for %0d bits", j.describe(),
                           p.data.size(), bits));
        share_residues[(bits / 8) % 8] = 1'b1;
      end else begin
        bits = j.transport.part_bits();
      end
      for (int i = 0; i < bits; i++) begin
        if (i / 64 >= p.data.size() || p.data[i/64][i%64] !== j.transport.part_bit(j.part_index, i)) begin
          tb_error($sformatf("%s packet bit %0d differs from bit %0d of the TB bit sequence",
                             j.describe(), i, j.part_index * j.transport.part_bits() + i));
          return;
        end
      end
      if (j.tb_mark)
        for (int i = bits; i < 64 * p.data.size(); i++)
          if (p.data[i/64][i%64] !== 1'b0) begin
            tb_error($sformatf("%s packet bit %0d past the share of %0d bits is not 0",
                               j.describe(), i, bits));
            return;
          end
      shares_checked++;
      check_count++;
    endfunction

    function void add_posting(tb_job jobs[$]);
      tb_posting posting = new();
      posting.jobs = jobs;
      postings.push_back(posting);
    endfunction

    // every posted TB whose codeblocks were all decoded: the shares in order
    // give the payload
    function void check_postings();
      foreach (postings[n]) begin
        tb_job       jobs[$] = postings[n].jobs;
        tb_transport t = jobs[0].transport;
        bit          joined[$];
        bit          whole = 1;
        foreach (jobs[r]) begin
          if (jobs[r].dropped || jobs[r].out_packet == null ||
              jobs[r].final_status[4+FL_CRC_FAIL]) whole = 0;
        end
        if (!whole || t == null) continue;
        foreach (jobs[r]) begin
          int bits = t.share_bits(r, t.count);
          for (int i = 0; i < bits; i++) joined.push_back(jobs[r].out_packet.data[i/64][i%64]);
        end
        tb_check(joined.size() == t.size,
                 $sformatf("%s: shares hold %0d bits, payload %0d", t.name, joined.size(), t.size));
        for (int i = 0; i < t.size && i < joined.size(); i++) begin
          if (joined[i] !== t.bits[i]) begin
            tb_error($sformatf("%s: reassembled payload bit %0d (byte %0d) differs", t.name, i,
                               i / 8));
            break;
          end
        end
        tbs_reassembled++;
      end
      tb_note($sformatf("transport blocks: %0d shares checked against the TB bit sequence, %0d posted TBs reassembled",
                        shares_checked, tbs_reassembled));
    endfunction


    // -------------------------------------------------------------------------
    // APP writes: un-rotate and compare with the model's write of that index
    // -------------------------------------------------------------------------
    // a write of both sides with one job ID, compared on lanes [0, Zc)
    function void app_write(int job_id, int iter, int row, int col, int rot,
                            logic [LANES*APP_W-1:0] data, longint cycle);
      app_write_side(SIDES_FULL, job_id, iter, row, col, rot, data, cycle);
    endfunction

    // A write of one side. A half job in the upper side holds its lanes at
    // [HALF_LANES, HALF_LANES + Zc) and keeps that side for its whole decode.
    function void app_write_side(sides_t sides, int job_id, int iter, int row, int col, int rot,
                                 logic [LANES*APP_W-1:0] data, longint cycle);
      int    slot = sides == SIDES_UPPER ? SIDE_UPPER : SIDE_LOWER;
      int    base = sides == SIDES_UPPER ? HALF_LANES : 0;
      tb_job j = side_job[slot];
      int    n;
      app_writes++;
      if (j == null || j.job_id != job_id || j.writes_seen >= sk_model_job_writes(j.handle)) begin
        j = null;
        foreach (pending[i]) begin
          if (pending[i].job_id == job_id && pending[i].writes_seen == 0 &&
              sk_model_job_writes(pending[i].handle) > 0) begin
            j = pending[i];
            break;
          end
        end
      end
      if (j == null) begin
        stray_writes++;
        tb_error($sformatf("APP write of job %0d (sides %b) iteration %0d row %0d column %0d at cycle %0d matches no job",
                           job_id, sides, iter, row, col, cycle));
        return;
      end
      // the compare goes on after a side error, so one error is reported once
      if (j.app_sides != SIDES_NONE && j.app_sides != sides)
        tb_error($sformatf("%s APP write %0d at cycle %0d on sides %b, earlier writes on sides %b",
                           j.describe(), j.writes_seen, cycle, sides, j.app_sides));
      else if (sides != SIDES_FULL && !j.half())
        tb_error($sformatf("%s APP write %0d at cycle %0d on sides %b only, but Zc %0d exceeds %0d lanes",
                           j.describe(), j.writes_seen, cycle, sides, j.zc, HALF_LANES));
      if (j.app_sides == SIDES_NONE) j.app_sides = sides;
      decode_job = j;
      side_job[slot] = j;
      if (sides == SIDES_FULL) side_job[SIDE_UPPER] = j;
      n = j.writes_seen;
      if (n == 0 && j.alt_handle >= 0) choose_table(j, cycle);
      j.writes_seen++;
      j.write_cycle.push_back(cycle);
      if (iter != sk_model_job_write_iter(j.handle, n) ||
          row != sk_model_job_write_row(j.handle, n) ||
          col != sk_model_job_write_col(j.handle, n)) begin
        tb_error($sformatf("%s APP write %0d at cycle %0d: iteration/row/column %0d/%0d/%0d, expected %0d/%0d/%0d",
                           j.describe(), n, cycle, iter, row, col,
                           sk_model_job_write_iter(j.handle, n), sk_model_job_write_row(j.handle, n),
                           sk_model_job_write_col(j.handle, n)));
        return;
      end
      check_count++;
      for (int i = 0; i < j.zc; i++) begin
        int lane = (i + rot) % j.zc;
        int seen = int'($signed(data[8*(base+i)+:8]));
        int expected = sk_model_job_write_lane(j.handle, n, lane);
        if ($isunknown(data[8*(base+i)+:8])) begin
          tb_error($sformatf("%s APP write %0d at cycle %0d: data lane %0d unknown", j.describe(),
                             n, cycle, base + i));
          return;
        end
        if (seen != expected) begin
          tb_error($sformatf("%s APP write %0d (iteration %0d row %0d column %0d) at cycle %0d: data lane %0d (model lane %0d) is %0d, expected %0d",
                             j.describe(), n, iter, row, col, cycle, base + i, lane, seen,
                             expected));
          return;
        end
      end
    endfunction

    // The first write gives the decode start. A load requested in an earlier
    // cycle holds the decode until it ends, so the new table applies.
    function void choose_table(tb_job j, longint cycle);
      longint tsc = cycle - sk_model_job_write_cycle(j.handle, 0);
      if (j.alt_load_cycle < 0 || j.alt_load_cycle >= tsc) return;
      j.swap_tables();
      j.alt_taken = 1;
    endfunction

    // -------------------------------------------------------------------------
    // Soft-buffer write-backs, checked when the final header lands
    // -------------------------------------------------------------------------
    function void drain_write_events();
      while (dram.events.size() > 0) begin
        tb_wr_event_t ev = dram.events.pop_front();
        if (ev.id != 2) continue;
        foreach (pending[i]) begin
          tb_job j = pending[i];
          int mode;
          if (j.sb_checked || j.handle < 0) continue;
          mode = sk_model_job_sb_mode(j.handle);
          if (mode == SB_UNTOUCHED) continue;
          if (j.sb_addr < ev.addr || j.sb_addr > ev.addr + 32 * ev.len) continue;
          if (ev.err && mode == SB_FLUSHED) flush_failed(j);
          if (ev.err && mode == SB_WRITTEN && ev.addr == j.sb_addr && ev.len == 0 && !ev.pending)
            final_failed(j);
          if (ev.err) break;
          check_buffer(j, mode);
          break;
        end
      end
    endfunction

    // A flush header with an error response is the job's only write, so the
    // old buffer stays in memory and the next job's walk counts from here.
    function void flush_failed(tb_job j);
      int last = dram.log.size() - 1;
      while (last >= 0 && !(dram.log[last].kind == LOG_B && dram.log[last].addr == j.sb_addr)) last--;
      j.sb_checked = 1;
      log_mark[j.sb_addr] = last;
      tb_check(j.write_error != WERR_NONE,
               $sformatf("%s flush header failed without an injected write error", j.describe()));
    endfunction

    // A final header with an error response is the job's last write, so the
    // buffer is judged with the pending header left over the new data.
    function void final_failed(tb_job j);
      tb_check(j.write_error == WERR_FINAL,
               $sformatf("%s final header failed without an injected write error", j.describe()));
      check_buffer(j, SB_WRITTEN, 1);
    endfunction

    function void check_buffer(tb_job j, int mode, bit final_lost = 0);
      logic [255:0] hdr = dram.read_beat(j.sb_addr);
      bit pending_bit = hdr[17];
      int bytes = sk_model_job_sb_bytes(j.handle);
      if (hdr[15:0] != HDR_MAGIC) return;
      if (mode == SB_WRITTEN && pending_bit && !final_lost) return;
      j.sb_checked = 1;
      check_walk(j, mode);
      j.old_header_known = last_header.exists(j.sb_addr);
      if (j.old_header_known) j.old_header = last_header[j.sb_addr];
      last_header[j.sb_addr] = hdr;
      check_header_table(j, hdr);
      for (int i = 0; i < 32; i++) begin
        logic [7:0] mask = i < 4 ? ~header_mask[8*i+:8] : 8'hFF;
        if ((hdr[8*i+:8] & mask) !== (8'(sk_model_job_sb_byte(j.handle, i)) & mask)) begin
          tb_error($sformatf("%s soft-buffer header byte %0d is %02h, expected %02h (header %h)",
                             j.describe(), i, hdr[8*i+:8], sk_model_job_sb_byte(j.handle, i), hdr));
          shadow.delete(j.sb_addr);
          return;
        end
      end
      check_count++;
      if (mode != SB_WRITTEN || j.write_error inside {WERR_DATA, WERR_HEADER}) begin
        shadow.delete(j.sb_addr);
        return;
      end
      tb_check(bytes == j.sb_span(),
               $sformatf("%s model buffer image of %0d bytes, expected %0d", j.describe(), bytes,
                         j.sb_span()));
      compare_image(j, bytes);
      if (j.nibbles()) check_codes(j);
      else shadow.delete(j.sb_addr);
    endfunction

    // every data byte of the buffer against the model's image
    function void compare_image(tb_job j, int bytes);
      for (int i = 32; i < bytes; i++) begin
        logic [7:0] seen = dram.read_byte(j.sb_addr + i);
        if (seen !== 8'(sk_model_job_sb_byte(j.handle, i))) begin
          if (j.nibbles())
            tb_error($sformatf("%s soft-buffer byte %0d (positions %0d and %0d) is %02h, expected %02h",
                               j.describe(), i, 2 * (i - 32), 2 * (i - 32) + 1, seen,
                               8'(sk_model_job_sb_byte(j.handle, i))));
          else
            tb_error($sformatf("%s soft-buffer position %0d is %0d, expected %0d", j.describe(),
                               i - 32, seen, byte'(sk_model_job_sb_byte(j.handle, i))));
          return;
        end
      end
      check_count++;
    endfunction

    // Beats read and written since the previous job's last header response on
    // the buffer, Interface Specification sections 10.3 to 10.6: none outside
    // the job's own span, the counts of a walk without error responses, none
    // read by a new-data job, and a flush as one header write. Bursts of a
    // stored job are charged to it, not to the stream job after it.
    function void check_walk(tb_job j, int mode);
      longint unsigned base = j.sb_addr;
      longint unsigned top = base + j.sb_span();
      longint unsigned limit = top;
      int              last = dram.log.size() - 1;
      int              data = j.nibbles() ? (j.walk_beats() + 1) / 2 : j.walk_beats();
      int              reads = 0, writes = 0, outside = 0;
      bit              zero_old = (sk_model_job_sb_byte(j.handle, 2) & 8) != 0;
      string           name = j.describe();
      if (dram.buffer_span.exists(base) && base + dram.buffer_span[base] > limit)
        limit = base + dram.buffer_span[base];
      while (last >= 0 && !(dram.log[last].kind == LOG_B && dram.log[last].addr == base)) last--;
      for (int i = log_mark.exists(base) ? log_mark[base] + 1 : j.log_start; i <= last; i++) begin
        // reads of stored jobs between the write-backs belong to no stream job
        if (dram.log[i].id != AXI_ID_SOFT || dram.log[i].addr < base || dram.log[i].addr >= limit ||
            !(dram.log[i].kind inside {LOG_AR, LOG_AW}) || dram.log[i].stored)
          continue;
        if (dram.log[i].addr + 32 * (dram.log[i].len + 1) > top) outside++;
        if (dram.log[i].kind == LOG_AR) reads += dram.log[i].len + 1;
        else writes += dram.log[i].len + 1;
      end
      log_mark[base] = last;
      tb_check(outside == 0, $sformatf("%s %0d soft-buffer bursts reach past its %0d beats", name,
                                       outside, j.sb_span() / 32));
      if (mode == SB_FLUSHED) begin
        tb_check(reads == 0 && writes == 1,
                 $sformatf("%s flush read %0d and wrote %0d beats, expected 0 and 1", name, reads,
                           writes));
        return;
      end
      if (j.new_data)
        tb_check(reads == 0, $sformatf("%s new-data job read %0d beats", name, reads));
      else if (!zero_old)
        tb_check(reads == 1 + data, $sformatf("%s read %0d beats, expected %0d", name, reads,
                                              1 + data));
      else
        tb_check(reads <= 1 + data, $sformatf("%s read %0d beats, at most %0d", name, reads,
                                              1 + data));
      if (j.write_error == WERR_HEADER)
        tb_check(writes == 2, $sformatf("%s wrote %0d beats after a failed pending header", name,
                                        writes));
      else if (j.read_error)
        tb_check(writes >= data + 2, $sformatf("%s wrote %0d beats, at least %0d", name, writes,
                                               data + 2));
      else
        tb_check(writes == data + 2, $sformatf("%s wrote %0d beats, expected %0d", name, writes,
                                               data + 2));
    endfunction

    // Format and levels of a header: a byte-format header carries 0 in every
    // level byte whatever its descriptor held, and reserved bits are 0.
    function void check_header_table(tb_job j, logic [255:0] hdr);
      bit ok = hdr[20] == j.sb_format[0];
      for (int i = 1; i < SB_LEVELS; i++)
        if (hdr[192+8*i+:8] != (j.nibbles() ? 8'(j.sb_levels[i]) : 8'h00)) ok = 0;
      tb_check(ok, $sformatf("%s header format %0b and level bytes %h, expected format %0d levels %s",
                             j.describe(), hdr[20], hdr[255:200], j.sb_format,
                             j.nibbles() ? sb_table_text(j.sb_levels) : "0"));
    endfunction

    function logic [3:0] nibble_at(longint unsigned base, int p);
      logic [7:0] value = dram.read_byte(base + 32 + p / 2);
      return p % 2 == 0 ? value[3:0] : value[7:4];
    endfunction

    // Every code of a 4-bit buffer against the second reference. The old
    // value is the level of the code seen after the previous job on the
    // buffer, unless the old buffer was taken as zero (new data, or zero_old
    // in the header). A position without a new value keeps its code.
    function void check_codes(tb_job j);
      int         sums[];
      bit         covered[];
      logic [7:0] old_bytes[$];
      bit         zero_old = j.new_data || (sk_model_job_sb_byte(j.handle, 2) & 8) != 0;
      int         errors = 0;
      sb4_checked++;
      if (j.llr.size() < j.e || (!zero_old && !shadow.exists(j.sb_addr))) begin
        sb4_reference_skipped++;
      end else begin
        if (!zero_old) old_bytes = shadow[j.sb_addr];
        j.new_sums(sums, covered);
        for (int p = 0; p < 64 * ((j.ncb + 63) / 64); p++) begin
          logic [3:0] seen = nibble_at(j.sb_addr, p);
          int         old_code = zero_old ? 0 : (p % 2 == 0 ? old_bytes[p/2][3:0] : old_bytes[p/2][7:4]);
          int         combined = 0;
          int         expected = 0;
          if (p < j.ncb) begin
            combined = j.filler_at(p) ? MAG_MAX : sat31(sb_level_of(old_code, j.sb_levels) + sums[p]);
            expected = sb_code_of(combined, j.sb_levels);
            if (!j.filler_at(p)) note_thresholds(j, combined);
            if (!zero_old && !covered[p] && !j.filler_at(p) && old_code != 8) begin
              if (seen !== 4'(old_code))
                tb_error($sformatf("%s position %0d not sent, code %h changed to %h", j.describe(),
                                   p, 4'(old_code), seen));
              if (old_code != 0) j.codes_kept++;
            end
          end
          j.codes_seen[seen] = 1'b1;
          if (seen !== 4'(expected)) begin
            errors++;
            if (errors <= 3)
              tb_error($sformatf("%s position %0d holds code %h, expected %h (old code %h, new sum %0d, combined %0d)",
                                 j.describe(), p, seen, 4'(expected), 4'(old_code),
                                 p < j.ncb ? sums[p] : 0, combined));
          end
        end
        tb_check(errors == 0, $sformatf("%s %0d positions differ from the second reference",
                                        j.describe(), errors));
        if (j.ties_seen > 0) cover_hit("sb4_tie");
      end
      shadow[j.sb_addr] = {};
      for (int i = 32; i < j.sb_span(); i++) shadow[j.sb_addr].push_back(dram.read_byte(j.sb_addr + i));
    endfunction

    // a buffer left in memory by a reset becomes the old buffer of the next job
    function void adopt_buffer(longint unsigned base, int span);
      last_header[base] = dram.read_beat(base);
      shadow[base] = {};
      for (int i = 32; i < span; i++) shadow[base].push_back(dram.read_byte(base + i));
    endfunction

    // combined values on a threshold, and exact ties between two levels
    function void note_thresholds(tb_job j, int combined);
      int magnitude = combined < 0 ? -combined : combined;
      for (int i = 1; i < SB_LEVELS; i++) begin
        if (magnitude != sb_threshold(j.sb_levels, i)) continue;
        j.thresholds_met[8*(combined < 0)+i] = 1'b1;
        if (sb_tie(j.sb_levels, i)) j.ties_seen++;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Completion records
    // -------------------------------------------------------------------------
    function void record(logic [255:0] raw, int ring_entry);
      tb_job j;
      int status;
      int iters, cap, rows;
      int limit = 0;
      longint unsigned t_start = raw[191:128];
      longint unsigned t_finish = raw[255:192];
      records++;
      drain_write_events();
      if (pending.size() == 0) begin
        tb_error($sformatf("completion record for job %0d with no job outstanding", raw[15:0]));
        return;
      end
      j = pending.pop_front();
      dram.window_record(j);
      while (!j.expect_record && pending.size() > 0) begin
        j = pending.pop_front();
        dram.window_record(j);
      end
      take_snapshots();
      j.recorded = 1;
      j.record_raw = raw;
      finished.push_back(j);
      claim_record_write(j, raw);
      if (raw[15:0] !== j.job_id[15:0]) begin
        tb_error($sformatf("record job id %0d, expected %s", raw[15:0], j.describe()));
        return;
      end

      j.record_cycle = sys.cycle;
      if (sk_model_job_writes(j.handle) > 0) begin
        limit = iteration_limit(j, t_start);
        void'(sk_model_job_finish(j.handle, t_start, limit));
      end else begin
        void'(sk_model_job_finish(j.handle, t_start, 0));
      end
      status = sk_model_job_status(j.handle);
      iters = sk_model_job_iters(j.handle);
      cap = sk_model_job_cap(j.handle);
      rows = sk_model_job_rows(j.handle);
      status = tb_step(j, status, raw[31:16]);
      if (sk_model_job_decoded(j.handle) && t_finish > j.deadline) status |= 1 << 11;
      j.final_status = status;
      j.model_final = 1;
      check_record_trace(j, raw);
      check_not_confirmed(j, raw);
      j.record_tb_flags = int'(raw[31:29]);
      tb_note($sformatf("record %s: status %h (expected %h), iterations %0d cap %0d rows %0d, t_start %0d t_finish %0d, paired %0b, APP sides %b",
                        j.describe(), raw[31:16], status[15:0], raw[37:32], raw[45:40], raw[53:48],
                        t_start, t_finish, raw[57], j.app_sides));

      tb_check(raw[31:16] == status[15:0],
               $sformatf("%s status %h, expected %h", j.describe(), raw[31:16], status));
      tb_check(raw[79:64] == j.ring_index[15:0],
               $sformatf("%s ring index %0d, expected %0d", j.describe(), raw[79:64], j.ring_index));
      tb_check(raw[56] == (j.bg == 2), $sformatf("%s record bg bit", j.describe()));
      check_record_marking(j, raw);
      check_record_stop(j, raw);
      if (j.stored) begin
        check_stored_status(j, raw[31:16]);
        check_stored_reads(j, raw[31:16]);
        check_untouched(j, "at its record");
        if (raw[57]) cover_hit("stored_pair");
        if (raw[19:16] == ST_NO_BUFFER) cover_drain(j, raw[20+FL_READ_ERROR]);
      end

      // a decode start lies between the submission and the record
      if ((status & 15) inside {ST_DECODED, ST_DEADLINE, ST_BANK_INVALID} &&
          !timer.loaded_between(j.submit_cycle, sys.cycle))
        tb_check(t_start >= timer.time_at(j.submit_cycle) && t_start <= timer.time_at(sys.cycle),
                 $sformatf("%s t_start %0d outside the job's lifetime (times %0d to %0d)",
                           j.describe(), t_start, timer.time_at(j.submit_cycle),
                           timer.time_at(sys.cycle)));

      case (status & 15)
        ST_DECODED: begin
          longint tsc = timer.cycle_of(t_start, sys.cycle);
          tb_check(raw[37:32] == iters, $sformatf("%s iterations %0d, expected %0d", j.describe(),
                                                   raw[37:32], iters));
          tb_check(raw[45:40] == cap, $sformatf("%s cap %0d, expected %0d", j.describe(),
                                                 raw[45:40], cap));
          tb_check(raw[53:48] == rows, $sformatf("%s rows %0d, expected %0d", j.describe(),
                                                  raw[53:48], rows));
          tb_check(sk_model_job_cycles(j.handle) ==
                   finish_time(j, iters, sk_model_job_stop_pos(j.handle)),
                   $sformatf("%s model T %0d, published T(bg, R, %0d, %0d) = %0d", j.describe(),
                             sk_model_job_cycles(j.handle), iters, sk_model_job_stop_pos(j.handle),
                             finish_time(j, iters, sk_model_job_stop_pos(j.handle))));
          tb_check(t_finish == timer.time_at(tsc + sk_model_job_cycles(j.handle)),
                   $sformatf("%s finish time %0d, start %0d: decode took %0d cycles, expected T(bg, R, %0d, %0d) = %0d",
                             j.describe(), t_finish, t_start, longint'(t_finish - t_start), iters,
                             sk_model_job_stop_pos(j.handle), sk_model_job_cycles(j.handle)));
          if (check_app_writes)
            tb_check(j.writes_seen == sk_model_job_writes(j.handle),
                     $sformatf("%s %0d APP writes seen, expected %0d", j.describe(), j.writes_seen,
                               sk_model_job_writes(j.handle)));
          if (check_write_cycles && tsc >= 0) begin
            for (int n = 0; n < j.write_cycle.size() && n < sk_model_job_writes(j.handle); n++) begin
              if (j.write_cycle[n] - tsc != sk_model_job_write_cycle(j.handle, n)) begin
                tb_error($sformatf("%s APP write %0d in cycle t_s + %0d, expected t_s + %0d",
                                   j.describe(), n, j.write_cycle[n] - tsc,
                                   sk_model_job_write_cycle(j.handle, n)));
                break;
              end
            end
          end
          awaiting_packet.push_back(j);
        end
        ST_DEADLINE: begin
          tb_check(raw[37:32] == 0 && raw[45:40] == cap && raw[53:48] == rows &&
                   t_finish == t_start,
                   $sformatf("%s DEADLINE_SKIP record fields %h, expected cap %0d rows %0d",
                             j.describe(), raw[127:0], cap, rows));
          tb_check(j.writes_seen == 0, $sformatf("%s skipped job wrote the APP", j.describe()));
        end
        ST_BANK_INVALID: begin
          tb_check(raw[37:32] == 0 && raw[45:40] == 0 && raw[53:48] == rows &&
                   t_finish == t_start,
                   $sformatf("%s BANK_INVALID record fields %h, expected rows %0d", j.describe(),
                             raw[127:0], rows));
        end
        default: begin
          tb_check(raw[53:32] == 0 && t_start == 0 && t_finish == 0,
                   $sformatf("%s record fields of an undecoded job %h", j.describe(), raw));
        end
      endcase

      if (sk_model_job_sb_mode(j.handle) != SB_UNTOUCHED &&
          j.write_error inside {WERR_NONE, WERR_FINAL})
        tb_check(j.sb_checked, $sformatf("%s soft buffer not seen written back before its record",
                                         j.describe()));
      cover_record(j, status, t_start, limit);
      pair_record(j, raw);
      match_packets();
      release_done();
    endfunction

    // -------------------------------------------------------------------------
    // Convergence traces and record writes
    // -------------------------------------------------------------------------
    // The next write of the completion writer's ID of one kind, a record or a
    // trace burst, in AW order. Records are written in job order, and so are
    // traces, so each job claims the next of each that it has.
    function int claim_write(bit trace_burst);
      for (int i = trace_burst ? trace_scan : record_scan; i < dram.cpl_writes.size(); i++) begin
        if (dram.cpl_writes[i].claimed || (dram.cpl_writes[i].len != 0) != trace_burst) continue;
        dram.cpl_writes[i].claimed = 1;
        if (trace_burst) trace_scan = i + 1;
        else record_scan = i + 1;
        return i;
      end
      return -1;
    endfunction

    // the record in the ring is the one the block wrote
    function void claim_record_write(tb_job j, logic [255:0] raw);
      int n = claim_write(0);
      j.record_write = n;
      if (n < 0) begin
        tb_error($sformatf("%s record in the ring without a record write", j.describe()));
        return;
      end
      tb_check(dram.cpl_writes[n].data[AXI_DATA_W-1:0] === raw,
               $sformatf("%s record in the ring %h, written as %h", j.describe(), raw,
                         dram.cpl_writes[n].data[AXI_DATA_W-1:0]));
    endfunction

    // the 128 bytes of the model's trace, word i at bits 32i + 31 to 32i
    function logic [TRACE_BEATS*AXI_DATA_W-1:0] model_trace(tb_job j);
      logic [TRACE_BEATS*AXI_DATA_W-1:0] bits = '0;
      for (int i = 0; i < TRACE_WORDS; i++)
        bits[TRACE_WORD_W*i+:TRACE_WORD_W] = sk_model_job_trace_word(j.handle, i);
      return bits;
    endfunction

    function string trace_word_text(logic [TRACE_WORD_W-1:0] word);
      trace_word_t fields = word;
      return $sformatf("unsat %0d flips %0d", fields.unsat, fields.flips);
    endfunction

    function void compare_trace(tb_job j, int n);
      logic [TRACE_BEATS*AXI_DATA_W-1:0] expected = model_trace(j);
      logic [TRACE_BEATS*AXI_DATA_W-1:0] seen = dram.cpl_writes[n].data;
      for (int i = 0; i < TRACE_WORDS; i++) begin
        if (seen[TRACE_WORD_W*i+:TRACE_WORD_W] === expected[TRACE_WORD_W*i+:TRACE_WORD_W]) continue;
        tb_error($sformatf("%s trace word %0d (iteration %0d) is %h (%s), expected %h (%s), %0d iterations, stop position %0d",
                           j.describe(), i, i + 1, seen[TRACE_WORD_W*i+:TRACE_WORD_W],
                           trace_word_text(seen[TRACE_WORD_W*i+:TRACE_WORD_W]),
                           expected[TRACE_WORD_W*i+:TRACE_WORD_W],
                           trace_word_text(expected[TRACE_WORD_W*i+:TRACE_WORD_W]),
                           sk_model_job_iters(j.handle), sk_model_job_stop_pos(j.handle)));
        return;
      end
      check_count++;
      traces_checked++;
    endfunction

    // One 4-beat burst at trace_addr, its response before the record's write
    // address, and record dw1 bit 26 as that response. An INVALID job and an
    // untraced one have no trace and bit 26 is 0.
    function void check_record_trace(tb_job j, logic [255:0] raw);
      int            code = int'(raw[19:16]);
      int            n;
      tb_cpl_write_t w;
      if (!j.trace || code == ST_INVALID) begin
        tb_check(raw[CPL_TRACE_ERROR] == 1'b0,
                 $sformatf("%s record trace_error %0b without a trace", j.describe(),
                           raw[CPL_TRACE_ERROR]));
        if (j.trace) cover_hit("trace_invalid");
        return;
      end
      n = claim_write(1);
      j.trace_write = n;
      if (n < 0) begin
        tb_error($sformatf("%s record with code %0d but no trace burst", j.describe(), code));
        return;
      end
      w = dram.cpl_writes[n];
      tb_check(w.addr == j.trace_addr && w.len == int'(AXI_LEN_TRACE) && w.beats == TRACE_BEATS,
               $sformatf("%s trace burst at %h of %0d beats (%0d sent), expected %h and %0d",
                         j.describe(), w.addr, w.len + 1, w.beats, j.trace_addr, TRACE_BEATS));
      if (j.record_write >= 0)
        tb_check(w.b_cycle >= 0 && dram.cpl_writes[j.record_write].aw_cycle > w.b_cycle,
                 $sformatf("%s record address in cycle %0d, trace response in cycle %0d",
                           j.describe(), dram.cpl_writes[j.record_write].aw_cycle, w.b_cycle));
      compare_trace(j, n);
      tb_check(raw[CPL_TRACE_ERROR] == w.err,
               $sformatf("%s record trace_error %0b, trace response %s", j.describe(),
                         raw[CPL_TRACE_ERROR], w.err ? "SLVERR" : "OKAY"));
      if (w.err) cover_hit("trace_error");
      if (code != ST_DECODED) cover_hit("trace_not_decoded");
      else begin
        cover_hit("trace_decoded");
        if (j.et_enable && j.et_layer && raw[85:80] != raw[53:48] - 1) cover_hit("trace_layer_stop");
      end
      if (raw[57]) cover_hit("trace_pair");
      if (j.stored) cover_hit("trace_stored");
    endfunction

    // The iteration-level test is that both counts of the iteration are 0,
    // so NOT_CONFIRMED is 0 exactly when the last word is 0. A layer-level
    // stop follows R clean rows, which hold every row the last word counts,
    // so the rule holds with et_layer 1 as well.
    function void check_not_confirmed(tb_job j, logic [255:0] raw);
      int unsigned word;
      int          iters = sk_model_job_iters(j.handle);
      if (raw[19:16] != ST_DECODED || iters < 1) return;
      word = sk_model_job_trace_word(j.handle, iters - 1);
      tb_check(raw[20+FL_NOT_CONFIRMED] == (word != 0),
               $sformatf("%s NOT_CONFIRMED %0b, the last iteration's word is %h (%s)", j.describe(),
                         raw[20+FL_NOT_CONFIRMED], word, trace_word_text(word)));
      not_confirmed_checked++;
    endfunction

    // first record write with an error response since the last reset or
    // ring reset, -1 if none
    function longint record_halt_cycle();
      longint halt = -1;
      foreach (dram.cpl_writes[i]) begin
        tb_cpl_write_t w = dram.cpl_writes[i];
        if (w.len != 0 || w.b_cycle <= reset_cycle) continue;
        if (halt >= 0 && ring_reset_between(halt, w.b_cycle)) halt = -1;
        if (halt < 0 && w.err) halt = w.b_cycle;
      end
      return halt;
    endfunction

    function bit ring_reset_between(longint after_cycle, longint upto_cycle);
      foreach (ring_reset_cycles[i])
        if (ring_reset_cycles[i] > after_cycle && ring_reset_cycles[i] <= upto_cycle) return 1;
      return 0;
    endfunction

    // Trace bursts that no record claimed belong to traced jobs dropped after
    // a fatal completion error, issued before its response, in job order.
    function void check_unclaimed_traces();
      longint halt = record_halt_cycle();
      tb_job  dropped[$];
      int     k = 0;
      foreach (pending[i]) begin
        tb_job j = pending[i];
        if (!j.recorded && j.trace && j.handle >= 0 && sk_model_job_valid(j.handle))
          dropped.push_back(j);
      end
      for (int i = trace_scan; i < dram.cpl_writes.size(); i++) begin
        tb_cpl_write_t w = dram.cpl_writes[i];
        if (w.len == 0 || w.claimed) continue;
        if (halt >= 0 && w.aw_cycle > halt) begin
          tb_error($sformatf("trace burst at %h in cycle %0d, after the record error response in cycle %0d",
                             w.addr, w.aw_cycle, halt));
          continue;
        end
        while (k < dropped.size() && dropped[k].trace_addr != w.addr) k++;
        if (halt < 0 || k == dropped.size()) begin
          tb_error($sformatf("trace burst at %h in cycle %0d matches no traced job", w.addr,
                             w.aw_cycle));
          continue;
        end
        dram.cpl_writes[i].claimed = 1;
        dropped[k].trace_write = i;
        if (dropped[k].model_final) compare_trace(dropped[k], i);
        k++;
      end
      foreach (dropped[i]) if (halt >= 0) cover_hit("trace_after_fatal");
      if (traces_checked > 0 || not_confirmed_checked > 0)
        tb_note($sformatf("traces: %0d compared with the model, NOT_CONFIRMED checked on %0d records",
                          traces_checked, not_confirmed_checked));
    endfunction

    // -------------------------------------------------------------------------
    // Counters expected at the end of a test
    // -------------------------------------------------------------------------
    function void note_reset(longint cycle);
      reset_cycle = cycle;
    endfunction

    // first cycle whose events the counters hold
    function longint counting_from();
      return clear_cycle > reset_cycle ? clear_cycle : reset_cycle + 1;
    endfunction

    // A packet is stray unless a stream job took it: every code of a job
    // that had its packet, and a job without a record that expected one.
    function bit packet_stray(tb_packet p);
      tb_job j = p.job;
      if (j == null || j.stored) return 1;
      if (j.recorded)
        return !(j.record_code inside {ST_DECODED, ST_INVALID, ST_LENGTH_ERROR, ST_DEADLINE,
                                       ST_BANK_INVALID});
      return j.packet_outcome == PKT_NONE;
    endfunction

    // Record counters from the record writes with OKAY responses while the
    // writer was not halted, BUSY_CYCLES from the decode starts. A decode
    // start counts T cycles, from t_s + BUSY_DELAY to t_f + BUSY_DELAY - 1 of
    // its later finish t_f, and a job without a record gives its start and
    // finish by its APP writes.
    // STRAY_COUNT lies in [stray, stray_high] when a packet was drained
    // across a count_clear.
    function void counter_expectations(output int unsigned expected[TB_COUNTERS],
                                       output int unsigned stray_high, output bit busy_known);
      longint from = counting_from();
      longint halt = -1;
      longint finish_of[longint];
      foreach (expected[i]) expected[i] = 0;
      stray_high = 0;
      busy_known = 1;

      foreach (dram.cpl_writes[i]) begin
        tb_cpl_write_t w = dram.cpl_writes[i];
        logic [15:0]   status = w.data[31:16];
        if (w.len != 0 || w.b_cycle < 0 || w.b_cycle <= reset_cycle) continue;
        if (halt >= 0 && ring_reset_between(halt, w.b_cycle)) halt = -1;
        if (halt >= 0) continue;
        if (w.err) begin
          halt = w.b_cycle;
          continue;
        end
        if (w.b_cycle < from) continue;
        expected[C_JOB]++;
        if (status[3:0] == ST_DECODED) begin
          expected[C_DECODE]++;
          expected[C_ITER] += int'(w.data[37:32]);
        end
        if (status[4+FL_EARLY_TERM]) expected[C_ET]++;
        if (status[4+FL_CRC_FAIL]) expected[C_CRC_FAIL]++;
        if (status[3:0] == ST_DEADLINE) expected[C_SKIP]++;
        if (status[4+FL_CAPPED]) expected[C_CAPPED]++;
      end

      foreach (finished[i]) begin
        tb_job j = finished[i];
        if (j.record_code != ST_DECODED || j.dropped) continue;
        if (j.decode_cycle < 0) busy_known = 0;
        else if (j.decode_cycle > reset_cycle)
          if (!finish_of.exists(j.decode_cycle) || finish_of[j.decode_cycle] < j.finish_cycle)
            finish_of[j.decode_cycle] = j.finish_cycle;
      end
      foreach (pending[i]) begin
        tb_job  j = pending[i];
        longint start;
        if (j.recorded || j.handle < 0) continue;
        if (j.writes_seen == 0) begin
          if (!check_app_writes && sk_model_job_writes_upto(j.handle, 1) > 0) busy_known = 0;
          continue;
        end
        start = j.write_cycle[0] - sk_model_job_write_cycle(j.handle, 0);
        if (start <= reset_cycle) continue;
        if (!finish_of.exists(start) || finish_of[start] < j.write_cycle[$] + 1)
          finish_of[start] = j.write_cycle[$] + 1;
      end
      foreach (finish_of[start]) begin
        longint first = start + BUSY_DELAY > from ? start + BUSY_DELAY : from;
        if (finish_of[start] + BUSY_DELAY > first)
          expected[C_BUSY] += int'(finish_of[start] + BUSY_DELAY - first);
      end

      foreach (completed_packets[i]) begin
        tb_packet p = completed_packets[i];
        if (p.first_cycle <= reset_cycle || p.last_cycle < from || !packet_stray(p)) continue;
        // counted in its decision cycle, the cycle before its first beat
        if (p.first_cycle - 1 >= from) expected[C_STRAY]++;
        stray_high++;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Pair decoding seen in the records
    // -------------------------------------------------------------------------
    // CTRL as written over APB, for the pair_disable bit at a decode start,
    // count_clear and ring_reset
    function void ctrl_write(longint cycle, logic [31:0] value);
      ctrl_cycle.push_back(cycle);
      ctrl_value.push_back(value);
      if (value[CTRL_COUNT_CLEAR]) clear_cycle = cycle;
      if (value[CTRL_RING_RESET]) ring_reset_cycles.push_back(cycle);
    endfunction

    function bit pair_disable_at(longint cycle);
      for (int i = ctrl_cycle.size() - 1; i >= 0; i--)
        if (ctrl_cycle[i] <= cycle) return ctrl_value[i][CTRL_PAIR_DISABLE];
      return 0;
    endfunction

    // An APB write lands within a cycle of the host's own count, so only a
    // bit held over the two cycles either side of the start is binding.
    function bit pair_disable_held(longint cycle);
      for (longint c = cycle - 2; c <= cycle + 2; c++) if (!pair_disable_at(c)) return 0;
      return 1;
    endfunction

    // Records arrive in job order. A paired record stays open until the next
    // record, which must be its partner.
    function void pair_record(tb_job j, logic [255:0] raw);
      tb_job previous = last_recorded;
      int code = int'(raw[19:16]);
      j.paired = raw[57];
      j.record_code = code;
      j.record_rows = int'(raw[53:48]);
      j.record_t_start = raw[191:128];
      last_recorded = j;

      if (pair_open != null && !j.paired) begin
        tb_error($sformatf("%s paired, but the next record (%s) is not", pair_open.describe(),
                           j.describe()));
        pair_open = null;
      end

      if (j.paired) begin
        paired_records++;
        tb_check(!expect_no_pairs, $sformatf("%s paired in a test that expects no pairs",
                                             j.describe()));
        tb_check(j.half(), $sformatf("%s paired, but Zc %0d exceeds %0d lanes", j.describe(),
                                     j.zc, HALF_LANES));
        tb_check(code inside {ST_DECODED, ST_DEADLINE},
                 $sformatf("%s paired with status code %0d", j.describe(), code));
        if (pair_open == null) pair_open = j;
        else begin
          check_pair(pair_open, j);
          pair_open = null;
        end
      end else if (previous != null) begin
        cover_refusal(previous, j);
      end
      cover_alone(j);
    endfunction

    function void check_pair(tb_job a, tb_job b);
      longint start_cycle = timer.cycle_of(a.record_t_start, sys.cycle);
      string  names = $sformatf("pair of %s and %s", a.describe(), b.describe());
      a.partner = b;
      b.partner = a;
      pairs_formed++;
      cover_hit("pair_formed");
      if (a.nibbles() && b.nibbles()) cover_hit("sb4_pair");
      if (a.record_code == ST_DEADLINE || b.record_code == ST_DEADLINE)
        cover_hit("pair_one_skipped");
      if (a.record_code == ST_DECODED && b.record_code == ST_DECODED &&
          a.record_stop() != b.record_stop())
        cover_hit("et_layer_pair_split");
      tb_note($sformatf("%s, t_start %0d", names, a.record_t_start));

      tb_check(b.order == a.order + 1,
               $sformatf("%s: jobs %0d and %0d apart in job order", names, a.order,
                         b.order));
      tb_check(a.record_t_start == b.record_t_start,
               $sformatf("%s: t_start %0d and %0d", names, a.record_t_start, b.record_t_start));
      tb_check(a.bg == b.bg && a.zc == b.zc && a.ofs_bank == b.ofs_bank,
               $sformatf("%s: bg, Zc or ofs_bank differ", names));
      tb_check(a.record_rows == b.record_rows,
               $sformatf("%s: rows %0d and %0d", names, a.record_rows, b.record_rows));
      if (a.app_sides != SIDES_NONE && b.app_sides != SIDES_NONE)
        tb_check((a.app_sides == SIDES_LOWER && b.app_sides == SIDES_UPPER) ||
                 (a.app_sides == SIDES_UPPER && b.app_sides == SIDES_LOWER),
                 $sformatf("%s: APP writes on sides %b and %b", names, a.app_sides, b.app_sides));
      if (start_cycle >= 0)
        tb_check(!pair_disable_held(start_cycle),
                 $sformatf("%s started in cycle %0d with CTRL.pair_disable set", names,
                           start_cycle));
    endfunction

    // the cases of a half job that decodes alone, taken in the order of the
    // Interface Specification, section 17.6
    function void cover_refusal(tb_job a, tb_job next);
      longint start_cycle;
      if (a.paired || !a.half() || next.order != a.order + 1) return;
      if (!(a.record_code inside {ST_DECODED, ST_DEADLINE, ST_BANK_INVALID})) return;
      start_cycle = timer.cycle_of(a.record_t_start, sys.cycle);
      if (!next.half()) cover_hit("pair_refused_full");
      else if (next.record_code inside {ST_INVALID, ST_NO_DATA, ST_LENGTH_ERROR})
        cover_hit("pair_refused_partner_error");
      else if (next.bg != a.bg || next.zc != a.zc || next.ofs_bank != a.ofs_bank ||
               next.record_rows != a.record_rows)
        cover_hit("pair_refused_differ");
      else if (a.record_code == ST_BANK_INVALID) cover_hit("pair_refused_bank_invalid");
      else if (start_cycle >= 0 && pair_disable_held(start_cycle))
        cover_hit("pair_refused_disabled");
      else cover_hit("pair_refused_not_loaded");
    endfunction

    // a half job alone in the upper side, and a full job behind two such jobs
    function void cover_alone(tb_job j);
      tb_job earlier[$];
      if (!j.paired && j.half() && j.app_sides == SIDES_UPPER) cover_hit("pair_upper_alone");
      if (j.half() || j.record_code != ST_DECODED) return;
      foreach (finished[i]) if (finished[i] != j) earlier.push_back(finished[i]);
      if (earlier.size() < 2) return;
      if (earlier[$].order + 1 != j.order || earlier[$].order != earlier[$-1].order + 1) return;
      if (earlier[$].half() && earlier[$-1].half() && !earlier[$].paired && !earlier[$-1].paired &&
          earlier[$].record_code == ST_DECODED && earlier[$-1].record_code == ST_DECODED)
        cover_hit("pair_full_behind_halves");
    endfunction

    // -------------------------------------------------------------------------
    // Pair queries and requirements for tests
    // -------------------------------------------------------------------------
    function int paired_count();
      return paired_records;
    endfunction

    function tb_job partner_of(tb_job j);
      return j.partner;
    endfunction

    // job ID of the partner of the latest recorded job with this ID, -1 if none
    function int partner_id(int job_id);
      for (int i = finished.size() - 1; i >= 0; i--)
        if (finished[i].job_id == job_id)
          return finished[i].partner == null ? -1 : finished[i].partner.job_id;
      return -1;
    endfunction

    // every listed job must end paired (or, with paired 0, alone)
    function void expect_paired(tb_job jobs[$], bit paired = 1);
      foreach (jobs[i]) begin
        jobs[i].want_paired = paired;
        expectations.push_back(jobs[i]);
      end
    endfunction

    function void expect_partners(tb_job first, tb_job second);
      first.want_paired = 1;
      second.want_paired = 1;
      first.want_partner = second;
      second.want_partner = first;
      expectations.push_back(first);
      expectations.push_back(second);
    endfunction

    function void check_expectations();
      foreach (expectations[i]) begin
        tb_job j = expectations[i];
        if (j.dropped) continue;
        if (!j.recorded) begin
          tb_error($sformatf("%s required %s, but has no record", j.describe(),
                             j.want_paired ? "paired" : "alone"));
          continue;
        end
        tb_check(j.paired == j.want_paired,
                 $sformatf("%s %s, required %s", j.describe(), j.paired ? "paired" : "alone",
                           j.want_paired ? "paired" : "alone"));
        if (j.want_partner != null && j.paired)
          tb_check(j.partner == j.want_partner,
                   $sformatf("%s paired with job %0d, required with %s", j.describe(),
                             j.partner == null ? -1 : j.partner.job_id,
                             j.want_partner.describe()));
      end
    endfunction

    // An open paired record at the end is an error, unless its partner was
    // never to write a record.
    function void check_pair_open();
      bit excused = 0;
      if (pair_open == null) return;
      foreach (pending[i])
        if (pending[i].order == pair_open.order + 1 && !pending[i].expect_record) excused = 1;
      tb_check(excused, $sformatf("%s paired, but no record follows it", pair_open.describe()));
    endfunction

    // A pair starting just after an earlier start's last TLAST while the
    // start before that still holds its output: both buffers were held.
    function void cover_pair_buffers();
      tb_job  first[$];
      longint tlast[$];
      longint finish[$];
      foreach (finished[i]) begin
        tb_job j = finished[i];
        if (j.decode_cycle < 0) continue;
        if (first.size() > 0 && first[$].decode_cycle == j.decode_cycle && j.partner != null) begin
          if (j.tlast_cycle > tlast[$]) tlast[$] = j.tlast_cycle;
          if (j.finish_cycle > finish[$]) finish[$] = j.finish_cycle;
          continue;
        end
        first.push_back(j);
        tlast.push_back(j.tlast_cycle);
        finish.push_back(j.finish_cycle);
      end
      for (int k = 2; k < first.size(); k++) begin
        if (first[k].partner == null || tlast[k-2] < 0 || tlast[k-1] < 0) continue;
        if (first[k].decode_cycle >= tlast[k-2] && first[k].decode_cycle <= tlast[k-2] + 16 &&
            first[k-1].decode_cycle <= tlast[k-2] && tlast[k-1] > tlast[k-2] &&
            first[k].decode_cycle > finish[k-1] + 16)
          cover_hit("pair_hd_buffers_full");
      end
      foreach (finished[i]) begin
        tb_job a = finished[i];
        if (a.partner == null || a.partner.order != a.order + 1) continue;
        if (a.tlast_cycle >= 0 && a.partner.finish_cycle >= 0 &&
            a.tlast_cycle < a.partner.finish_cycle)
          cover_hit("pair_first_out_early");
      end
    endfunction

    // -------------------------------------------------------------------------
    // Cover points seen in a record
    // -------------------------------------------------------------------------
    function void cover_record(tb_job j, int status, longint unsigned t_start, int limit);
      int code = status & 15;
      cover_status(status);
      if (!(code inside {ST_INVALID, ST_NO_DATA, ST_LENGTH_ERROR}) && j.e > j.ncb - j.filler)
        cover_hit("repeat_position");
      if (code == ST_DEADLINE && t_start > j.deadline) cover_hit("deadline_past_at_start");
      if (sk_model_job_sb_mode(j.handle) == SB_FLUSHED && j.sb_checked)
        cover_hit("flush_without_packet");
      cover_sb4(j, status);
      cover_layer_stop(j);
      if (code != ST_DECODED) return;

      j.decode_cycle = timer.cycle_of(t_start, sys.cycle);
      j.finish_cycle = j.decode_cycle + sk_model_job_cycles(j.handle);
      if (j.table_format == OFS_FORMAT_1) begin
        logic [15:0] codes = j.codes_applied(sk_model_job_iters(j.handle));
        cover_hit("wgt_fmt1_decode");
        if (codes[8]) cover_hit("wgt_code8_applied");
        if (codes[7]) cover_hit("wgt_code7_applied");
        if (clamp_scan && clamp_seen(j)) begin
          clamps_proven++;
          cover_hit("wgt_clamp_31");
        end
      end
      if (j.zc == 2) cover_hit("min_zc");
      if (status[4+FL_EARLY_TERM]) cover_hit("et_speculative_cancel");
      if (limit > 0 && sk_model_job_iters(j.handle) == limit && limit < sk_model_job_cap(j.handle))
        cover_hit("time_load_stop");
      if (sk_model_sched_events(j.bg - 1, sk_model_job_rows(j.handle), sk_model_job_iters(j.handle),
                                0) > 0)
        cover_hit("scoreboard_stall_same_cycle");
      if (sk_model_sched_events(j.bg - 1, sk_model_job_rows(j.handle), sk_model_job_iters(j.handle),
                                1) > 0)
        cover_hit("write_port_delay");
      foreach (ofs_load_cycle[i])
        if (ofs_load_bank[i] == j.ofs_bank && ofs_load_cycle[i] >= j.decode_cycle &&
            ofs_load_cycle[i] < j.finish_cycle)
          cover_hit("ofs_load_bank_busy");
    endfunction

    // A decode that the layer test ended carries EARLY_TERM in its record,
    // and its stop_pos names the position.
    function void cover_layer_stop(tb_job j);
      logic [15:0] status = j.record_status();
      int          stop = j.record_stop();
      int          rows = int'(j.record_raw[53:48]);
      string       graph = j.bg == 1 ? "bg1" : "bg2";
      if (!j.et_enable || !j.et_layer) return;
      if (status[3:0] != ST_DECODED || !status[4+FL_EARLY_TERM]) return;
      if (stop == 0) cover_hit({"et_layer_stop_first_", graph});
      else if (stop == rows - 1) cover_hit({"et_layer_stop_last_", graph});
      else cover_hit({"et_layer_stop_between_", graph});
      if (!sk_model_job_layer_deferred(j.handle)) return;
      tb_check(j.record_iters() == j.min_iter && stop == rows - 1,
               $sformatf("%s deferred stop after iteration %0d position %0d, expected %0d and %0d",
                         j.describe(), j.record_iters(), stop, j.min_iter, rows - 1));
      cover_hit("et_layer_stop_deferred");
    endfunction

    function void cover_sb4(tb_job j, int status);
      int mode = sk_model_job_sb_mode(j.handle);
      if (status[4+FL_HDR_REJECT]) begin
        int cause = j.old_header_verdict();
        if (cause == HDR_FORMAT) cover_hit("sb4_reject_format");
        if (cause == HDR_LEVELS) cover_hit("sb4_reject_levels");
      end
      if (!j.nibbles() || !j.sb_checked) return;
      if (mode == SB_FLUSHED) cover_hit("sb4_flush");
      if (mode != SB_WRITTEN) return;
      cover_hit("sb4_job");
      cover_hit(j.walk_beats() % 2 ? "sb4_odd_walk" : "sb4_even_walk");
      if (status[4+FL_READ_ERROR]) cover_hit("sb4_restart");
      if (status[4+FL_WRITE_ERROR]) cover_hit("sb4_write_error");
    endfunction

    // -------------------------------------------------------------------------
    // Weighted magnitude clamped at 31, read from the model's APP writes
    // -------------------------------------------------------------------------
    // In iteration 1 the old C2V is 0, so a write of a column that an earlier
    // row of the iteration wrote gives its C2V as the difference of the two
    // APP values, unless the new one saturated. A magnitude of 31 is a clamp
    // when no minimum gives exactly 31 with the edge_id's weight and offset.
    function bit clamp_seen(tb_job j);
      int          writes = sk_model_job_writes(j.handle);
      int          columns[int][$];
      int          first_edge[int];
      int          edge_count = 0;
      int          last_app[int][int];
      for (int n = 0; n < writes; n++)
        if (sk_model_job_write_iter(j.handle, n) == 1)
          columns[sk_model_job_write_row(j.handle, n)].push_back(sk_model_job_write_col(j.handle, n));
      foreach (columns[row]) begin
        columns[row].sort();
        first_edge[row] = edge_count;
        edge_count += columns[row].size();
      end
      for (int n = 0; n < writes; n++) begin
        int row = sk_model_job_write_row(j.handle, n);
        int col = sk_model_job_write_col(j.handle, n);
        int edge_id = first_edge[row];
        int entry, weight, offset;
        bit exact = 0;
        bit reused = last_app.exists(col);
        if (sk_model_job_write_iter(j.handle, n) != 1) continue;
        for (int k = 0; k < columns[row].size(); k++) if (columns[row][k] < col) edge_id++;
        if (edge_id >= j.first_entries.size()) continue;
        entry = j.first_entries[edge_id];
        weight = ((entry >> 4) & 15) ^ 8;
        offset = entry & 15;
        for (int m = 0; m <= MAG_MAX; m++) if (((weight * m + 4) >> 3) - offset == MAG_MAX) exact = 1;
        for (int lane = 0; lane < j.zc; lane++) begin
          int value = sk_model_job_write_lane(j.handle, n, lane);
          if (reused && !exact && value < APP_MAX && value > -APP_MAX &&
              (value - last_app[col][lane] == MAG_MAX || last_app[col][lane] - value == MAG_MAX))
            return 1;
          last_app[col][lane] = value;
        end
      end
      return 0;
    endfunction

    // Both hard-decision buffers held by decoded jobs m and n, and the next
    // decode starting just after m's TLAST, long after n finished.
    function void cover_hd_buffers();
      tb_job decoded[$];
      foreach (finished[i])
        if (finished[i].decode_cycle >= 0 && finished[i].tlast_cycle >= 0)
          decoded.push_back(finished[i]);
      for (int k = 2; k < decoded.size(); k++) begin
        tb_job m = decoded[k-2];
        tb_job n = decoded[k-1];
        tb_job w = decoded[k];
        if (w.decode_cycle >= m.tlast_cycle && w.decode_cycle <= m.tlast_cycle + 16 &&
            n.decode_cycle <= m.tlast_cycle && n.tlast_cycle > m.tlast_cycle &&
            w.decode_cycle > n.finish_cycle + 16)
          cover_hit("hd_buffers_full_decode_waits");
      end
    endfunction

    // a job that ends without a record (completion write error): the model
    // runs it to its cap, which needs a deadline that cannot bind
    function void finish_unrecorded(tb_job j);
      void'(sk_model_job_finish(j.handle, 0, 0));
      j.final_status = sk_model_tb_step(j.handle);
      j.model_final = 1;
      if (sk_model_job_decoded(j.handle)) awaiting_packet.push_back(j);
      match_packets();
    endfunction

    // the decode stops at a boundary that no longer fits after a time load
    function int iteration_limit(tb_job j, longint unsigned t_start);
      longint tsc = timer.cycle_of(t_start, sys.cycle);
      int bgi = j.bg == 1 ? 0 : 1;
      int rows = sk_model_job_rows(j.handle);
      int period = sk_model_period(bgi, rows);
      if (tsc < 0) return 0;
      for (int k = 1; k < j.max_iter; k++) begin
        longint boundary = tsc + sk_model_decode_time(bgi, rows, k) - 2;
        if (!timer.loaded_between(tsc, boundary)) continue;
        if (timer.time_at(boundary) + 2 + period > j.deadline) return k;
      end
      return 0;
    endfunction

    // -------------------------------------------------------------------------
    // Output packets, in order of the decoded jobs
    // -------------------------------------------------------------------------
    function void match_packets();
      while (awaiting_packet.size() > 0 && packets.size() > 0) begin
        tb_job j = awaiting_packet.pop_front();
        tb_out_packet p = packets.pop_front();
        int beats = sk_model_job_out_beats(j.handle);
        j.tlast_cycle = p.cycle;
        j.out_packet = p;
        tb_check(p.job_id == j.job_id,
                 $sformatf("output packet of job %0d, expected %s", p.job_id, j.describe()));
        tb_check(p.status == j.final_status,
                 $sformatf("%s output status %h, expected %h", j.describe(), p.status,
                           j.final_status));
        if (p.data.size() != beats) begin
          tb_error($sformatf("%s output packet of %0d beats, expected %0d", j.describe(),
                             p.data.size(), beats));
          continue;
        end
        for (int b = 0; b < beats; b++) begin
          longint unsigned expected = sk_model_job_out_beat(j.handle, b);
          if (p.data[b] !== expected) begin
            tb_error($sformatf("%s output beat %0d is %h, expected %h", j.describe(), b,
                               p.data[b], expected));
            break;
          end
        end
        check_count++;
        check_share(j, p);
      end
    endfunction

    function void release_done();
      if (!release_models) return;
      foreach (finished[i]) begin
        tb_job j = finished[i];
        bit    waiting = 0;
        if (j.handle < 0) continue;
        foreach (awaiting_packet[k]) if (awaiting_packet[k] == j) waiting = 1;
        if (waiting) continue;
        sk_model_job_close(j.handle);
        j.handle = -1;
      end
    endfunction

    function void take_packets(ref tb_out_packet q[$]);
      while (q.size() > 0) packets.push_back(q.pop_front());
      match_packets();
    endfunction

    function int outstanding();
      int n = 0;
      foreach (pending[i]) if (pending[i].expect_record) n++;
      return n;
    endfunction

    function void final_check();
      drain_write_events();
      if (dram.windows_opened > 0)
        tb_note($sformatf("stored jobs: %0d windows without writes, %0d writes to their buffers checked",
                          dram.windows_opened, dram.window_writes));
      if (sb4_checked > 0) begin
        tb_note($sformatf("4-bit buffers: %0d checked, %0d of them without the second reference",
                          sb4_checked, sb4_reference_skipped));
        tb_check(sb4_reference_skipped == 0, "4-bit buffer left out of the second reference");
      end
      check_unclaimed_traces();
      check_postings();
      cover_hd_buffers();
      cover_pair_buffers();
      check_pair_open();
      check_expectations();
      tb_note($sformatf("pairs: %0d formed, %0d paired records", pairs_formed, paired_records));
      tb_check(outstanding() == 0, $sformatf("%0d jobs without a completion record", outstanding()));
      foreach (pending[i])
        if (pending[i].expect_record) tb_note($sformatf("  no record: %s", pending[i].describe()));
      tb_check(awaiting_packet.size() == 0,
               $sformatf("%0d decoded jobs without an output packet", awaiting_packet.size()));
      tb_check(packets.size() == 0, $sformatf("%0d output packets without a decoded job",
                                              packets.size()));
    endfunction
  endclass

  // ===========================================================================
  // Host: APB driver, rings, offset tables and interrupt service
  // ===========================================================================
  class tb_host;
    virtual sk_tb_apb_if apb;
    virtual sk_tb_sys_if sys;
    tb_dram              dram;
    tb_scoreboard        sb;
    tb_rng               rng;
    bit                  apb_busy = 0;
    longint unsigned     dring_base = 40'h00_0001_0000;
    longint unsigned     cring_base = 40'h00_0002_0000;
    int                  dring_size = 8;
    int                  cring_size = 8;
    int                  tail = 0;
    int                  chead = 0;
    bit                  service_on = 0;
    int                  int_seen = 0;
    logic [31:0]         int_causes = 0;
    longint              access_cycle = -1;
    bit                  pair_disable = 0;
    logic [31:0]         ctrl_value = 0;
    bit                  check_ctrl = 1;
    bit                  check_ctrl_write = 0;
    bit                  counter_check = 1;

    // +trace_all=1 asks for the trace of every job, each in its own area
    bit                  trace_all = 0;
    int                  trace_next = 0;

    // completion ring registers as written, for the regions the block writes
    logic [31:0]         cring_regs[3] = '{0, 0, 0};

    // formats each bank may hold while valid, bit f for format f. A start
    // adds its format, because the bank keeps its old image while a decode
    // holds it, and a finished load leaves only its own.
    logic [1:0]          bank_formats[2] = '{2'b01, 2'b01};
    int                  ofs_ctrl_bank = 0;
    int                  ofs_ctrl_format = 0;
    int                  status_reads = 0;
    int                  last_bank = 0;
    int                  last_format = 0;
    int unsigned         last_crc = 0;
    bit                  last_expect_valid = 0;
    longint              last_start = -1;
    bit                  last_bank_ok = 0;

    function new(virtual sk_tb_apb_if apb, virtual sk_tb_sys_if sys, tb_dram dram,
                 tb_scoreboard sb, tb_rng rng);
      this.apb = apb;
      this.sys = sys;
      this.dram = dram;
      this.sb = sb;
      this.rng = rng;
      if ($test$plusargs("check_ctrl_write")) check_ctrl_write = 1;
      // diagnostic only: +counter_check=0 leaves out the end-of-test counter check
      void'($value$plusargs("counter_check=%d", counter_check));
      void'($value$plusargs("trace_all=%d", trace_all));
    endfunction

    function void idle_bus();
      apb.psel = 0;
      apb.penable = 0;
      apb.pwrite = 0;
      apb.paddr = 0;
      apb.pwdata = 0;
      apb.pstrb = 0;
      apb.pprot = 0;
      apb_busy = 0;
    endfunction

    task access(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                output logic [31:0] rdata, output bit slverr);
      int wait_cycles = 0;
      while (apb_busy) @(posedge apb.clk);
      apb_busy = 1;
      @(negedge apb.clk);
      apb.psel = 1;
      apb.penable = 0;
      apb.pwrite = write;
      apb.paddr = addr;
      apb.pwdata = wdata;
      apb.pstrb = write ? strb : 4'b0000;
      apb.pprot = 3'(rng.range(0, 7));
      @(negedge apb.clk);
      apb.penable = 1;
      do begin
        @(posedge apb.clk);
        wait_cycles++;
      end while (!(apb.pready && out_of_reset(sys)) && wait_cycles < 1000);
      rdata = apb.prdata;
      slverr = apb.pslverr;
      access_cycle = sys.cycle;
      if (write && addr == REG_CTRL && !slverr && strb[0] && out_of_reset(sys)) begin
        ctrl_value = wdata & ((1 << CTRL_ENABLE) | (1 << CTRL_PAIR_DISABLE));
        sb.ctrl_write(access_cycle, wdata & 32'hF);
      end
      if (write && !slverr && out_of_reset(sys) &&
          addr inside {REG_CRING_BASE_LO, REG_CRING_BASE_HI, REG_CRING_SIZE})
        cring_write(addr, wdata);
      if (write && addr == REG_OFS_CTRL && !slverr && out_of_reset(sys)) ofs_ctrl_write(wdata, strb);
      if (!write && addr == REG_STATUS && !slverr && out_of_reset(sys)) check_status_formats(rdata);
      @(negedge apb.clk);
      apb.psel = 0;
      apb.penable = 0;
      apb_busy = 0;
      if (wait_cycles >= 1000) tb_error($sformatf("APB access to %h never completed", addr));
    endtask

    // A CTRL write carries the pair_disable bit that the test asked for, so a
    // write of enable alone keeps it. access() writes CTRL as given.
    task write(logic [11:0] addr, logic [31:0] data);
      logic [31:0] rdata;
      bit err;
      if (addr == REG_CTRL) data[CTRL_PAIR_DISABLE] = pair_disable;
      access(1, addr, data, 4'hF, rdata, err);
      tb_check(!err, $sformatf("APB write %h = %h gave PSLVERR", addr, data));
    endtask

    task read(logic [11:0] addr, output logic [31:0] data);
      bit err;
      access(0, addr, 0, 0, data, err);
      tb_check(!err, $sformatf("APB read %h gave PSLVERR", addr));
    endtask

    // the ring as the registers now give it is a region the block writes
    function void cring_write(logic [11:0] addr, logic [31:0] wdata);
      longint unsigned base;
      case (addr)
        REG_CRING_BASE_LO: cring_regs[0] = wdata;
        REG_CRING_BASE_HI: cring_regs[1] = wdata;
        default: cring_regs[2] = wdata;
      endcase
      base = {cring_regs[1][7:0], cring_regs[0]};
      if (cring_regs[2][15:0] != 0)
        dram.allow_write(base, base + 32 * longint'(cring_regs[2][15:0]) - 1);
    endfunction

    // -------------------------------------------------------------------------
    // Set-up
    // -------------------------------------------------------------------------
    task init(int nodata_timeout = 0);
      logic [31:0] value;
      tail = 0;
      chead = 0;
      read(REG_ID, value);
      tb_check(value == ID_VALUE, $sformatf("ID register %h", value));
      if (check_ctrl) check_ctrl_register();
      write(REG_DRING_BASE_LO, dring_base[31:0]);
      write(REG_DRING_BASE_HI, 32'(dring_base[39:32]));
      write(REG_DRING_SIZE, dring_size);
      write(REG_CRING_BASE_LO, cring_base[31:0]);
      write(REG_CRING_BASE_HI, 32'(cring_base[39:32]));
      write(REG_CRING_SIZE, cring_size);
      write(REG_NODATA_TIMEOUT, nodata_timeout);
      write(REG_INT_ENABLE, 32'hF);
      write(REG_CTRL, 32'h1);
    endtask

    // -------------------------------------------------------------------------
    // CTRL and pair decoding
    // -------------------------------------------------------------------------
    // CTRL reads back its RW bits, 0 after reset. With check_ctrl_write set,
    // pair_disable is also toggled and restored, only while enable is 0, so
    // no decode start can see it.
    task check_ctrl_register();
      logic [31:0] value;
      logic [31:0] toggled;
      logic [31:0] rdata;
      bit          err;
      read(REG_CTRL, value);
      tb_check(value == ctrl_value, $sformatf("CTRL reads %h, expected %h", value, ctrl_value));
      if (!check_ctrl_write || ctrl_value[CTRL_ENABLE]) return;
      toggled = ctrl_value ^ (1 << CTRL_PAIR_DISABLE);
      access(1, REG_CTRL, toggled, 4'hF, rdata, err);
      tb_check(!err, "APB write of CTRL gave PSLVERR");
      read(REG_CTRL, value);
      tb_check(value == toggled, $sformatf("CTRL reads %h after a write of %h", value, toggled));
      access(1, REG_CTRL, toggled ^ (1 << CTRL_PAIR_DISABLE), 4'hF, rdata, err);
      read(REG_CTRL, value);
      tb_check(value == ctrl_value, $sformatf("CTRL reads %h after a write of %h", value,
                                              ctrl_value));
    endtask

    // sets or clears pair_disable, keeping enable as it is
    task set_pair_disable(bit value);
      pair_disable = value;
      write(REG_CTRL, ctrl_value & (1 << CTRL_ENABLE));
    endtask

    // CTRL returns to 0 in every reset, including a reset driven by a test.
    // The last reset cycle noted is b + 1, in which rst_n is already high.
    task watch_reset();
      forever begin
        @(posedge apb.clk);
        if (!out_of_reset(sys) && ctrl_value != 0) begin
          ctrl_value = 0;
          sb.ctrl_write(sys.cycle, 0);
        end
        if (!out_of_reset(sys)) begin
          sb.note_reset(sys.cycle);
          bank_formats = '{2'b01, 2'b01};
          ofs_ctrl_bank = 0;
          ofs_ctrl_format = 0;
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // Offset tables
    // -------------------------------------------------------------------------
    // OFS_CTRL as written: bank and format are kept by a start that is ignored
    function void ofs_ctrl_write(logic [31:0] wdata, logic [3:0] strb);
      if (strb[0]) ofs_ctrl_bank = wdata[OFS_CTRL_BANK];
      if (strb[1]) ofs_ctrl_format = wdata[OFS_CTRL_FORMAT];
      if (strb[0] && wdata[OFS_CTRL_START])
        bank_formats[ofs_ctrl_bank] = bank_formats[ofs_ctrl_bank] | 2'(1 << ofs_ctrl_format);
    endfunction

    // A format bit is 1 only with its valid bit, and then names a format
    // that the bank can hold.
    function void check_status_formats(logic [31:0] value);
      status_reads++;
      for (int b = 0; b < 2; b++) begin
        bit valid = value[STAT_BANK0_VALID + b];
        bit format = value[STAT_BANK0_FORMAT + b];
        if (!valid)
          tb_check(!format, $sformatf("STATUS %h: bank%0d_format 1 while the bank is invalid",
                                      value, b));
        else
          tb_check(bank_formats[b][format],
                   $sformatf("STATUS %h: bank%0d_format %0b, the bank can hold format(s) %b",
                             value, b, format, bank_formats[b]));
      end
    endfunction

    // Image into DRAM, load started over APB, model bank updated at the end.
    // The model takes the bytes the load reads, as DRAM holds them. The CRC
    // written is that of crc_format, which a test can set apart from the
    // load's format, or crc_value when that is given.
    task load_offsets(int bank, byte image[], longint unsigned addr, bit corrupt_crc = 0,
                      bit wait_done = 1, int format = OFS_FORMAT_0, int crc_format = -1,
                      longint crc_value = -1);
      int unsigned crc;
      int          staged;
      if (crc_format < 0) crc_format = format;
      staged = image.size();
      if (staged < ofs_image_bytes(format)) staged = ofs_image_bytes(format);
      if (staged < ofs_image_bytes(crc_format)) staged = ofs_image_bytes(crc_format);
      for (int i = 0; i < image.size(); i++) dram.write_byte(addr + i, image[i]);
      sk_model_ofs_clear();
      for (int i = 0; i < staged; i++) sk_model_ofs_byte(i, int'(dram.read_byte(addr + i)));
      crc = crc_value >= 0 ? int'(crc_value) : sk_model_ofs_crc(crc_format);
      if (corrupt_crc) crc = crc ^ 32'h1;
      last_bank = bank;
      last_format = format;
      last_crc = crc;
      last_expect_valid = crc == sk_model_ofs_crc(format);
      if (crc_value < 0)
        tb_check(last_expect_valid == (!corrupt_crc && crc_format == format),
                 $sformatf("model CRC of format %0d %s a format %0d load%s", crc_format,
                           last_expect_valid ? "passes" : "fails", format,
                           corrupt_crc ? " when corrupted" : ""));
      write(REG_OFS_ADDR_LO, addr[31:0]);
      write(REG_OFS_ADDR_HI, 32'(addr[39:32]));
      write(REG_OFS_CRC, crc);
      write(REG_OFS_CTRL, (format << OFS_CTRL_FORMAT) | (bank << OFS_CTRL_BANK) | 1);
      last_start = access_cycle;
      sb.ofs_load_cycle.push_back(sys.cycle);
      sb.ofs_load_bank.push_back(bank);
      if (wait_done) begin
        wait_offsets();
        commit_offsets();
      end
    endtask

    // The last load ended: the model bank takes the staged image, and STATUS
    // must show the bank and its format as the model has them.
    task commit_offsets();
      bit valid = sk_model_ofs_commit(last_bank, last_crc, last_format);
      tb_check(valid == last_expect_valid,
               $sformatf("model bank %0d valid %0b after a format %0d load, expected %0b",
                         last_bank, valid, last_format, last_expect_valid));
      tb_check(sk_model_ofs_format(last_bank) == (valid && last_format == OFS_FORMAT_1),
               $sformatf("model bank %0d format %0d after a format %0d load, valid %0b",
                         last_bank, sk_model_ofs_format(last_bank), last_format, valid));
      bank_formats[last_bank] = 2'(1 << last_format);
      check_bank(last_bank, valid, last_format);
      if (last_bank_ok && last_format == OFS_FORMAT_1)
        cover_hit(valid ? "wgt_fmt1_load_pass" : "wgt_fmt1_crc_fail");
    endtask

    task wait_offsets();
      logic [31:0] value;
      int polls = 0;
      do begin
        repeat (50) @(posedge apb.clk);
        read(REG_STATUS, value);
        polls++;
      end while (value[STAT_OFS_BUSY] && polls < 400);
      tb_check(!value[STAT_OFS_BUSY], "offset load never finished");
    endtask

    // STATUS valid and format bits of a bank, 1 if both are as expected
    task check_bank(int bank, bit valid, int format = OFS_FORMAT_0);
      logic [31:0] value;
      bit          format_bit = valid && format == OFS_FORMAT_1;
      bit          ok;
      read(REG_STATUS, value);
      ok = value[STAT_BANK0_VALID + bank] == valid && value[STAT_BANK0_FORMAT + bank] == format_bit;
      last_bank_ok = ok;
      tb_check(ok, $sformatf("STATUS %h: bank%0d_valid %0b bank%0d_format %0b, expected %0b and %0b",
                             value, bank, value[STAT_BANK0_VALID + bank], bank,
                             value[STAT_BANK0_FORMAT + bank], valid, format_bit));
    endtask

    // -------------------------------------------------------------------------
    // Descriptors
    // -------------------------------------------------------------------------
    task submit(tb_job j, bit ring_doorbell = 1);
      logic [31:0] head;
      int polls = 0;
      do begin
        read(REG_DRING_HEAD, head);
        if ((tail + 1) % dring_size == head) repeat (100) @(posedge apb.clk);
        polls++;
      end while ((tail + 1) % dring_size == head && polls < 2000);
      if (trace_all && !j.trace) begin
        j.trace = 1;
        j.trace_addr = trace_area(trace_next++ % TRACE_AREAS);
      end
      j.ring_index = tail;
      j.submit_cycle = sys.cycle;
      j.log_start = dram.log.size();
      dram.write_bytes(dring_base + 64 * tail, j.pack(), 64);
      if (j.sb_addr % 512 == 0) dram.add_buffer(j.sb_addr, j.sb_span());
      if (j.trace && j.trace_addr % TRACE_BYTES == 0)
        dram.allow_write(j.trace_addr, j.trace_addr + TRACE_BYTES - 1);
      if (j.handle < 0) j.prepare();
      if (j.reads_header()) dram.expect_header_read(j.sb_addr, j.stored, j);
      sb.add(j);
      tail = (tail + 1) % dring_size;
      if (ring_doorbell) write(REG_DRING_TAIL, tail);
    endtask

    task doorbell();
      write(REG_DRING_TAIL, tail);
    endtask

    // -------------------------------------------------------------------------
    // Counters
    // -------------------------------------------------------------------------
    // The nine counters against the records written, the decode starts and
    // the stray packets since the last reset and count_clear. A block that
    // is not idle is still counting, so the check is left out and said so.
    task check_counters();
      logic [31:0] status;
      logic [31:0] value;
      int unsigned expected[TB_COUNTERS];
      int unsigned stray_high;
      bit          busy_known;
      if (!counter_check) begin
        tb_note("counters not checked: +counter_check=0");
        return;
      end
      if (!out_of_reset(sys)) begin
        tb_note("counters not checked: the block is in reset");
        return;
      end
      read(REG_STATUS, status);
      if (!status[STAT_IDLE]) begin
        tb_note($sformatf("counters not checked: STATUS %h, the block is not idle", status));
        return;
      end
      sb.counter_expectations(expected, stray_high, busy_known);
      for (int i = 0; i < TB_COUNTERS; i++) begin
        read(COUNTER_REGS[i], value);
        if (i == C_BUSY && !busy_known) begin
          tb_note($sformatf("BUSY_CYCLES %0d not checked: a decode start of the test is known neither from a record nor from APP writes",
                            value));
        end else if (i == C_STRAY) begin
          tb_check(value >= expected[i] && value <= stray_high,
                   $sformatf("STRAY_COUNT %0d, expected %0d to %0d", value, expected[i],
                             stray_high));
        end else begin
          tb_check(value == expected[i], $sformatf("%s %0d, expected %0d", COUNTER_NAMES[i],
                                                   value, expected[i]));
        end
      end
      tb_note($sformatf("counters: stray %0d, jobs %0d, decoded %0d, iterations %0d, early %0d, CRC fail %0d, skipped %0d, capped %0d, busy %0d cycles",
                        expected[C_STRAY], expected[C_JOB], expected[C_DECODE], expected[C_ITER],
                        expected[C_ET], expected[C_CRC_FAIL], expected[C_SKIP], expected[C_CAPPED],
                        expected[C_BUSY]));
      cover_hit("counters_checked");
      if (sb.clear_cycle > sb.reset_cycle) cover_hit("counters_cleared");
    endtask

    // -------------------------------------------------------------------------
    // Interrupt service and completion ring
    // -------------------------------------------------------------------------
    task drain_completions();
      logic [31:0] ctail;
      read(REG_CRING_TAIL, ctail);
      while (chead != ctail) begin
        sb.record(dram.read_beat(cring_base + 32 * chead), chead);
        chead = (chead + 1) % cring_size;
        write(REG_CRING_HEAD, chead);
      end
    endtask

    task service();
      logic [31:0] causes;
      service_on = 1;
      fork
        watch_reset();
      join_none
      forever begin
        int waited = 0;
        while (!sys.irq && waited < 3000) begin
          @(posedge apb.clk);
          waited++;
        end
        if (!out_of_reset(sys) || !service_on) begin
          @(posedge apb.clk);
          continue;
        end
        if (sys.irq) int_seen++;
        read(REG_INT_STATUS, causes);
        int_causes |= causes;
        if (causes != 0) write(REG_INT_STATUS, causes);
        drain_completions();
      end
    endtask
  endclass

  // ===========================================================================
  // Combinational path probe
  // ===========================================================================
  // Interface Specification, section 2: every input is sampled, and every
  // output changes, on the rising edge of clk. One time unit after the
  // falling edge, when the models have driven the cycle's inputs, the probe
  // takes every output and applies three sets of other input values, one
  // unit each, comparing the outputs after each. The inputs are restored one
  // unit before the rising edge. apb_prdata and apb_pslverr may follow the
  // APB inputs (APB4), and rst_n is left alone.
  typedef struct {
    logic         psel;
    logic         penable;
    logic         pwrite;
    logic [11:0]  paddr;
    logic [31:0]  pwdata;
    logic [3:0]   pstrb;
    logic [2:0]   pprot;
    logic         awready;
    logic         wready;
    logic         bvalid;
    logic [3:0]   bid;
    logic [1:0]   bresp;
    logic         arready;
    logic         rvalid;
    logic [3:0]   rid;
    logic [255:0] rdata;
    logic [1:0]   rresp;
    logic         rlast;
    logic         tvalid;
    logic [255:0] tdata;
    logic [15:0]  tid;
    logic         tlast;
    logic         hd_tready;
    logic [63:0]  time_value;
    logic         time_load;
  } probe_inputs_t;

  localparam int PROBE_OUTPUTS = 31;
  localparam int PROBE_PRDATA = 1;
  localparam int PROBE_PSLVERR = 2;
  localparam string PROBE_OUTPUT_NAMES[PROBE_OUTPUTS] = '{
      "apb_pready", "apb_prdata", "apb_pslverr", "m_axi_awvalid", "m_axi_awid", "m_axi_awaddr",
      "m_axi_awlen", "m_axi_awsize", "m_axi_awburst", "m_axi_awcache", "m_axi_awprot",
      "m_axi_wvalid", "m_axi_wdata", "m_axi_wstrb", "m_axi_wlast", "m_axi_bready", "m_axi_arvalid",
      "m_axi_arid", "m_axi_araddr", "m_axi_arlen", "m_axi_arsize", "m_axi_arburst",
      "m_axi_arcache", "m_axi_arprot", "m_axi_rready", "s_llr_tready", "m_hd_tvalid",
      "m_hd_tdata", "m_hd_tlast", "m_hd_tuser", "irq"
  };

  // single-input changes, one kind a cycle in turn
  localparam int PROBE_KINDS = 12;

  typedef logic [255:0] probe_outputs_t[PROBE_OUTPUTS];

  class tb_comb_probe;
    virtual sk_tb_sys_if sys;
    virtual sk_tb_apb_if apb;
    virtual sk_tb_axi_if axi;
    virtual sk_tb_llr_if llr;
    virtual sk_tb_hd_if  hd;
    tb_dram              dram;
    tb_scoreboard        sb;
    bit                  on = 0;
    bit                  started = 0;
    longint              cycles = 0;
    longint              changes = 0;

    // first cycle and count of each output change, by change and output
    longint              first_seen[string];
    int                  seen_count[string];

    // stimulus seen: rid 2 offered while a descriptor read is out, a packet
    // with the TID of no queued job offered, held and taken, output held,
    // completion writer responses
    int                  rid2_desc_out = 0;
    int                  rid0_offered = 0;
    int                  stray_held = 0;
    int                  stray_taken = 0;
    int                  hd_held = 0;
    int                  cpl_responses = 0;

    function new(virtual sk_tb_sys_if sys, virtual sk_tb_apb_if apb, virtual sk_tb_axi_if axi,
                 virtual sk_tb_llr_if llr, virtual sk_tb_hd_if hd, tb_dram dram,
                 tb_scoreboard sb);
      this.sys  = sys;
      this.apb  = apb;
      this.axi  = axi;
      this.llr  = llr;
      this.hd   = hd;
      this.dram = dram;
      this.sb   = sb;
    endfunction

    function probe_inputs_t take_inputs();
      probe_inputs_t v;
      v.psel       = apb.psel;
      v.penable    = apb.penable;
      v.pwrite     = apb.pwrite;
      v.paddr      = apb.paddr;
      v.pwdata     = apb.pwdata;
      v.pstrb      = apb.pstrb;
      v.pprot      = apb.pprot;
      v.awready    = axi.awready;
      v.wready     = axi.wready;
      v.bvalid     = axi.bvalid;
      v.bid        = axi.bid;
      v.bresp      = axi.bresp;
      v.arready    = axi.arready;
      v.rvalid     = axi.rvalid;
      v.rid        = axi.rid;
      v.rdata      = axi.rdata;
      v.rresp      = axi.rresp;
      v.rlast      = axi.rlast;
      v.tvalid     = llr.tvalid;
      v.tdata      = llr.tdata;
      v.tid        = llr.tid;
      v.tlast      = llr.tlast;
      v.hd_tready  = hd.tready;
      v.time_value = sys.time_value;
      v.time_load  = sys.time_load;
      return v;
    endfunction

    function void drive_inputs(probe_inputs_t v);
      apb.psel        = v.psel;
      apb.penable     = v.penable;
      apb.pwrite      = v.pwrite;
      apb.paddr       = v.paddr;
      apb.pwdata      = v.pwdata;
      apb.pstrb       = v.pstrb;
      apb.pprot       = v.pprot;
      axi.awready     = v.awready;
      axi.wready      = v.wready;
      axi.bvalid      = v.bvalid;
      axi.bid         = v.bid;
      axi.bresp       = v.bresp;
      axi.arready     = v.arready;
      axi.rvalid      = v.rvalid;
      axi.rid         = v.rid;
      axi.rdata       = v.rdata;
      axi.rresp       = v.rresp;
      axi.rlast       = v.rlast;
      llr.tvalid      = v.tvalid;
      llr.tdata       = v.tdata;
      llr.tid         = v.tid;
      llr.tlast       = v.tlast;
      hd.tready       = v.hd_tready;
      sys.time_value  = v.time_value;
      sys.time_load   = v.time_load;
    endfunction

    function void take_outputs(output probe_outputs_t v);
      v[0]  = 256'(apb.pready);
      v[1]  = 256'(apb.prdata);
      v[2]  = 256'(apb.pslverr);
      v[3]  = 256'(axi.awvalid);
      v[4]  = 256'(axi.awid);
      v[5]  = 256'(axi.awaddr);
      v[6]  = 256'(axi.awlen);
      v[7]  = 256'(axi.awsize);
      v[8]  = 256'(axi.awburst);
      v[9]  = 256'(axi.awcache);
      v[10] = 256'(axi.awprot);
      v[11] = 256'(axi.wvalid);
      v[12] = axi.wdata;
      v[13] = 256'(axi.wstrb);
      v[14] = 256'(axi.wlast);
      v[15] = 256'(axi.bready);
      v[16] = 256'(axi.arvalid);
      v[17] = 256'(axi.arid);
      v[18] = 256'(axi.araddr);
      v[19] = 256'(axi.arlen);
      v[20] = 256'(axi.arsize);
      v[21] = 256'(axi.arburst);
      v[22] = 256'(axi.arcache);
      v[23] = 256'(axi.arprot);
      v[24] = 256'(axi.rready);
      v[25] = 256'(llr.tready);
      v[26] = 256'(hd.tvalid);
      v[27] = 256'(hd.tdata);
      v[28] = 256'(hd.tlast);
      v[29] = 256'(hd.tuser);
      v[30] = 256'(sys.irq);
    endfunction

    // the handshake inputs that a change touched, as from -> to
    function string change_text(probe_inputs_t from, probe_inputs_t to);
      string text = "";
      if (to.rvalid !== from.rvalid || to.rid !== from.rid)
        text = {text, $sformatf(" rvalid/rid %b/%0d -> %b/%0d", from.rvalid, from.rid, to.rvalid,
                                to.rid)};
      if (to.rlast !== from.rlast) text = {text, $sformatf(" rlast %b -> %b", from.rlast, to.rlast)};
      if (to.bvalid !== from.bvalid || to.bid !== from.bid)
        text = {text, $sformatf(" bvalid/bid %b/%0d -> %b/%0d", from.bvalid, from.bid, to.bvalid,
                                to.bid)};
      if (to.awready !== from.awready || to.wready !== from.wready || to.arready !== from.arready)
        text = {text, $sformatf(" awready/wready/arready %b%b%b -> %b%b%b", from.awready,
                                from.wready, from.arready, to.awready, to.wready, to.arready)};
      if (to.tvalid !== from.tvalid || to.tid !== from.tid || to.tlast !== from.tlast)
        text = {text, $sformatf(" s_llr tvalid/tid/tlast %b/%0d/%b -> %b/%0d/%b", from.tvalid,
                                from.tid, from.tlast, to.tvalid, to.tid, to.tlast)};
      if (to.hd_tready !== from.hd_tready)
        text = {text, $sformatf(" m_hd_tready %b -> %b", from.hd_tready, to.hd_tready)};
      if (to.time_load !== from.time_load)
        text = {text, $sformatf(" time_load %b -> %b", from.time_load, to.time_load)};
      if (to.psel !== from.psel || to.penable !== from.penable || to.paddr !== from.paddr)
        text = {text, $sformatf(" psel/penable/paddr %b/%b/%h -> %b/%b/%h", from.psel,
                                from.penable, from.paddr, to.psel, to.penable, to.paddr)};
      return text;
    endfunction

    // every non-APB input changed at once
    function probe_inputs_t all_stream_axi(probe_inputs_t v);
      probe_inputs_t c = v;
      c.awready    = ~v.awready;
      c.wready     = ~v.wready;
      c.bvalid     = ~v.bvalid;
      c.bid        = v.bid ^ 4'd1;
      c.bresp      = ~v.bresp;
      c.arready    = ~v.arready;
      c.rvalid     = ~v.rvalid;
      c.rid        = v.rid ^ 4'd2;
      c.rdata      = ~v.rdata;
      c.rresp      = ~v.rresp;
      c.rlast      = ~v.rlast;
      c.tvalid     = ~v.tvalid;
      c.tdata      = ~v.tdata;
      c.tid        = ~v.tid;
      c.tlast      = ~v.tlast;
      c.hd_tready  = ~v.hd_tready;
      c.time_value = ~v.time_value;
      c.time_load  = ~v.time_load;
      return c;
    endfunction

    function probe_inputs_t all_apb(probe_inputs_t v);
      probe_inputs_t c = v;
      c.psel    = ~v.psel;
      c.penable = ~v.penable;
      c.pwrite  = ~v.pwrite;
      c.paddr   = ~v.paddr;
      c.pwdata  = ~v.pwdata;
      c.pstrb   = ~v.pstrb;
      c.pprot   = ~v.pprot;
      return c;
    endfunction

    // One input, or one pair, changed alone, so that a change names it. The
    // TID of a queued job is offered with TVALID high.
    function probe_inputs_t one_input(probe_inputs_t v, int kind, output string name);
      probe_inputs_t c = v;
      case (kind)
        0: begin
          c.rid = v.rid ^ 4'd2;
          name = "m_axi_rid";
        end
        1: begin
          c.rvalid = ~v.rvalid;
          name = "m_axi_rvalid";
        end
        2: begin
          c.rlast = ~v.rlast;
          c.rresp = ~v.rresp;
          c.rdata = ~v.rdata;
          name = "m_axi_rlast, m_axi_rresp and m_axi_rdata";
        end
        3: begin
          c.bid = v.bid ^ 4'd1;
          name = "m_axi_bid";
        end
        4: begin
          c.bvalid = ~v.bvalid;
          c.bresp  = ~v.bresp;
          name = "m_axi_bvalid and m_axi_bresp";
        end
        5: begin
          c.tvalid = ~v.tvalid;
          name = "s_llr_tvalid";
        end
        6: begin
          c.tvalid = 1'b1;
          c.tid = sb.pending.size() > 0 ?
              16'(sb.pending[(cycles / PROBE_KINDS) % sb.pending.size()].tid) : ~v.tid;
          name = "s_llr_tid to a queued job's with s_llr_tvalid 1";
        end
        7: begin
          c.tid = ~v.tid;
          c.tlast = ~v.tlast;
          c.tdata = ~v.tdata;
          name = "s_llr_tid, s_llr_tlast and s_llr_tdata";
        end
        8: begin
          c.hd_tready = ~v.hd_tready;
          name = "m_hd_tready";
        end
        9: begin
          c.awready = ~v.awready;
          c.wready  = ~v.wready;
          c.arready = ~v.arready;
          name = "m_axi_awready, m_axi_wready and m_axi_arready";
        end
        10: begin
          c.rid = v.rid ^ 4'd1;
          name = "m_axi_rid";
        end
        default: begin
          c.time_value = ~v.time_value;
          c.time_load  = ~v.time_load;
          name = "time_value and time_load";
        end
      endcase
      return c;
    endfunction

    function void compare(probe_outputs_t held_outputs, probe_inputs_t from, probe_inputs_t to,
                          string what, bit apb_changed);
      probe_outputs_t new_outputs;
      string          changed_text;
      take_outputs(new_outputs);
      for (int i = 0; i < PROBE_OUTPUTS; i++) begin
        string key;
        if (apb_changed && i inside {PROBE_PRDATA, PROBE_PSLVERR}) continue;
        if (new_outputs[i] === held_outputs[i]) continue;
        changes++;
        key = {PROBE_OUTPUT_NAMES[i], " follows ", what};
        if (first_seen.exists(key)) begin
          seen_count[key]++;
          continue;
        end
        first_seen[key] = sys.cycle;
        seen_count[key] = 1;
        changed_text = change_text(from, to);
        tb_error($sformatf("cycle %0d: %s changed from %0h to %0h within the cycle, with the clock held, when %s changed (%s), expected no change",
                           sys.cycle, PROBE_OUTPUT_NAMES[i], held_outputs[i], new_outputs[i], what,
                           changed_text.substr(1, changed_text.len() - 1)));
      end
    endfunction

    function void note_stimulus(probe_inputs_t v);
      bit desc_out = 0;
      bit queued = 0;
      foreach (dram.rd_q[i]) if (dram.rd_q[i].id == AXI_ID_DESC) desc_out = 1;
      if (v.rvalid === 1'b1 && v.rid == AXI_ID_SOFT && desc_out) rid2_desc_out++;
      if (v.rvalid === 1'b1 && v.rid == AXI_ID_DESC) rid0_offered++;
      foreach (sb.pending[i]) if (sb.pending[i].tid[15:0] == v.tid) queued = 1;
      if (v.tvalid === 1'b1 && !queued && llr.tready === 1'b0) stray_held++;
      if (v.tvalid === 1'b1 && !queued && llr.tready === 1'b1) stray_taken++;
      if (hd.tvalid === 1'b1 && v.hd_tready === 1'b0) hd_held++;
      if (v.bvalid === 1'b1 && v.bid == AXI_ID_CPL) cpl_responses++;
    endfunction

    task probe_cycle();
      probe_outputs_t held_outputs;
      probe_inputs_t  base;
      probe_inputs_t  changed;
      string          name;
      base = take_inputs();
      take_outputs(held_outputs);
      if (out_of_reset(sys)) note_stimulus(base);

      changed = all_stream_axi(base);
      drive_inputs(changed);
      #1;
      compare(held_outputs, base, changed, "the AXI, stream, time and m_hd_tready inputs", 0);

      changed = all_apb(base);
      drive_inputs(changed);
      #1;
      compare(held_outputs, base, changed, "the APB inputs", 1);

      changed = one_input(base, int'(cycles % PROBE_KINDS), name);
      drive_inputs(changed);
      #1;
      compare(held_outputs, base, changed, name, 0);

      drive_inputs(base);
      cycles++;
    endtask

    // Probes from the first cycle after the first reset, while on is set
    task run();
      forever begin
        @(negedge sys.clk);
        if (!started && out_of_reset(sys)) started = 1;
        if (!on || !started) continue;
        #1;
        probe_cycle();
      end
    endtask

    function void report();
      tb_note($sformatf("COMB_PROBE %0d cycles probed, %0d output changes; stimulus: rid 2 with a descriptor read out %0d, rid 0 %0d, TID of no queued job held %0d and taken %0d, m_hd_tvalid held %0d, completion responses %0d",
                        cycles, changes, rid2_desc_out, rid0_offered, stray_held, stray_taken,
                        hd_held, cpl_responses));
      foreach (seen_count[key])
        tb_note($sformatf("COMB_PROBE %s: %0d cycles from cycle %0d", key, seen_count[key],
                          first_seen[key]));
    endfunction
  endclass

endpackage
