// =============================================================================
// sk_harq_dma_chk.sv : soft-buffer DMA AXI and ordering checks
// =============================================================================
module sk_harq_dma_chk
  import sk_pkg::*;
  import sk_input_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           arvalid,
    input logic                           arready,
    input logic        [  AXI_ADDR_W-1:0] araddr,
    input logic        [   AXI_LEN_W-1:0] arlen,
    input logic                           awvalid,
    input logic                           awready,
    input logic        [  AXI_ADDR_W-1:0] awaddr,
    input logic        [   AXI_LEN_W-1:0] awlen,
    input logic                           wvalid,
    input logic                           wready,
    input logic        [  AXI_DATA_W-1:0] wdata,
    input logic                           wlast,
    input logic                           rvalid,
    input logic                           rready,
    input logic                           rlast,
    input logic        [             1:0] rresp,
    input logic        [  AXI_DATA_W-1:0] rdata,
    input logic                           bvalid,
    input logic                           bready,
    input logic        [             1:0] bresp,
    input logic                           in_valid,
    input job_t                           in_job,
    input logic                           out_valid,
    input logic                           out_ready,
    input job_t                           out_job,
    input logic                           in_ready,
    input logic                           release_valid,
    input logic                           claim_valid,
    input logic                           claim_ready,
    input claim_need_e                    claim_need,
    input sides_t                         claim_sides,
    input bank_index_t                    claim_index,
    input logic                           col_valid,
    input logic                           load_done,
    input logic        [  AXI_ADDR_W-1:0] buffer_base,
    input logic                           aw_push,
    input logic        [  AXI_ADDR_W-1:0] aw_push_addr,
    input logic        [   AXI_LEN_W-1:0] aw_push_len,
    input logic        [             2:0] aw_count,
    input logic        [             3:0] w_count,
    input logic                           writer_idle,
    input logic                           writer_phase,
    input logic                           header_wait,
    input logic                           walking,
    input logic                           reader_quiet,
    input logic                           read_phase,
    input logic                           reader_idle,
    input logic                           reader_active,
    input logic                           old_zero,
    input logic                           read_error,
    input logic                           walk_behind_reads,
    input logic        [       POS_W-6:0] walk_beat,
    input logic        [            15:0] walk_stored,
    input logic        [            15:0] walk_sb_beat,
    input logic        [            15:0] stored_beats,
    input logic        [            15:0] arrived,
    input logic                           walk_fire,
    input logic                           walk_restart,
    input logic        [LLR_PER_BEAT-1:0] walk_hit,
    input logic        [  AXI_DATA_W-1:0] old_beat,
    input logic                           combined_valid,
    input app_t        [LLR_PER_BEAT-1:0] combined,
    input logic                           w_push,
    input logic        [  AXI_DATA_W-1:0] w_push_data,
    input logic                           header_push,
    input logic                           final_push,
    input logic                           data_off,
    input logic                           hdr_reject
);

  localparam int READS_MAX = 8;
  localparam int OPEN_W = 8;
  localparam int LANE_N = LLR_PER_BEAT;
  localparam int HALF_W = AXI_DATA_W / 2;

  default clocking cb @(posedge clk);
  endclocking

  // Checks follow the reset as the unit's registers saw it at each edge,
  // because the registered reset changes on the edge itself.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Job in hand and its stored geometry
  // ---------------------------------------------------------------------------
  // only the buffer geometry and format of the job are checked here
  /* verilator lint_off UNUSEDSIGNAL */
  job_t              job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              nibble;
  sb_levels_t        thresholds;
  logic       [15:0] expected_stored;
  logic       [15:0] fill_lo;
  logic       [15:0] fill_hi;

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      job <= in_job;
    end
  end

  assign nibble = (job.desc.sb_format == SB_FORMAT_NIBBLE);
  assign thresholds = sb_thresholds(job.desc.sb_levels);
  assign expected_stored = nibble ? 16'((17'(job.desc.ncb) + 17'd63) >> 6)
                                  : 16'((17'(job.desc.ncb) + 17'd31) >> 5);
  assign fill_lo = 16'(job.kprime) - 16'({job.desc.zc, 1'b0});
  assign fill_hi = fill_lo + job.desc.filler;

  // ---------------------------------------------------------------------------
  // Handshake stability
  // ---------------------------------------------------------------------------
  a_ar_stable :
  assert property (arvalid && !arready |=> arvalid && $stable(araddr) && $stable(arlen));

  a_aw_stable :
  assert property (awvalid && !awready |=> awvalid && $stable(awaddr) && $stable(awlen));

  a_w_stable :
  assert property (wvalid && !wready |=> wvalid && $stable(wdata) && $stable(wlast));

  a_out_stable :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_job));

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !arvalid && !awvalid && !wvalid && !in_ready
                   && !out_valid && !col_valid && !claim_valid && !load_done);

  // ---------------------------------------------------------------------------
  // Outstanding reads
  // ---------------------------------------------------------------------------
  logic [OPEN_W-1:0] reads_open;
  logic              ar_fire;
  logic              r_done;

  assign ar_fire = arvalid && arready;
  assign r_done  = rvalid && rready && rlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open <= '0;
    end else begin
      reads_open <= reads_open + OPEN_W'(ar_fire) - OPEN_W'(r_done);
    end
  end

  a_reads_max :
  assert property (reads_open <= OPEN_W'(READS_MAX));

  a_read_burst_max :
  assert property (arvalid |-> arlen < AXI_LEN_W'(BURST_MAX));

  a_read_aligned :
  assert property (arvalid |-> 14'(araddr[8:0]) + 14'({arlen, 5'd0}) < 14'h200);

  // ---------------------------------------------------------------------------
  // Writes: beat count per burst, and reads never overtake them
  // ---------------------------------------------------------------------------
  localparam int LEN_SLOTS = 16;

  logic [AXI_LEN_W-1:0] len_queue   [LEN_SLOTS];
  logic [          3:0] len_head;
  logic [          3:0] len_tail;
  logic [AXI_LEN_W-1:0] w_beat;
  logic [   OPEN_W-1:0] writes_open;
  logic                 aw_fire;
  logic                 w_fire;
  logic                 b_fire;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_head    <= '0;
      len_tail    <= '0;
      w_beat      <= '0;
      writes_open <= '0;
    end else begin
      if (aw_fire) begin
        len_queue[len_tail] <= awlen;
        len_tail            <= len_tail + 4'd1;
      end
      if (w_fire) begin
        w_beat <= wlast ? '0 : w_beat + AXI_LEN_W'(1);
        if (wlast) begin
          len_head <= len_head + 4'd1;
        end
      end
      writes_open <= writes_open + OPEN_W'(aw_fire) - OPEN_W'(b_fire);
    end
  end

  a_w_after_aw :
  assert property (wvalid |-> len_head != len_tail);

  a_wlast_matches_awlen :
  assert property (w_fire |-> wlast == (w_beat == len_queue[len_head]));

  a_write_burst_max :
  assert property (awvalid |-> awlen < AXI_LEN_W'(BURST_MAX));

  a_write_aligned :
  assert property (awvalid |-> 14'(awaddr[8:0]) + 14'({awlen, 5'd0}) < 14'h200);

  // A job ends only after its last write response, and within a job the walk
  // writes a beat only after reading it, so every read lies above every open write.
  logic [AXI_ADDR_W-1:0] write_high;
  logic [AXI_ADDR_W-1:0] aw_end;

  assign aw_end = awaddr + AXI_ADDR_W'({awlen, 5'd0});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_high <= '0;
    end else if (aw_fire && (writes_open == '0 || aw_end > write_high)) begin
      write_high <= aw_end;
    end
  end

  a_read_after_writes :
  assert property (ar_fire |-> writes_open == '0 || araddr > write_high);

  // no read past the last beat of the job's buffer in its own format
  a_read_in_buffer :
  assert property (arvalid |-> araddr + AXI_ADDR_W'({arlen, 5'd0})
                               < buffer_base + AXI_ADDR_W'({expected_stored + 16'd1, 5'd0}));

  a_release_once :
  assert property (release_valid |=> !release_valid);

  // ---------------------------------------------------------------------------
  // Soft-buffer order
  // ---------------------------------------------------------------------------
  // Every write from its AW to its B, with its address range and its place in
  // the job: data, pending header or final header.
  typedef enum logic [1:0] {
    WR_DATA,
    WR_PENDING,
    WR_FINAL
  } write_kind_e;

  logic        [AXI_ADDR_W-1:0] open_low        [LEN_SLOTS];
  logic        [AXI_ADDR_W-1:0] open_high       [LEN_SLOTS];
  write_kind_e                  open_kind       [LEN_SLOTS];
  logic        [           3:0] open_b_head;
  logic        [           3:0] open_w_head;
  logic        [AXI_ADDR_W-1:0] job_buffer;
  logic                         job_open;
  logic        [           1:0] headers;
  logic                         pending_seen;
  logic                         pending_okay;
  logic                         aw_header;
  write_kind_e                  aw_kind;
  logic        [AXI_ADDR_W-1:0] ar_end;
  logic                         read_hits_write;

  assign aw_header = (awaddr == job_buffer) && (awlen == '0);
  assign aw_kind   = !aw_header ? WR_DATA : (headers == 2'd0) ? WR_PENDING : WR_FINAL;
  assign ar_end    = araddr + AXI_ADDR_W'({arlen, 5'd0});

  always_comb begin
    read_hits_write = 1'b0;
    for (int slot = 0; slot < LEN_SLOTS; slot++) begin
      if (OPEN_W'(4'(4'(slot) - open_b_head)) < writes_open && araddr <= open_high[slot]
          && ar_end >= open_low[slot]) begin
        read_hits_write = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_b_head  <= '0;
      open_w_head  <= '0;
      job_open     <= 1'b0;
      headers      <= '0;
      pending_seen <= 1'b0;
      pending_okay <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        job_open     <= 1'b1;
        job_buffer   <= in_job.desc.sb_addr;
        headers      <= '0;
        pending_seen <= 1'b0;
        pending_okay <= 1'b0;
      end else if (out_valid && out_ready) begin
        job_open <= 1'b0;
      end
      if (aw_fire) begin
        open_low[len_tail]  <= awaddr;
        open_high[len_tail] <= aw_end;
        open_kind[len_tail] <= aw_kind;
        if (aw_header) begin
          headers <= headers + 2'd1;
        end
      end
      if (w_fire && wlast) begin
        open_w_head <= open_w_head + 4'd1;
      end
      if (b_fire) begin
        open_b_head <= open_b_head + 4'd1;
        if (open_kind[open_b_head] == WR_PENDING) begin
          pending_seen <= 1'b1;
          pending_okay <= (bresp == AXI_RESP_OKAY);
        end
      end
    end
  end

  a_read_no_open_write :
  assert property (arvalid |-> !read_hits_write);

  a_header_read_after_writeback :
  assert property (arvalid && araddr == job_buffer |-> writes_open == '0);

  a_write_in_job :
  assert property (awvalid |-> job_open);

  a_pending_header_first :
  assert property (aw_fire && aw_kind == WR_PENDING |-> writes_open == '0);

  a_data_after_pending_okay :
  assert property (aw_fire && aw_kind == WR_DATA |-> headers == 2'd1 && pending_seen && pending_okay);

  a_final_after_data :
  assert property (aw_fire && aw_kind == WR_FINAL |-> headers == 2'd1 && pending_seen
                   && writes_open == '0);

  a_header_pending_bit :
  assert property (w_fire && open_kind[open_w_head] != WR_DATA |-> wlast
                   && wdata[15:0] == HDR_MAGIC && wdata[17] == (open_kind[open_w_head] == WR_PENDING));

  // ---------------------------------------------------------------------------
  // Half-bank claims and column writes
  // ---------------------------------------------------------------------------
  logic              claim_fire;
  logic              in_fire;
  logic        [1:0] claims_in_job;
  logic              load_open;
  logic              done_seen;
  sides_t            granted_sides;
  bank_index_t       granted_index;
  claim_need_e       expected_need;

  assign claim_fire = claim_valid && claim_ready;
  assign in_fire    = in_valid && in_ready;

  always_comb begin
    if (out_job.status.code != ST_DECODED) begin
      expected_need = NEED_NONE;
    end else if (out_job.desc.zc <= ZC_W'(HALF_LANES)) begin
      expected_need = NEED_HALF;
    end else begin
      expected_need = NEED_FULL;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claims_in_job <= '0;
      load_open     <= 1'b0;
      done_seen     <= 1'b0;
    end else begin
      if (in_fire) begin
        claims_in_job <= '0;
        done_seen     <= 1'b0;
      end else if (claim_fire) begin
        claims_in_job <= claims_in_job + 2'd1;
        granted_sides <= claim_sides;
        granted_index <= claim_index;
      end
      if (claim_fire && claim_need != NEED_NONE) begin
        load_open <= 1'b1;
      end else if (load_done) begin
        load_open <= 1'b0;
        done_seen <= 1'b1;
      end
    end
  end

  a_claim_held :
  assert property (claim_valid && !claim_ready |=> claim_valid && $stable(claim_need));

  a_claim_in_job :
  assert property (claim_valid |-> job_open && !in_fire);

  a_claim_need :
  assert property (claim_valid |-> claim_need == expected_need);

  a_claim_once :
  assert property (claim_valid |-> claims_in_job == '0);

  a_out_after_claim :
  assert property (out_valid |-> claims_in_job == 2'd1);

  a_out_grant :
  assert property (out_valid |-> out_job.sides == granted_sides
                   && out_job.bank_index == granted_index);

  a_column_in_load :
  assert property (col_valid |-> load_open);

  a_done_after_columns :
  assert property (load_done |-> load_open && !col_valid);

  // a NO_BUFFER job was loaded before its buffer was found unusable
  a_out_after_done :
  assert property (out_valid |-> done_seen == (out_job.status.code inside {ST_DECODED, ST_NO_BUFFER}));

  // ---------------------------------------------------------------------------
  // Buffer flags against the responses
  // ---------------------------------------------------------------------------
  // The reads of a job end before the next job is taken, so the first read
  // beat after it is taken is its header beat.
  logic header_seen;
  logic header_failed;
  logic write_failed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_seen   <= 1'b0;
      header_failed <= 1'b0;
      write_failed  <= 1'b0;
    end else if (in_fire) begin
      header_seen   <= 1'b0;
      header_failed <= 1'b0;
      write_failed  <= 1'b0;
    end else begin
      if (rvalid && rready && !header_seen) begin
        header_seen   <= 1'b1;
        header_failed <= (rresp != AXI_RESP_OKAY);
      end
      if (b_fire && bresp != AXI_RESP_OKAY) begin
        write_failed <= 1'b1;
      end
    end
  end

  a_header_error_flags :
  assert property (out_valid && header_failed && !out_job.desc.stored
                   |-> out_job.status.flags[FL_READ_ERROR]
                   && out_job.status.flags[FL_ZERO_OLD] && !out_job.status.flags[FL_HDR_REJECT]);

  a_write_error_flag :
  assert property (out_valid |-> out_job.status.flags[FL_WRITE_ERROR] == write_failed);

  // ---------------------------------------------------------------------------
  // Job phases against the queues
  // ---------------------------------------------------------------------------
  // These restate the invariants that close the induction of the soft-buffer
  // order proof.
  logic [AXI_ADDR_W-1:0] queued_end;
  logic [AXI_ADDR_W-1:0] push_end;
  logic [          15:0] walk_bursts;
  logic [          15:0] pass_bursts;

  assign push_end    = aw_push_addr + AXI_ADDR_W'({aw_push_len, 5'd0}) + AXI_ADDR_W'(BEAT_BYTES);
  assign walk_bursts = 16'(walk_stored != '0) + (walk_stored >> $clog2(BURST_MAX));
  assign pass_bursts = 16'(stored_beats != '0) + (stored_beats >> $clog2(BURST_MAX));

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      queued_end <= in_job.desc.sb_addr + AXI_ADDR_W'(BEAT_BYTES);
    end else if (aw_push && push_end > queued_end) begin
      queued_end <= push_end;
    end
  end

  a_writer_idle_between_phases :
  assert property (!writer_phase |-> writer_idle);

  a_one_header_open :
  assert property (header_wait |-> 16'(aw_count) + 16'(writes_open) <= 16'd1 && w_count <= 4'd1);

  a_bursts_per_pass :
  assert property (walking |-> 16'(aw_count) + 16'(writes_open)
                   <= walk_bursts + (read_error ? pass_bursts : 16'd0));

  a_reader_quiet :
  assert property (reader_quiet |-> reader_idle && !reader_active);

  a_zero_old_reads_stopped :
  assert property (old_zero && read_phase |-> !reader_active);

  a_walk_behind_reads :
  assert property (walk_behind_reads |-> walk_stored < arrived);

  // The read data buffer holds READS_MAX bursts, so the walk's stored beat is
  // still in its slot only while no later beat has taken the slot over.
  a_walk_slot_intact :
  assert property (walk_fire && !old_zero |-> 32'(arrived) <= 32'(walk_sb_beat) + 32'(READS_MAX * BURST_MAX));

  a_read_above_queued :
  assert property (arvalid && araddr != buffer_base |-> araddr >= queued_end);

  // ---------------------------------------------------------------------------
  // Stored beats per format
  // ---------------------------------------------------------------------------
  // Beats pushed for writing count from the start of the walk's last pass.
  logic        data_push;
  logic [15:0] pushed_beats;
  logic [15:0] read_beats;
  logic        past_ncb_clear;

  assign data_push = w_push && !header_push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_beats <= '0;
      read_beats   <= '0;
    end else begin
      if ((in_valid && in_ready) || walk_restart) begin
        pushed_beats <= '0;
      end else if (data_push) begin
        pushed_beats <= pushed_beats + 16'd1;
      end
      if (in_valid && in_ready) begin
        read_beats <= '0;
      end else if (ar_fire) begin
        read_beats <= read_beats + 16'(arlen) + 16'd1;
      end
    end
  end

  always_comb begin
    past_ncb_clear = 1'b1;
    for (int n = 0; n < 2 * LANE_N; n++) begin
      if (nibble && 32'(pushed_beats) * 32'(2 * LANE_N) + 32'(n) >= 32'(job.desc.ncb)
          && w_push_data[n*SB_CODE_W+:SB_CODE_W] != '0) begin
        past_ncb_clear = 1'b0;
      end
    end
    for (int n = 0; n < LANE_N; n++) begin
      if (!nibble && 32'(pushed_beats) * 32'(LANE_N) + 32'(n) >= 32'(job.desc.ncb)
          && w_push_data[n*8+:8] != '0) begin
        past_ncb_clear = 1'b0;
      end
    end
  end

  a_stored_beats_written :
  assert property (final_push |-> pushed_beats == (data_off ? 16'd0 : expected_stored));

  a_stored_beats_read :
  assert property (final_push && !old_zero |-> read_beats == expected_stored + 16'd1);

  a_stored_past_ncb_zero :
  assert property (data_push |-> past_ncb_clear);

  a_stored_beat_count :
  assert property (data_push |-> pushed_beats < expected_stored);

  // ---------------------------------------------------------------------------
  // Codes of the 4-bit format
  // ---------------------------------------------------------------------------
  // Each walk beat's expected codes and old codes are kept by half until the
  // stored beat that holds them is pushed. An old code (1, 0) reads as 0, so
  // it is kept as (0, 0).
  logic                  f1_upper;
  logic                  f1_zero;
  lanes_t                f1_untouched;
  logic     [HALF_W-1:0] old_half;
  sb_code_t [LANE_N-1:0] combined_codes;
  sb_code_t [LANE_N-1:0] old_codes;
  sb_code_t [LANE_N-1:0] lower_codes;
  sb_code_t [LANE_N-1:0] lower_old;
  lanes_t                lower_untouched;
  sb_code_t [LANE_N-1:0] upper_codes;
  sb_code_t [LANE_N-1:0] upper_old;
  lanes_t                upper_untouched;
  logic                  upper_seen;
  logic                  codes_match;
  logic                  untouched_kept;

  always_ff @(posedge clk) begin
    if (walk_fire) begin
      f1_upper <= nibble && walk_beat[0];
      f1_zero <= old_zero;
      f1_untouched <= ~walk_hit & below(
          walk_beat, job.desc.ncb
      ) & ~(below(
          walk_beat, fill_hi
      ) & ~below(
          walk_beat, fill_lo
      ));
    end
  end

  assign old_half = f1_upper ? old_beat[HALF_W+:HALF_W] : old_beat[0+:HALF_W];

  always_comb begin
    for (int lane = 0; lane < LANE_N; lane++) begin
      combined_codes[lane] = sb_quantize(ch_t'(combined[lane]), thresholds);
      old_codes[lane]      = f1_zero ? '0 : sb_code_t'(old_half[lane*SB_CODE_W+:SB_CODE_W]);
      if (old_codes[lane].index == '0) begin
        old_codes[lane] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (combined_valid && nibble) begin
      if (!f1_upper) begin
        lower_codes     <= combined_codes;
        lower_old       <= old_codes;
        lower_untouched <= f1_untouched;
        upper_seen      <= 1'b0;
      end else begin
        upper_codes     <= combined_codes;
        upper_old       <= old_codes;
        upper_untouched <= f1_untouched;
        upper_seen      <= 1'b1;
      end
    end
  end

  always_comb begin
    codes_match = w_push_data == {upper_seen ? upper_codes : '0, lower_codes};
    untouched_kept = 1'b1;
    for (int lane = 0; lane < LANE_N; lane++) begin
      if (lower_untouched[lane] && w_push_data[lane*SB_CODE_W+:SB_CODE_W] != lower_old[lane]) begin
        untouched_kept = 1'b0;
      end
      if (upper_seen && upper_untouched[lane]
          && w_push_data[HALF_W+lane*SB_CODE_W+:SB_CODE_W] != upper_old[lane]) begin
        untouched_kept = 1'b0;
      end
    end
  end

  a_code_of_combined :
  assert property (data_push && nibble |-> codes_match);

  a_untouched_code_kept :
  assert property (data_push && nibble |-> untouched_kept);

  // ---------------------------------------------------------------------------
  // Header format and levels
  // ---------------------------------------------------------------------------
  logic header_levels_ok;

  always_comb begin
    header_levels_ok = 1'b1;
    for (int i = 1; i < SB_LEVELS; i++) begin
      if (w_push_data[192+8*i+:8] != (nibble ? 8'(job.desc.sb_levels[i]) : 8'd0)) begin
        header_levels_ok = 1'b0;
      end
    end
  end

  a_header_format :
  assert property (header_push |-> w_push_data[20] == job.desc.sb_format && header_levels_ok);

  // ---------------------------------------------------------------------------
  // Stored jobs
  // ---------------------------------------------------------------------------
  // The header is checked here from the raw beat, field by field.
  logic header_usable;
  logic read_failed;
  logic stored_stop;
  logic arvalid_q;

  always_comb begin
    header_usable = rdata[15:0] == HDR_MAGIC && !rdata[17] && !rdata[18]
                 && rdata[16] == job.desc.bg && rdata[20] == job.desc.sb_format
                 && rdata[40:32] == 9'(job.desc.zc) && rdata[63:48] == 16'(job.desc.ncb)
                 && rdata[79:64] == 16'(job.desc.filler);
    for (int i = 1; i < SB_LEVELS; i++) begin
      if (nibble && rdata[192+8*i+:5] != 5'(job.desc.sb_levels[i])) begin
        header_usable = 1'b0;
      end
    end
  end

  logic header_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_ok   <= 1'b0;
      read_failed <= 1'b0;
      stored_stop <= 1'b0;
      arvalid_q   <= 1'b0;
    end else begin
      arvalid_q <= arvalid;
      if (in_fire) begin
        header_ok   <= 1'b0;
        read_failed <= 1'b0;
        stored_stop <= 1'b0;
      end else begin
        if (rvalid && rready && !header_seen) begin
          header_ok <= (rresp == AXI_RESP_OKAY) && header_usable;
          if (!header_usable) begin
            stored_stop <= job.desc.stored;
          end
        end
        if (rvalid && rready && rresp != AXI_RESP_OKAY) begin
          read_failed <= 1'b1;
          stored_stop <= job.desc.stored;
        end
        if (hdr_reject && job.desc.stored) begin
          stored_stop <= 1'b1;
        end
      end
    end
  end

  // stored read bursts without their last beat, and the buffer they read
  logic [ LEN_SLOTS-1:0] read_stored;
  logic [           3:0] read_tail;
  logic [           3:0] read_head;
  logic [    OPEN_W-1:0] stored_reads_open;
  logic [AXI_ADDR_W-1:0] stored_low;
  logic [AXI_ADDR_W-1:0] stored_high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_tail         <= '0;
      read_head         <= '0;
      stored_reads_open <= '0;
    end else begin
      if (ar_fire) begin
        read_stored[read_tail] <= job.desc.stored;
        read_tail              <= read_tail + 4'd1;
      end
      if (r_done) begin
        read_head <= read_head + 4'd1;
      end
      stored_reads_open <= stored_reads_open + OPEN_W'(ar_fire && job.desc.stored)
                         - OPEN_W'(r_done && read_stored[read_head]);
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire && job.desc.stored) begin
      stored_low  <= job.desc.sb_addr;
      stored_high <= job.desc.sb_addr + AXI_ADDR_W'({expected_stored, 5'd0});
    end
  end

  // a stored job writes nothing to its buffer
  a_stored_no_write :
  assert property (aw_push || w_push || awvalid |-> !job.desc.stored);

  // no write reaches a buffer while a stored job's read of it is open
  a_stored_read_no_write :
  assert property (awvalid && awaddr <= stored_high && aw_end >= stored_low
                   |-> stored_reads_open == '0);

  // A later job's first write to the buffer (pending or flush header) comes
  // after the last data beat of every read of an earlier stored job. It
  // holds by construction, because the next job is taken only once the
  // stored job's reads are in.
  a_write_after_stored_read :
  assert property (awvalid && job_buffer == stored_low |-> stored_reads_open == '0);

  a_stored_reads_in_job :
  assert property (in_fire || out_valid |-> stored_reads_open == '0);

  a_stored_out_reader_idle :
  assert property (out_valid && out_job.desc.stored |-> reader_idle && !reader_active);

  // no read burst after a stored job's first error beat or rejected header
  a_stored_no_read_after_event :
  assert property (arvalid && !arvalid_q |-> !stored_stop);

  // outcome of a loaded stored job
  logic stored_decoded;
  logic no_buffer;

  assign stored_decoded = out_valid && out_job.desc.stored && out_job.status.code == ST_DECODED;
  assign no_buffer      = out_valid && out_job.status.code == ST_NO_BUFFER;

  a_no_buffer_stored :
  assert property (no_buffer |-> out_job.desc.stored && header_seen
                   && (out_job.status.flags[FL_HDR_REJECT] != out_job.status.flags[FL_READ_ERROR])
                   && !out_job.status.flags[FL_ZERO_OLD] && !out_job.status.flags[FL_WRITE_ERROR]);

  a_no_buffer_first_event :
  assert property (no_buffer |-> out_job.status.flags[FL_HDR_REJECT] == (!header_failed && !header_ok));

  a_no_buffer_cause :
  assert property (no_buffer |-> read_failed || !header_ok);

  a_stored_decoded_clean :
  assert property (stored_decoded |-> header_ok && !read_failed
                   && (out_job.status.flags & FLAGS_W'((1 << FL_ZERO_OLD) | (1 << FL_READ_ERROR)
                       | (1 << FL_WRITE_ERROR) | (1 << FL_HDR_REJECT))) == '0);

  // A stored walk loads exactly the stored values: fillers at +31, positions
  // past Ncb at 0, the rest the stored byte clamped to the channel range or
  // the level of the stored code.
  lanes_t              s1_range;
  lanes_t              s1_filler;
  logic                s1_upper;
  app_t   [LANE_N-1:0] stored_value;
  logic                stored_match;

  always_ff @(posedge clk) begin
    if (walk_fire) begin
      s1_range  <= below(walk_beat, job.desc.ncb);
      s1_filler <= below(walk_beat, fill_hi) & ~below(walk_beat, fill_lo);
      s1_upper  <= nibble && walk_beat[0];
    end
  end

  always_comb begin
    stored_match = 1'b1;
    for (int lane = 0; lane < LANE_N; lane++) begin
      logic signed [7:0] old_byte;
      sb_code_t          old_code;
      old_byte = old_beat[lane*8+:8];
      old_code = s1_upper ? old_beat[HALF_W+lane*SB_CODE_W+:SB_CODE_W]
                          : old_beat[lane*SB_CODE_W+:SB_CODE_W];
      if (!s1_range[lane]) begin
        stored_value[lane] = '0;
      end else if (s1_filler[lane]) begin
        stored_value[lane] = app_t'(CH_MAX);
      end else if (nibble) begin
        stored_value[lane] = app_t'(sb_dequantize(old_code, job.desc.sb_levels));
      end else if (old_byte > 8'sd31) begin
        stored_value[lane] = app_t'(CH_MAX);
      end else if (old_byte < -8'sd31) begin
        stored_value[lane] = app_t'(-CH_MAX);
      end else begin
        stored_value[lane] = app_t'(ch_t'(old_byte));
      end
      if (combined[lane] != stored_value[lane]) begin
        stored_match = 1'b0;
      end
    end
  end

  a_stored_walk_values :
  assert property (combined_valid && job.desc.stored |-> stored_match);

  c_stored_decoded :
  cover property (stored_decoded);

  c_no_buffer_reject :
  cover property (no_buffer && out_job.status.flags[FL_HDR_REJECT]);

  c_no_buffer_read_error :
  cover property (no_buffer && out_job.status.flags[FL_READ_ERROR]);

  // ---------------------------------------------------------------------------
  // Walk order
  // ---------------------------------------------------------------------------
  // The code stage pairs the halves of a stored beat only if the walk steps
  // one beat a fire and the format holds still during a walk. The proof of
  // mutant m58 assumes both.
  a_walk_steps :
  assert property (walk_beat == '0 || walk_beat == $past(walk_beat) + $past(walk_fire));

  a_walk_format_held :
  assert property ($stable(job.desc.sb_format) || walk_beat == '0);

endmodule

bind sk_harq_dma sk_harq_dma_chk u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .arvalid          (axi.arvalid),
    .arready          (axi.arready),
    .araddr           (axi.araddr),
    .arlen            (axi.arlen),
    .awvalid          (axi.awvalid),
    .awready          (axi.awready),
    .awaddr           (axi.awaddr),
    .awlen            (axi.awlen),
    .wvalid           (axi.wvalid),
    .wready           (axi.wready),
    .wdata            (axi.wdata),
    .wlast            (axi.wlast),
    .rvalid           (axi.rvalid),
    .rready           (axi.rready),
    .rlast            (axi.rlast),
    .rresp            (axi.rresp),
    .rdata            (axi.rdata),
    .bvalid           (axi.bvalid),
    .bready           (axi.bready),
    .bresp            (axi.bresp),
    .in_valid         (job_in.valid),
    .in_job           (job_in.job),
    .out_valid        (job_out.valid),
    .out_ready        (job_out.ready),
    .out_job          (job_out.job),
    .in_ready         (job_in.ready),
    .release_valid    (cbuf.release_valid),
    .claim_valid      (app.claim_valid),
    .claim_ready      (app.claim_ready),
    .claim_need       (app.claim_need),
    .claim_sides      (app.claim_sides),
    .claim_index      (app.claim_index),
    .col_valid        (app.valid),
    .load_done        (app.done),
    .buffer_base      (job_q.desc.sb_addr),
    .aw_push          (aw_push),
    .aw_push_addr     (aw_push_addr),
    .aw_push_len      (aw_push_len),
    .aw_count         (aw_count),
    .w_count          (w_count),
    .writer_idle      (wr_idle),
    .writer_phase     (state inside {[DMA_PEND_B : DMA_FINAL_B]}),
    .header_wait      (state inside {DMA_PEND_B, DMA_FINAL_B}),
    .walking          (state inside {[DMA_WALK : DMA_FINAL]}),
    .reader_quiet     (state inside {[DMA_IDLE : DMA_CLAIM], [DMA_FINAL_B : DMA_OUT]}),
    .read_phase       (state inside {[DMA_HDR_WAIT : DMA_FINAL]}),
    .reader_idle      (rd_idle),
    .reader_active    (u_rd.active),
    .old_zero         (old_zero),
    .read_error       (read_error),
    .walk_behind_reads(!old_zero && (state inside {[DMA_HDR_CHECK : DMA_FINAL]})),
    .walk_beat        (walk_beat),
    .walk_stored      (walk_nibble ? 16'((17'(walk_beat) + 17'd1) >> 1) : 16'(walk_beat)),
    .walk_sb_beat     (16'(walk_sb_beat)),
    .stored_beats     (16'(stored_beats)),
    .arrived          (16'(rd_arrived)),
    .walk_fire        (walk_fire),
    .walk_restart     (state == DMA_RESTART),
    .walk_hit         (cbuf.rsp_hit),
    .old_beat         (buf_rdata),
    .combined_valid   (w1_valid),
    .combined         (combined),
    .w_push           (w_push),
    .w_push_data      (w_push_data),
    .header_push      (header_push),
    .final_push       (header_push && state == DMA_FINAL),
    .data_off         (data_off),
    .hdr_reject       (hdr_reject)
);
