// =============================================================================
// sk_front_end_chk.sv : APB, stream, ring, descriptor and offset load assertions
// =============================================================================
module sk_front_end_chk
  import sk_pkg::*;
#(
    parameter  int QUEUE_DEPTH = 8,
    localparam int COUNT_W     = $clog2(QUEUE_DEPTH + 1),
    localparam int COUNTERS    = 9
) (
    input logic clk,
    input logic rst_n,

    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic                  pready,
    input logic                  pslverr,

    input logic                       s_llr_tvalid,
    input logic                       s_llr_tready,
    input logic         [IN_ID_W-1:0] s_llr_tid,
    input logic                       s_llr_tlast,
    input logic                       job_valid,
    input logic                       job_ready,
    input job_t                       job,
    input logic                       beat_valid,
    input logic                       beat_ready,
    input logic                       beat_last,
    input logic                       done_valid,
    input logic                       done_ready,
    input logic                       check_valid,
    input status_code_e               check_code,
    input desc_t                      check_desc,
    input logic                       packet_taken,

    input logic [ RING_W-1:0] dring_size,
    input logic [ RING_W-1:0] dring_head,
    input logic [ RING_W-1:0] cring_size,
    input logic [ RING_W-1:0] cring_tail,
    input logic [ RING_W-1:0] cring_write_ptr,
    input logic [        2:0] open_writes,
    input logic               cpl_halted,
    input logic [COUNT_W-1:0] queue_count,
    input logic [COUNT_W-1:0] pending,
    input logic [COUNT_W-1:0] entries,
    input logic               irq,

    input logic                   ofs_start,
    input logic [     ADDR_W-1:0] ofs_addr,
    input logic                   ofs_bank,
    input logic                   ofs_format,
    input logic                   ofs_busy,
    input logic                   ofs_arvalid,
    input logic                   ofs_arready,
    input logic [     ADDR_W-1:0] ofs_araddr,
    input logic [  AXI_LEN_W-1:0] ofs_arlen,
    input logic                   ofs_rvalid,
    input logic                   ofs_rready,
    input logic                   ofs_req,
    input logic                   ofs_req_bank,
    input logic                   ofs_req_format,
    input logic                   ofs_grant,
    input logic                   ofs_wr_valid,
    input logic [COEF_ADDR_W-1:0] ofs_wr_addr,
    input logic                   ofs_done,
    input logic [            1:0] ofs_bank_valid,
    input logic [            1:0] ofs_bank_format,

    input logic                     count_clear,
    input logic                     stray_drained,
    input logic                     record_written,
    input status_t                  record_status,
    input logic    [    ITER_W-1:0] record_iters,
    input logic                     decode_busy,
    input logic    [APB_DATA_W-1:0] stray_count,
    input logic    [APB_DATA_W-1:0] job_count,
    input logic    [APB_DATA_W-1:0] decode_count,
    input logic    [APB_DATA_W-1:0] iter_count,
    input logic    [APB_DATA_W-1:0] et_count,
    input logic    [APB_DATA_W-1:0] crc_fail_count,
    input logic    [APB_DATA_W-1:0] skip_count,
    input logic    [APB_DATA_W-1:0] capped_count,
    input logic    [APB_DATA_W-1:0] busy_cycles
);

  default clocking cb @(posedge clk);
  endclocking

  // Checks follow the reset as the unit's registers saw it at each edge,
  // because the registered reset changes on the edge itself.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  // Requester side of the protocol. A requester reset with the block can drop
  // its setup phase in the first reset cycle, which the registered reset
  // follows one cycle later, so a missing access phase fails only if no reset
  // follows it.
  a_apb_setup_then_access :
  assert property (psel && !penable ##1 !(psel && penable) |=> !rst_n);

  a_apb_access_stable :
  assert property (psel && penable && !pready |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  a_apb_no_wait_states :
  assert property (rst_n |-> pready);

  a_apb_error_in_access :
  assert property (pslverr |-> psel && penable);

  // nothing is accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !pready && !s_llr_tready && !job_valid
                   && !beat_valid && !done_ready && !irq);

  // ---------------------------------------------------------------------------
  // Stream and handoff handshakes
  // ---------------------------------------------------------------------------
  // A source in reset can withdraw its waiting beat in the first reset cycle,
  // and the job offer and the forwarded beat follow the stream within the
  // cycle. As above, each failure is decided one cycle later, unless the
  // registered reset follows.
  // verilog_format: off
  a_llr_source_stable :
  assert property (s_llr_tvalid && !s_llr_tready
                   ##1 !(s_llr_tvalid && $stable(s_llr_tid) && $stable(s_llr_tlast)) |=> !rst_n);

  a_job_stable :
  assert property (job_valid && !job_ready ##1 !(job_valid && $stable(job)) |=> !rst_n);

  a_beat_stable :
  assert property (beat_valid && !beat_ready ##1 !(beat_valid && $stable(beat_last)) |=> !rst_n);
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Ring pointers
  // ---------------------------------------------------------------------------
  // a ring below two entries is disabled and keeps its pointers at 0
  a_dring_head_in_ring :
  assert property (dring_head < dring_size || dring_head == '0);

  a_cring_tail_in_ring :
  assert property (cring_tail < cring_size || cring_tail == '0);

  // queue entries cover the reads in flight and the jobs awaiting data
  a_queue_bound :
  assert property (32'(entries) <= QUEUE_DEPTH && 32'(queue_count) + 32'(pending) <= 32'(entries));

  a_cpl_open_bound :
  assert property (open_writes <= 3'd4);

  // Slots between the tail and the issue pointer are exactly the writes
  // still waiting for their response.
  a_cpl_slots_open :
  assert property (!cpl_halted && cring_size >= 16'd2 |->
                   (32'(cring_write_ptr) + 32'(cring_size) - 32'(cring_tail)) % 32'(cring_size)
                   == 32'(open_writes));

  // ---------------------------------------------------------------------------
  // Descriptor validity
  // ---------------------------------------------------------------------------
  // Lifting sizes are a * 2^j up to 384 with a in {2, 3, 5, ..., 15}, which
  // is every size up to 384 whose odd part is at most 15.
  function automatic bit lifting_size(input int size);
    int odd;
    if (size < 2 || size > 384) begin
      return 1'b0;
    end
    odd = size;
    while (odd % 2 == 0) begin
      odd = odd / 2;
    end
    return odd <= 15;
  endfunction

  int   zc;
  int   k_full;
  int   k_punct;
  int   n_full;
  int   qm_divisor;
  int   kprime;
  int   cb_crc_bits;
  int   tb_crc_bits;
  logic zc_met;
  logic qm_listed;
  logic e_met;
  logic mode_met;
  logic geometry_met;
  logic trace_met;
  logic iter_met;
  logic levels_met;
  logic format_met;
  logic base_met;
  logic count_met;
  logic crc_met;
  logic bytes_met;
  logic length_met;
  logic checked_valid;
  logic marked;
  logic marked_valid;

  // Every pair of levels in order and L1 above 0. The byte format ignores the
  // levels, whatever they hold.
  always_comb begin
    levels_met = check_desc.sb_levels[1] != '0;
    for (int low = 1; low < SB_LEVELS; low++) begin
      for (int high = low + 1; high < SB_LEVELS; high++) begin
        levels_met &= int'(check_desc.sb_levels[low]) < int'(check_desc.sb_levels[high]);
      end
    end
    format_met = (check_desc.sb_format == SB_FORMAT_BYTE) || levels_met;
  end

  // base rules, none of which reads dw5
  always_comb begin
    zc = int'(check_desc.zc);
    k_full = zc * (check_desc.bg ? 10 : 22);
    k_punct = k_full - 2 * zc;
    n_full = zc * (check_desc.bg ? 50 : 66);
    qm_listed = check_desc.qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8};
    qm_divisor = qm_listed ? int'(check_desc.qm) : 1;
    zc_met = lifting_size(zc) && zc <= ZC_MAX;
    e_met = check_desc.e != '0 && int'(check_desc.e) <= E_MAX
        && int'(check_desc.e) % qm_divisor == 0;
    geometry_met = int'(check_desc.ncb) > k_punct && int'(check_desc.ncb) <= n_full
        && int'(check_desc.filler) < k_punct;
    iter_met = check_desc.min_iter != '0 && check_desc.min_iter <= check_desc.max_iter
        && int'(check_desc.max_iter) <= ITER_MAX;
    mode_met = check_desc.stored ? !check_desc.new_data : qm_listed && e_met;
    trace_met = !check_desc.trace || check_desc.trace_addr[6:0] == '0;
    base_met = zc_met && mode_met && geometry_met && iter_met
        && check_desc.sb_addr[8:0] == '0 && format_met && trace_met;
  end

  // K', L and L_TB of a marked job, and its rules
  always_comb begin
    kprime      = k_full - int'(check_desc.filler);
    cb_crc_bits = (check_desc.cb_count > 8'd1) ? 24 : 0;
    tb_crc_bits = (check_desc.cb_count == 8'd1 && check_desc.crc_type == CRC_16) ? 16 : 24;
    count_met   = check_desc.cb_count >= 8'd1 && check_desc.cb_index < check_desc.cb_count;
    if (check_desc.cb_count > 8'd1) begin
      crc_met = check_desc.crc_type == CRC_24B;
    end else begin
      crc_met = check_desc.crc_type == CRC_24A || check_desc.crc_type == CRC_16;
    end
    bytes_met  = (kprime - cb_crc_bits) % 8 == 0;
    length_met = kprime - cb_crc_bits - tb_crc_bits >= 8;
  end

  assign checked_valid = check_code == ST_DECODED;
  assign marked = check_valid && check_desc.tb_mark;
  assign marked_valid = marked && checked_valid;

  a_check_code :
  assert property (check_valid |-> check_code inside {ST_DECODED, ST_INVALID});

  // an unmarked job follows the base rules alone, whatever dw5 holds
  a_unmarked_base_rules :
  assert property (check_valid && !check_desc.tb_mark |-> checked_valid == base_met);

  // a traced job with its trace area off a 128-byte boundary is invalid,
  // stream and stored alike
  a_trace_area_rule :
  assert property (check_valid && check_desc.trace && check_desc.trace_addr[6:0] != '0
                   |-> check_code == ST_INVALID);

  // a valid 4-bit job has its levels in order
  a_sb_levels_rule :
  assert property (check_valid && checked_valid && check_desc.sb_format |-> levels_met);

  // a marked job leaving as valid meets every rule
  a_marked_base_rules :
  assert property (marked_valid |-> base_met);

  a_marked_count :
  assert property (marked_valid |-> count_met);

  a_marked_crc_type :
  assert property (marked_valid |-> crc_met);

  a_marked_part_bytes :
  assert property (marked_valid |-> bytes_met);

  a_marked_part_length :
  assert property (marked_valid |-> length_met);

  // and one meeting every rule is valid
  a_marked_rules_valid :
  assert property (marked && base_met && count_met && crc_met && bytes_met && length_met
                   |-> checked_valid);

  // ---------------------------------------------------------------------------
  // Stored jobs
  // ---------------------------------------------------------------------------
  logic job_fire;
  logic last_stored;

  assign job_fire = job_valid && job_ready;

  // beats forwarded belong to the job handed on last
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_stored <= 1'b0;
    end else if (job_fire) begin
      last_stored <= job.desc.stored;
    end
  end

  a_stored_new_data_checked :
  assert property (check_valid && check_desc.stored && check_desc.new_data
                   |-> check_code == ST_INVALID);

  a_stored_new_data_invalid :
  assert property (job_valid && job.desc.stored && job.desc.new_data
                   |-> job.status.code == ST_INVALID);

  // neither a packet nor the no-data timeout ends a stored job
  a_stored_not_ended_at_ingest :
  assert property (job_valid && job.desc.stored
                   |-> job.status.code != ST_NO_DATA && job.status.code != ST_LENGTH_ERROR);

  // a stored job is never the ingest head
  a_stored_takes_no_packet :
  assert property (job_valid && packet_taken |-> !job.desc.stored);

  a_stored_no_beat :
  assert property (beat_valid |-> !last_stored);

  // ---------------------------------------------------------------------------
  // Offset table load
  // ---------------------------------------------------------------------------
  localparam int OFS_BEAT_W = $clog2(OFS_IMAGE1_BEATS + 1);
  localparam int OFS_WRITE_W = $clog2(COEF_WORDS + 1);
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int BURST_SHIFT = $clog2(BURST_MAX * BEAT_BYTES);

  logic                   ofs_granted;
  logic [OFS_WRITE_W-1:0] ofs_writes;
  logic [ OFS_BEAT_W-1:0] ofs_beats_requested;
  logic [ OFS_BEAT_W-1:0] ofs_beats_read;
  logic [     ADDR_W-1:0] ofs_next_addr;
  logic [ OFS_BEAT_W-1:0] ofs_image_beats;

  assign ofs_image_beats = (ofs_req_format == 1'(OFS_FORMAT_1)) ? OFS_BEAT_W'(OFS_IMAGE1_BEATS)
      : OFS_BEAT_W'(OFS_IMAGE0_BEATS);

  // writes, beats and the next burst address since the load's grant
  always_ff @(posedge clk) begin
    if (!rst_n || ofs_done) begin
      ofs_granted         <= 1'b0;
      ofs_writes          <= '0;
      ofs_beats_requested <= '0;
      ofs_beats_read      <= '0;
    end else begin
      if (ofs_req && ofs_grant) begin
        ofs_granted <= 1'b1;
      end
      if (ofs_wr_valid) begin
        ofs_writes <= ofs_writes + 1'b1;
      end
      if (ofs_arvalid && ofs_arready) begin
        ofs_beats_requested <= ofs_beats_requested + OFS_BEAT_W'(ofs_arlen) + 1'b1;
      end
      if (ofs_rvalid && ofs_rready) begin
        ofs_beats_read <= ofs_beats_read + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ofs_start) begin
      ofs_next_addr <= ofs_addr;
    end else if (ofs_arvalid && ofs_arready) begin
      ofs_next_addr <= ofs_araddr + ((ADDR_W'(ofs_arlen) + 1'b1) << BEAT_SHIFT);
    end
  end

  a_ofs_start_idle :
  assert property (ofs_start |-> !ofs_busy);

  // bank and format are those of the starting write
  a_ofs_start_sampled :
  assert property (ofs_start |=> ofs_req_bank == $past(
      ofs_bank
  ) && ofs_req_format == $past(
      ofs_format
  ));

  a_ofs_req_stable :
  assert property (ofs_req && !ofs_grant |=> ofs_req && $stable(
      ofs_req_bank
  ) && $stable(
      ofs_req_format
  ));

  a_ofs_format_stable :
  assert property (ofs_busy && !ofs_start |=> $stable(ofs_req_format) && $stable(ofs_req_bank));

  a_ofs_no_req_in_load :
  assert property (ofs_granted |-> !ofs_req);

  // every bank word exactly once, in address order
  a_ofs_write_after_grant :
  assert property (ofs_wr_valid |-> ofs_granted);

  a_ofs_write_order :
  assert property (ofs_wr_valid |-> 32'(ofs_wr_addr) == 32'(ofs_writes));

  a_ofs_write_count :
  assert property (ofs_done |-> 32'(ofs_writes) == COEF_WORDS);

  // beats of the load's format, in contiguous bursts that end on 512-byte
  // boundaries
  a_ofs_burst_boundary :
  assert property (ofs_arvalid |->
                   32'(ofs_araddr[BURST_SHIFT-1:BEAT_SHIFT]) + 32'(ofs_arlen) < BURST_MAX);

  a_ofs_burst_contiguous :
  assert property (ofs_arvalid |-> ofs_araddr == ofs_next_addr);

  a_ofs_burst_within_image :
  assert property (ofs_arvalid |->
                   32'(ofs_beats_requested) + 32'(ofs_arlen) < 32'(ofs_image_beats));

  a_ofs_beat_count :
  assert property (ofs_done |-> ofs_beats_read == ofs_image_beats
                   && ofs_beats_requested == ofs_image_beats);

  a_ofs_done_pulse :
  assert property (ofs_done |=> !ofs_done);

  // a format bit is set only on a valid bank
  a_ofs_format_on_valid :
  assert property ((ofs_bank_format & ~ofs_bank_valid) == 2'b00);

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------
  // counters in register order
  localparam int C_STRAY = 0;
  localparam int C_JOB = 1;
  localparam int C_DECODE = 2;
  localparam int C_ITER = 3;
  localparam int C_ET = 4;
  localparam int C_CRC_FAIL = 5;
  localparam int C_SKIP = 6;
  localparam int C_CAPPED = 7;
  localparam int C_BUSY = 8;

  logic [COUNTERS-1:0][APB_DATA_W-1:0] counters;
  logic [COUNTERS-1:0][APB_DATA_W-1:0] step;
  logic                                decoded;

  assign decoded = record_written && record_status.code == ST_DECODED;

  always_comb begin
    counters[C_STRAY]    = stray_count;
    counters[C_JOB]      = job_count;
    counters[C_DECODE]   = decode_count;
    counters[C_ITER]     = iter_count;
    counters[C_ET]       = et_count;
    counters[C_CRC_FAIL] = crc_fail_count;
    counters[C_SKIP]     = skip_count;
    counters[C_CAPPED]   = capped_count;
    counters[C_BUSY]     = busy_cycles;
  end

  always_comb begin
    step[C_STRAY]    = APB_DATA_W'(stray_drained);
    step[C_JOB]      = APB_DATA_W'(record_written);
    step[C_DECODE]   = APB_DATA_W'(decoded);
    step[C_ITER]     = decoded ? APB_DATA_W'(record_iters) : '0;
    step[C_ET]       = APB_DATA_W'(record_written && record_status.flags[FL_EARLY_TERM]);
    step[C_CRC_FAIL] = APB_DATA_W'(record_written && record_status.flags[FL_CRC_FAIL]);
    step[C_SKIP]     = APB_DATA_W'(record_written && record_status.code == ST_DEADLINE);
    step[C_CAPPED]   = APB_DATA_W'(record_written && record_status.flags[FL_CAPPED]);
    step[C_BUSY]     = APB_DATA_W'(decode_busy);
  end

  // a clear zeroes the counter, and an event of the same cycle counts after it
  logic [COUNTERS-1:0][APB_DATA_W-1:0] counted;
  logic                                counted_valid;

  always_ff @(posedge clk) begin
    counted_valid <= rst_n;
    for (int c = 0; c < COUNTERS; c++) begin
      counted[c] <= (count_clear ? '0 : counters[c]) + step[c];
    end
  end

  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    a_counter_step :
    assert property (counted_valid |-> counters[c] == counted[c])
    else
      $error("counter %0d reads %0d, expected %0d", c, $sampled(counters[c]), $sampled(counted[c]));
  end

  logic unused_done;
  assign unused_done = done_valid;

  // descriptor fields that no validity rule reads
  logic unused_desc;
  assign unused_desc = ^{check_desc.job_id, check_desc.et_enable, check_desc.et_layer,
      check_desc.rv, check_desc.ofs_bank,
      check_desc.llr_scale, check_desc.sb_addr[ADDR_W-1:9], check_desc.deadline,
      check_desc.tb_context, check_desc.trace_addr[ADDR_W-1:7]};

endmodule
