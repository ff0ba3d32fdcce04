// =============================================================================
// tb_out_stage.sv : output stage against a packet and buffer reference
// =============================================================================
module tb_out_stage;
  import sk_pkg::*;

  localparam int CYCLE_LIMIT = 600_000;
  localparam int STARTS = 1200;
  localparam int RESETS = 3;
  localparam int KB_BG1 = 22;
  localparam int KB_BG2 = 10;
  localparam int K_MAX = KB_MAX * ZC_MAX;
  localparam int JOB_W = $bits(job_t);
  localparam int FORCED = 7;
  localparam int STALL_LIMIT = 400;

  // The decoder may hand a job on up to this many cycles before the last
  // column of that job leaves its inverse shifter.
  localparam int TRAIL_MAX = 2;

  // Trace slots. A late trace_done comes well after the packet, so a traced
  // job waits for it.
  localparam int TRACE_LATE_PERCENT = 25;
  localparam int TRACE_LATE_MIN = 8;
  localparam int TRACE_LATE_MAX = 90;

  // transport blocks
  localparam int TB_C_MAX = 5;
  localparam int TB_PART_BYTES_SPAN = 24;
  localparam int TB_MARK_PERCENT = 75;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  int errors = 0;
  int checks = 0;
  int cycle = 0;

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  sk_hd_if hd ();

  sk_job_if job_in ();

  sk_job_if job_out ();

  sk_trace_if trace_out ();

  logic                  m_hd_tvalid;
  logic                  m_hd_tready;
  logic [OUT_DATA_W-1:0] m_hd_tdata;
  logic                  m_hd_tlast;
  logic [OUT_USER_W-1:0] m_hd_tuser;
  logic                  busy;

  sk_out_stage u_out_stage (
      .clk        (clk),
      .rst_n      (rst_n),
      .hd         (hd),
      .job_in     (job_in),
      .job_out    (job_out),
      .trace_out  (trace_out),
      .m_hd_tvalid(m_hd_tvalid),
      .m_hd_tready(m_hd_tready),
      .m_hd_tdata (m_hd_tdata),
      .m_hd_tlast (m_hd_tlast),
      .m_hd_tuser (m_hd_tuser),
      .busy       (busy)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic fail(input string what);
    errors++;
    if (errors < 20) $error("cycle %0d: %s", cycle, what);
  endtask

  function automatic logic [LANES-1:0] random_lanes();
    logic [LANES-1:0] value;
    for (int i = 0; i < LANES; i += 32) value[i+:32] = $urandom();
    return value;
  endfunction

  function automatic logic [K_MAX-1:0] random_word();
    logic [K_MAX-1:0] value;
    for (int i = 0; i < K_MAX; i += 32) value[i+:32] = $urandom();
    return value;
  endfunction

  function automatic job_t random_token();
    logic [JOB_W-1:0] raw;
    for (int i = 0; i < JOB_W; i++) raw[i] = 1'($urandom());
    return job_t'(raw);
  endfunction

  // ---------------------------------------------------------------------------
  // CRC reference, TS 38.212 section 5.1
  // ---------------------------------------------------------------------------
  // gCRC24A, gCRC24B and gCRC16 without their leading term
  localparam logic [23:0] GEN_24A = 24'b1000_0110_0100_1100_1111_1011;
  localparam logic [23:0] GEN_24B = 24'b1000_0000_0000_0000_0110_0011;
  localparam logic [23:0] GEN_16 = 24'b0000_0000_0001_0000_0010_0001;

  typedef enum int {
    INTENT_RANDOM,
    INTENT_GOOD,
    INTENT_CORRUPT
  } intent_e;

  function automatic int crc_length(input logic [1:0] crc_type);
    case (crc_type)
      CRC_NONE: return 0;
      CRC_16:   return 16;
      default:  return 24;
    endcase
  endfunction

  // Remainder of the first length bits, bit 0 first, times D^L modulo g
  function automatic logic [23:0] crc_remainder(input logic [K_MAX-1:0] word, input int length,
                                                input logic [1:0] crc_type);
    logic [23:0] value;
    logic [23:0] generator;
    logic        feedback;
    int          width;
    width     = crc_length(crc_type);
    generator = (crc_type == CRC_24A) ? GEN_24A : (crc_type == CRC_24B) ? GEN_24B : GEN_16;
    value     = '0;
    for (int i = 0; i < length; i++) begin
      feedback = value[width-1] ^ word[i];
      value    = value << 1;
      if (width == 16) value[23:16] = '0;
      if (feedback) value = value ^ generator;
    end
    return value;
  endfunction

  // The same bit-serial CRC continued from a given state
  function automatic logic [23:0] crc_advance(input logic [23:0] state,
                                              input logic [K_MAX-1:0] word, input int length,
                                              input logic [1:0] crc_type);
    logic [23:0] value;
    logic [23:0] generator;
    logic        feedback;
    int          width;
    width     = crc_length(crc_type);
    generator = (crc_type == CRC_24A) ? GEN_24A : GEN_16;
    value     = state;
    for (int i = 0; i < length; i++) begin
      feedback = value[width-1] ^ word[i];
      value    = value << 1;
      if (width == 16) value[23:16] = '0;
      if (feedback) value = value ^ generator;
    end
    return value;
  endfunction

  // Check values of the three polynomials over "123456789", most significant
  // bit of each byte first, so the reference does not share a slip with the unit.
  task automatic check_crc_reference();
    logic  [K_MAX-1:0] word;
    string             text;
    text = "123456789";
    word = '0;
    for (int c = 0; c < 9; c++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        word[8*c+bit_index] = text[c][7-bit_index];
      end
    end
    checks++;
    if (crc_remainder(
            word, 72, CRC_24A
        ) != 24'hCDE703 || crc_remainder(
            word, 72, CRC_24B
        ) != 24'h23EF52 || crc_remainder(
            word, 72, CRC_16
        ) != 24'h0031C3) begin
      fail("testbench: CRC reference misses its check values");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------
  typedef enum int {
    ROLE_ALONE,
    ROLE_FIRST,
    ROLE_SECOND
  } role_e;

  int                  zc_half       [$];
  int                  zc_full       [$];
  int                  job_count;
  int                  decoded_count;
  job_t                job_token     [int];
  logic    [K_MAX-1:0] job_word      [int];
  intent_e             job_intent    [int];
  role_e               job_role      [int];

  task automatic make_lifting_sizes();
    int base[8] = '{2, 3, 5, 7, 9, 11, 13, 15};
    foreach (base[i]) begin
      for (int zc = base[i]; zc <= ZC_MAX; zc *= 2) begin
        if (zc <= HALF_LANES) zc_half.push_back(zc);
        else zc_full.push_back(zc);
      end
    end
  endtask

  // the first decoded jobs take every CRC type with a good and a bad codeword
  function automatic int pick_zc(input bit half);
    int zc;
    do begin
      zc = half ? zc_half[$urandom_range(0, zc_half.size()-1)] :
          zc_full[$urandom_range(0, zc_full.size()-1)];
    end while (decoded_count < FORCED && zc < 8);
    return zc;
  endfunction

  function automatic int pick_kprime(input int k_full, input int min_k);
    int draw;
    draw = $urandom_range(0, 99);
    if (draw < 20) return k_full;
    if (draw < 40 && (k_full / 64) * 64 >= min_k) begin
      return 64 * $urandom_range((min_k + 63) / 64, k_full / 64);
    end
    if (draw < 55) return $urandom_range(min_k, (min_k + 80 < k_full) ? min_k + 80 : k_full);
    return $urandom_range(min_k, k_full);
  endfunction

  task automatic set_code(input int number, inout job_t token);
    logic [1:0] crc_type;
    intent_e intent;
    logic [K_MAX-1:0] word;
    logic [23:0] remainder;
    int k_full;
    int kprime;
    int length;
    int flip;
    logic [1:0] forced_crc[FORCED] = '{
        CRC_24A,
        CRC_24A,
        CRC_24B,
        CRC_24B,
        CRC_16,
        CRC_16,
        CRC_NONE
    };
    intent_e forced_intent[FORCED] = '{
        INTENT_GOOD,
        INTENT_CORRUPT,
        INTENT_GOOD,
        INTENT_CORRUPT,
        INTENT_GOOD,
        INTENT_CORRUPT,
        INTENT_RANDOM
    };

    k_full = (token.desc.bg ? KB_BG2 : KB_BG1) * int'(token.desc.zc);
    if (decoded_count < FORCED) begin
      crc_type = forced_crc[decoded_count];
      intent   = forced_intent[decoded_count];
    end else begin
      crc_type = 2'($urandom_range(0, 3));
      case ($urandom_range(
          0, 3
      ))
        0: intent = INTENT_RANDOM;
        1: intent = INTENT_CORRUPT;
        default: intent = INTENT_GOOD;
      endcase
      if (k_full < crc_length(crc_type) + 1) crc_type = CRC_NONE;
    end
    if (crc_type == CRC_NONE) intent = INTENT_RANDOM;
    decoded_count++;

    length = crc_length(crc_type);
    kprime = pick_kprime(k_full, length + 1);
    word   = random_word();
    if (intent != INTENT_RANDOM) begin
      remainder = crc_remainder(word, kprime - length, crc_type);
      for (int k = 0; k < length; k++) word[kprime-length+k] = remainder[length-1-k];
      if (intent == INTENT_CORRUPT) begin
        flip       = $urandom_range(0, kprime - 1);
        word[flip] = !word[flip];
      end
      remainder = crc_remainder(word, kprime, crc_type);
      checks++;
      if ((remainder == '0) != (intent == INTENT_GOOD)) fail("testbench: codeword not as drawn");
    end

    token.desc.crc_type = crc_type;
    token.kprime        = KP_W'(kprime);
    job_word[number]    = word;
    job_intent[number]  = intent;
  endtask

  // ---------------------------------------------------------------------------
  // Transport-block plans, TS 38.212 section 5.2.2
  // ---------------------------------------------------------------------------
  // Each context has a plan: a TB of C codeblocks with its codewords, and the
  // next codeblock to issue. Jobs are marked from the plans, mostly in order,
  // with abandoned TBs, orphans, codeblocks out of order and changed C or K'.
  typedef struct {
    bit         active;
    int         count;
    int         kprime;
    logic [1:0] crc_type;
    int         next;
  } plan_t;

  plan_t             plans                  [TB_CONTEXTS];
  logic  [K_MAX-1:0] plan_word              [TB_CONTEXTS] [TB_C_MAX];

  int                cov_out_of_order;
  int                cov_changed;
  int                cov_no_buffer_unmarked;

  function automatic int tb_crc_bits(input int count, input logic [1:0] crc_type);
    return (count > 1 || crc_type == CRC_24A) ? 24 : 16;
  endfunction

  function automatic int cb_crc_bits(input int count);
    return (count > 1) ? 24 : 0;
  endfunction

  // A codeword of C > 1 carries CRC24B after its part.
  function automatic logic [K_MAX-1:0] attach_cb_crc(input logic [K_MAX-1:0] word, input int part);
    logic [23:0] remainder;
    remainder = crc_remainder(word, part, CRC_24B);
    for (int k = 0; k < 24; k++) word[part+k] = remainder[23-k];
    return word;
  endfunction

  // Draws a TB whose codeblocks fit k_full, returns 0 when none fits.
  function automatic bit make_plan(input int context_index, input int k_full);
    plan_t             plan;
    bit                tb_bits   [$];
    int                part;
    int                bytes_min;
    int                bytes_max;
    int                payload;
    int                flip;
    logic  [     23:0] remainder;
    logic  [K_MAX-1:0] word;

    plan.count    = ($urandom_range(0, 9) < 3) ? 1 : $urandom_range(2, TB_C_MAX);
    plan.crc_type = (plan.count > 1) ? CRC_24B : ($urandom_range(0, 1) ? CRC_24A : CRC_16);
    bytes_min     = (tb_crc_bits(plan.count, plan.crc_type) + 8) / 8;
    bytes_max     = (k_full - cb_crc_bits(plan.count)) / 8;
    if (bytes_max < bytes_min) return 1'b0;
    if (bytes_max > bytes_min + TB_PART_BYTES_SPAN) bytes_max = bytes_min + TB_PART_BYTES_SPAN;
    // part length in bytes, its residue modulo 8 drawn first
    part = bytes_min + (($urandom_range(0, 7) - bytes_min) % 8 + 8) % 8;
    if (part > bytes_max) part = $urandom_range(bytes_min, bytes_max);
    else part += 8 * $urandom_range(0, (bytes_max - part) / 8);
    part        = 8 * part;
    plan.kprime = part + cb_crc_bits(plan.count);
    plan.next   = 0;
    plan.active = 1'b1;

    // payload and TB CRC, sometimes with one bit flipped after the CRC
    payload     = plan.count * part - tb_crc_bits(plan.count, plan.crc_type);
    word        = '0;
    for (int i = 0; i < payload; i++) tb_bits.push_back(1'($urandom()));
    remainder = '0;
    foreach (tb_bits[i]) begin
      word[0]   = tb_bits[i];
      remainder = crc_advance(remainder, word, 1, (plan.count > 1) ? CRC_24A : plan.crc_type);
    end
    for (int k = tb_crc_bits(plan.count, plan.crc_type) - 1; k >= 0; k--) begin
      tb_bits.push_back(remainder[k]);
    end
    if ($urandom_range(0, 2) == 0) begin
      flip          = $urandom_range(0, tb_bits.size() - 1);
      tb_bits[flip] = !tb_bits[flip];
    end

    // segmentation, then the codeblock CRC over each part
    for (int r = 0; r < plan.count; r++) begin
      word = random_word();
      for (int i = 0; i < part; i++) word[i] = tb_bits[r*part+i];
      if (plan.count > 1) word = attach_cb_crc(word, part);
      if ($urandom_range(0, 15) == 0) begin
        flip       = $urandom_range(0, plan.kprime - 1);
        word[flip] = !word[flip];
      end
      plan_word[context_index][r] = word;
    end
    plans[context_index] = plan;
    return 1'b1;
  endfunction

  // Marks a job from a context's plan. A job whose lifting size cannot hold
  // the plan's K' stays unmarked.
  task automatic mark_job(input int number, inout job_t token);
    int               context_index;
    int               k_full;
    int               draw;
    int               index;
    int               count;
    int               kprime;
    logic [      1:0] crc_type;
    logic [K_MAX-1:0] word;

    context_index = $urandom_range(0, TB_CONTEXTS - 1);
    k_full        = (token.desc.bg ? KB_BG2 : KB_BG1) * int'(token.desc.zc);
    draw          = $urandom_range(0, 99);
    if (plans[context_index].active && draw >= 3 && plans[context_index].kprime > k_full) return;
    if (!plans[context_index].active || draw < 3) begin
      if (!make_plan(context_index, k_full)) return;
      // an orphan starts a TB in its middle
      if (draw >= 3 && draw < 8 && plans[context_index].count > 1) begin
        plans[context_index].next = $urandom_range(1, plans[context_index].count - 1);
      end
      draw = 99;
    end

    index    = plans[context_index].next;
    count    = plans[context_index].count;
    kprime   = plans[context_index].kprime;
    crc_type = plans[context_index].crc_type;
    word     = plan_word[context_index][index];

    // codeblock out of order
    if (draw >= 8 && draw < 12 && count > 1) begin
      index = (index + 1 < count) ? index + 1 : index - 1;
      word  = plan_word[context_index][index];
      cov_out_of_order++;
    end else if (draw >= 12 && draw < 16 && count > 1) begin
      // C or K' changed in mid-TB, with a valid codeword of its own
      if ($urandom_range(0, 1) == 0 && count < TB_C_MAX) begin
        count++;
      end else if (kprime + 8 <= k_full) begin
        kprime += 8;
      end else begin
        kprime -= 8;
      end
      word = attach_cb_crc(random_word(), kprime - 24);
      cov_changed++;
    end
    plans[context_index].next = index + 1;
    if (index + 1 >= plans[context_index].count) plans[context_index].active = 1'b0;

    token.desc.tb_mark    = 1'b1;
    token.desc.tb_context = TB_CTX_W'(context_index);
    token.desc.cb_index   = CB_W'(index);
    token.desc.cb_count   = CB_W'(count);
    token.desc.crc_type   = crc_type;
    token.kprime          = KP_W'(kprime);
    job_word[number]      = word;
  endtask

  function automatic sides_t side_of(input int side);
    return (side == SIDE_UPPER) ? SIDES_UPPER : SIDES_LOWER;
  endfunction

  // A decoded job gets its code and status, a job without a packet a random
  // buffer, release bit and other status, which the unit must ignore.
  task automatic new_job(output int number, input bit decoded, input sides_t sides, input int zc,
                         input bit bg, input role_e role);
    job_t token;
    token  = random_token();
    number = job_count;
    job_count++;
    token.desc.job_id                                 = JOB_ID_W'(number);
    token.desc.zc                                     = ZC_W'(zc);
    token.desc.bg                                     = bg;
    token.sides                                       = sides;
    token.paired                                      = role != ROLE_ALONE;
    token.hd_valid                                    = decoded;
    token.status.flags[FL_CRC_FAIL]                   = 1'b0;
    token.status.flags[FL_TB_INCOMPLETE:FL_TB_CLOSED] = '0;
    token.desc.tb_mark                                = 1'b0;
    if (decoded) begin
      token.status.code = ST_DECODED;
      set_code(number, token);
    end else begin
      // NO_BUFFER never pairs
      case ($urandom_range(
          0, (role == ROLE_ALONE) ? 5 : 4
      ))
        0: token.status.code = ST_INVALID;
        1: token.status.code = ST_NO_DATA;
        2: token.status.code = ST_LENGTH_ERROR;
        3: token.status.code = ST_DEADLINE;
        4: token.status.code = ST_BANK_INVALID;
        default: token.status.code = ST_NO_BUFFER;
      endcase
    end

    // a stored job whose buffer was not usable, with one of its two flags
    if (token.status.code == ST_NO_BUFFER) begin
      token.desc.stored                  = 1'b1;
      token.status.flags[FL_ZERO_OLD]    = 1'b0;
      token.status.flags[FL_HDR_REJECT]  = 1'($urandom());
      token.status.flags[FL_READ_ERROR]  = !token.status.flags[FL_HDR_REJECT];
      token.status.flags[FL_WRITE_ERROR] = 1'b0;
    end
    if (decoded_count > FORCED && $urandom_range(0, 99) < (decoded ? TB_MARK_PERCENT : 30)) begin
      mark_job(number, token);
    end
    if (token.status.code == ST_NO_BUFFER && !token.desc.tb_mark) cov_no_buffer_unmarked++;
    job_token[number] = token;
    job_role[number]  = role;
  endtask

  // ---------------------------------------------------------------------------
  // Decoder program
  // ---------------------------------------------------------------------------
  // Each decode start becomes a list of cycles: a buffer claim, column writes,
  // idle cycles and hand-ons, which take no cycle of their own.
  typedef enum logic [1:0] {
    OP_IDLE,
    OP_CLAIM,
    OP_WRITE,
    OP_HANDON
  } op_kind_e;

  typedef struct packed {
    op_kind_e                 kind;
    sides_t                   sides;
    logic [COL_W-1:0]         col;
    logic [JOB_ID_W-1:0]      job;
    logic [LANES-1:0]         bits;
    sides_t                   trace_valid;
    logic [TRACE_INDEX_W-1:0] trace_index;
    trace_word_t [SIDES-1:0]  trace_word;
    sides_t                   trace_done;
  } op_t;

  op_t program_ops          [$];
  int  start_count;
  int  start_jobs           [$];
  int  handon_floor;

  // cover counts
  int  cov_nopkt;
  int  cov_full;
  int  cov_lower_alone;
  int  cov_upper_alone;
  int  cov_pair_lower_first;
  int  cov_pair_upper_first;
  int  cov_skip_first;
  int  cov_skip_second;
  int  cov_skip_both;
  int  cov_buffer           [2];
  int  cov_queue_two;
  int  cov_stream_held;
  int  cov_handoff_held;
  int  cov_crc_pass         [4];
  int  cov_crc_fail         [4];
  int  cov_partial_beat;
  int  cov_whole_beats;
  int  cov_reset_mid_packet;
  int  cov_write_beside;
  int  cov_write_other;
  int  cov_trail;
  int  cov_buffer_kept;

  task automatic add_idle(input int most);
    op_t op;
    op      = '0;
    op.kind = OP_IDLE;
    repeat ($urandom_range(0, most)) program_ops.push_back(op);
  endtask

  task automatic add_handon(input int number, input int trail);
    op_t op;
    int  position;
    op       = '0;
    op.kind  = OP_HANDON;
    op.job   = JOB_ID_W'(number);
    position = program_ops.size() - trail;
    if (position < handon_floor) position = handon_floor;
    if (position < program_ops.size()) cov_trail++;
    program_ops.insert(position, op);
    handon_floor = position + 1;
  endtask

  function automatic int draw_trail();
    return ($urandom_range(0, 3) == 0) ? $urandom_range(1, TRAIL_MAX) : 0;
  endfunction

  // A decoded job's final iteration writes its codeword bits into its lanes,
  // earlier iterations and every other lane carry random bits.
  function automatic logic [LANES-1:0] place_bits(input logic [LANES-1:0] bits, input int number,
                                                  input int col);
    job_t token;
    int   base;
    int   index;
    token = job_token[number];
    base  = (token.sides == SIDES_UPPER) ? HALF_LANES : 0;
    for (int lane = 0; lane < int'(token.desc.zc); lane++) begin
      index = col * int'(token.desc.zc) + lane;
      if (index < int'(token.kprime)) bits[base+lane] = job_word[number][index];
    end
    return bits;
  endfunction

  task automatic add_iterations(input int jobs[], input int iters[], input int kb);
    int  most;
    int  order[$];
    int  swap;
    int  pick;
    op_t op;
    most = 0;
    foreach (iters[j]) if (iters[j] > most) most = iters[j];
    for (int iter = 1; iter <= most; iter++) begin
      order.delete();
      for (int col = 0; col < kb; col++) order.push_back(col);
      for (int i = kb - 1; i > 0; i--) begin
        pick        = $urandom_range(0, i);
        swap        = order[i];
        order[i]    = order[pick];
        order[pick] = swap;
      end
      foreach (order[i]) begin
        op      = '0;
        op.kind = OP_WRITE;
        op.col  = COL_W'(order[i]);
        op.bits = random_lanes();
        foreach (jobs[j]) begin
          if (iters[j] >= iter) op.sides |= job_token[jobs[j]].sides;
          if (iters[j] == iter) op.bits = place_bits(op.bits, jobs[j], order[i]);
        end
        program_ops.push_back(op);
        if ($urandom_range(0, 3) == 0) add_idle(3);
      end

      // hand-ons in job order: the first job at its finish, the second at its
      // own finish or right after the first if it finished earlier
      if (jobs.size() == 1) begin
        if (iters[0] == iter) add_handon(jobs[0], draw_trail());
      end else begin
        if (iters[0] == iter) begin
          add_handon(jobs[0], draw_trail());
          if (iters[1] <= iter) add_handon(jobs[1], 0);
        end else if (iters[1] == iter && iters[0] < iter) begin
          add_handon(jobs[1], draw_trail());
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Trace slot writes of a decode start
  // ---------------------------------------------------------------------------
  // An upper half job keeps its trace in the upper slot of its buffer, a full
  // or lower half job in the lower slot.
  function automatic int slot_side(input sides_t sides);
    return (sides == SIDES_UPPER) ? SIDE_UPPER : SIDE_LOWER;
  endfunction

  function automatic int draw_trace_iters();
    int draw;
    draw = $urandom_range(0, 3);
    if (draw < 2) return $urandom_range(1, 4);
    if (draw == 2) return $urandom_range(1, TRACE_WORDS);
    return $urandom_range(TRACE_WORDS - 4, TRACE_WORDS);
  endfunction

  function automatic trace_word_t draw_trace_word();
    return ($urandom_range(0, 2) == 0) ? '0 : trace_word_t'($urandom());
  endfunction

  // A late trace_done past the end of its start's program waits in a list,
  // and runs on beside the next program, whose claim avoids its buffer.
  typedef struct {
    int     delay;
    bit     buffer;
    sides_t sides;
  } late_done_t;

  late_done_t late_dones[$];
  late_done_t trailing  [$];

  // Each job of the start gets its iteration count and a word per iteration,
  // written a few times with running values and the final value last. The
  // writes are spread in order over the cycles after the claim, and each
  // job's trace_done follows its last write at once or late. With
  // iteration-level termination NOT_CONFIRMED follows the last word.
  task automatic add_traces(input int jobs[]);
    op_t         entries     [    $];
    op_t         entry;
    int          writes_index[SIDES] [$];
    trace_word_t writes_word [SIDES] [$];
    int          cycles      [    $];
    int          last_cycle  [SIDES];
    bit          claimed;
    int          side;
    int          iters;
    int          chosen;
    int          position;
    int          rewrites;
    int          draw;
    bit          together;
    trace_word_t last_word;
    job_t        token;

    foreach (jobs[j]) begin
      token = job_token[jobs[j]];
      side  = slot_side(token.sides);
      iters = draw_trace_iters();
      for (int w = 0; w < iters; w++) begin
        rewrites = $urandom_range(0, 2);
        repeat (rewrites) begin
          writes_index[side].push_back(w);
          writes_word[side].push_back(trace_word_t'($urandom()));
        end
        last_word = draw_trace_word();
        writes_index[side].push_back(w);
        writes_word[side].push_back(last_word);
      end
      token.iters = ITER_W'(iters);
      if (!(token.desc.et_enable && token.desc.et_layer)) begin
        token.status.flags[FL_NOT_CONFIRMED] = last_word != '0;
      end
      job_token[jobs[j]] = token;
    end

    // one write a cycle, both sides together only at the same index
    while (writes_index[SIDE_LOWER].size() != 0 || writes_index[SIDE_UPPER].size() != 0) begin
      entry      = '0;
      entry.kind = OP_IDLE;
      together   = 1'($urandom());
      if (writes_index[SIDE_LOWER].size() != 0 && writes_index[SIDE_UPPER].size() != 0
          && writes_index[SIDE_LOWER][0] == writes_index[SIDE_UPPER][0] && together) begin
        entry.trace_valid = SIDES_FULL;
      end else if (writes_index[SIDE_UPPER].size() == 0) begin
        entry.trace_valid = SIDES_LOWER;
      end else if (writes_index[SIDE_LOWER].size() == 0) begin
        entry.trace_valid = SIDES_UPPER;
      end else begin
        entry.trace_valid = $urandom_range(0, 1) ? SIDES_UPPER : SIDES_LOWER;
      end
      for (int s = 0; s < SIDES; s++) begin
        if (entry.trace_valid[s]) begin
          entry.trace_index   = TRACE_INDEX_W'(writes_index[s].pop_front());
          entry.trace_word[s] = writes_word[s].pop_front();
        end
      end
      entries.push_back(entry);
    end

    // cycles of the program after its claim, with idle cycles added as needed
    claimed = 1'b0;
    foreach (program_ops[i]) begin
      if (claimed && (program_ops[i].kind == OP_WRITE || program_ops[i].kind == OP_IDLE)) begin
        cycles.push_back(i);
      end
      if (program_ops[i].kind == OP_CLAIM) claimed = 1'b1;
    end
    entry = '0;
    entry.kind = OP_IDLE;
    while (cycles.size() < entries.size()) begin
      program_ops.push_back(entry);
      cycles.push_back(program_ops.size() - 1);
    end

    // the writes on cycles drawn in order
    chosen = 0;
    foreach (cycles[i]) begin
      draw = $urandom_range(1, cycles.size() - i);
      if (chosen < entries.size() && draw <= entries.size() - chosen) begin
        position                          = cycles[i];
        program_ops[position].trace_valid = entries[chosen].trace_valid;
        program_ops[position].trace_index = entries[chosen].trace_index;
        program_ops[position].trace_word  = entries[chosen].trace_word;
        for (int s = 0; s < SIDES; s++) begin
          if (entries[chosen].trace_valid[s]) last_cycle[s] = i;
        end
        chosen++;
      end
    end

    foreach (jobs[j]) begin
      side = slot_side(job_token[jobs[j]].sides);
      position = last_cycle[side];
      if ($urandom_range(0, 99) < TRACE_LATE_PERCENT) begin
        position += $urandom_range(TRACE_LATE_MIN, TRACE_LATE_MAX);
      end else begin
        position += $urandom_range(0, TRACE_LATENCY - 1);
      end
      if (position < cycles.size()) begin
        program_ops[cycles[position]].trace_done[side] = 1'b1;
      end else begin
        late_dones.push_back('{position - cycles.size() + 1, 1'b0, side_of(side)});
      end
    end
  endtask

  task automatic build_start();
    int   draw;
    int   first;
    int   second;
    int   side;
    int   zc;
    bit   bg;
    bit   skip_first;
    bit   skip_second;
    int   jobs        [];
    int   iters       [];
    op_t  op;
    job_t token;

    start_count++;
    start_jobs.delete();
    program_ops.delete();
    handon_floor = 0;
    add_idle(3);
    bg   = 1'($urandom());
    draw = $urandom_range(0, 99);

    // a job without hard decisions
    if (draw < 16) begin
      new_job(first, 1'b0, sides_t'($urandom()), pick_zc($urandom_range(0, 1)), bg, ROLE_ALONE);
      add_handon(first, 0);
      cov_nopkt++;
      return;
    end

    op      = '0;
    op.kind = OP_CLAIM;

    // a full job or a half job alone
    if (draw < 56) begin
      if (draw < 30) begin
        new_job(first, 1'b1, SIDES_FULL, pick_zc(1'b0), bg, ROLE_ALONE);
      end else begin
        new_job(first, 1'b1, side_of($urandom_range(0, 1)), pick_zc(1'b1), bg, ROLE_ALONE);
      end
      token            = job_token[first];
      token.hd_release = 1'b1;
      job_token[first] = token;
      start_jobs.push_back(first);
      program_ops.push_back(op);
      handon_floor = program_ops.size();
      jobs         = '{first};
      iters        = '{$urandom_range(1, 3)};
      add_iterations(jobs, iters, bg ? KB_BG2 : KB_BG1);
      add_traces(jobs);
      return;
    end

    // a pair on opposite sides, either job possibly skipped
    side = $urandom_range(0, 1);
    zc = pick_zc(1'b1);
    draw = $urandom_range(0, 99);
    skip_first = draw >= 50 && draw < 67 || draw >= 84;
    skip_second = draw >= 67;
    new_job(first, !skip_first, side_of(side), zc, bg, ROLE_FIRST);
    new_job(second, !skip_second, side_of(1 - side), zc, bg, ROLE_SECOND);
    token = job_token[first];
    if (!skip_first) token.hd_release = skip_second;
    job_token[first] = token;
    token            = job_token[second];
    if (!skip_second) token.hd_release = 1'b1;
    job_token[second] = token;

    if (skip_first && skip_second) begin
      cov_skip_both++;
      add_handon(first, 0);
      add_handon(second, 0);
      return;
    end
    if (!skip_first) start_jobs.push_back(first);
    if (!skip_second) start_jobs.push_back(second);
    program_ops.push_back(op);
    handon_floor = program_ops.size();
    if (skip_first) begin
      cov_skip_first++;
      add_handon(first, 0);
      jobs  = '{second};
      iters = '{$urandom_range(1, 3)};
    end else if (skip_second) begin
      cov_skip_second++;
      jobs  = '{first};
      iters = '{$urandom_range(1, 3)};
    end else begin
      jobs  = '{first, second};
      iters = '{$urandom_range(1, 3), $urandom_range(1, 3)};
      // the first job often stops early, so its packet leaves during the second
      if ($urandom_range(0, 1) == 0) iters = '{1, 3};
    end
    add_iterations(jobs, iters, bg ? KB_BG2 : KB_BG1);
    if (skip_second) add_handon(second, 0);
    add_traces(jobs);
  endtask

  // ---------------------------------------------------------------------------
  // Reference model, updated at every clock edge
  // ---------------------------------------------------------------------------
  job_t       expect_queue[$];
  int         sent;
  logic [1:0] held;
  int         pushes;
  bit         in_reset;
  int         stalled;

  function automatic job_t expected_token(input job_t token);
    job_t result;
    int   number;
    result = token;
    number = int'(token.desc.job_id);
    if (token.hd_valid && token.desc.crc_type != CRC_NONE && crc_remainder(
            job_word[number], int'(token.kprime), token.desc.crc_type
        ) != '0) begin
      result.status.flags[FL_CRC_FAIL] = 1'b1;
    end
    return result;
  endfunction

  function automatic bit marked(input job_t token);
    return token.desc.tb_mark && token.status.code != ST_INVALID;
  endfunction

  // bits sent: the share of a marked job, all K' bits otherwise
  function automatic int sent_bits_of(input job_t token);
    int count;
    int share;
    if (!marked(token)) return int'(token.kprime);
    count = int'(token.desc.cb_count);
    share = int'(token.kprime) - cb_crc_bits(count);
    if (int'(token.desc.cb_index) == count - 1) begin
      share -= tb_crc_bits(count, token.desc.crc_type);
    end
    return share;
  endfunction

  function automatic int beats_of(input job_t token);
    return (sent_bits_of(token) + OUT_DATA_W - 1) / OUT_DATA_W;
  endfunction

  // ---------------------------------------------------------------------------
  // Trace slots, and the words and timing of each hand-on
  // ---------------------------------------------------------------------------
  // The slots keep their words through a reset. A word not written since the
  // run began is unknown and is not compared.
  trace_word_t model_slot           [2]   [SIDES] [TRACE_WORDS];
  bit          model_known          [2]   [SIDES] [TRACE_WORDS];
  bit          model_settled        [2]   [SIDES];
  int          done_cycle           [2]   [SIDES];
  bit          job_stale            [int];
  int          last_beat_cycle;
  bit          head_offered;

  int          cov_slot_write       [2]   [SIDES];
  int          cov_both_sides;
  int          cov_done_at_write;
  int          cov_done_beside_next;
  int          cov_trace_sides      [4];
  int          cov_mask_iters;
  int          cov_mask_code;
  int          cov_settle_wait;
  int          cov_claim_cleared;
  int          cov_untraced_early;
  int          cov_not_confirmed    [2];
  int          unknown_words;

  function automatic bit traced(input job_t token);
    return token.desc.trace && token.status.code == ST_DECODED;
  endfunction

  // a traced decode whose packet has left waits for its slot to settle
  function automatic bit trace_wait();
    job_t head;
    int   side;
    if (expect_queue.size() == 0) return 1'b0;
    head = expect_queue[0];
    side = slot_side(head.sides);
    if (!traced(head) || !head.hd_valid || sent != beats_of(head)) return 1'b0;
    return !model_settled[head.hd_buf][side];
  endfunction

  // Words of the head's slot side, word i - 1 zero past iters and every word
  // zero without a decode.
  task automatic check_trace(input job_t head);
    trace_word_t expected;
    int          number;
    int          b;
    int          side;
    bit          compared;
    bit          masked;
    number   = int'(head.desc.job_id);
    b        = int'(head.hd_buf);
    side     = slot_side(head.sides);
    compared = 1'b0;
    masked   = 1'b0;
    for (int w = 0; w < TRACE_WORDS; w++) begin
      if (head.status.code == ST_DECODED && w < int'(head.iters)) begin
        if (!model_known[b][side][w]) begin
          unknown_words++;
          continue;
        end
        expected = model_slot[b][side][w];
        compared = 1'b1;
      end else begin
        expected = '0;
        if (!model_known[b][side][w] || model_slot[b][side][w] != '0) masked = 1'b1;
      end
      checks++;
      if (trace_out.words[w] !== expected) begin
        fail($sformatf(
             "job %0d trace word %0d: %h, expected %h (slot %0d side %0d, %0d iterations)",
             number,
             w,
             trace_out.words[w],
             expected,
             b,
             side,
             head.iters
             ));
      end
    end
    if (head_offered) return;
    if (head.status.code == ST_DECODED && compared) cov_trace_sides[head.sides]++;
    if (head.status.code == ST_DECODED && masked) cov_mask_iters++;
    if (head.status.code != ST_DECODED && masked) cov_mask_code++;
  endtask

  // An untraced job is handed on in the cycle after its last beat, a traced
  // decode no earlier than the cycle after trace_done settled its slot.
  task automatic check_handon_time(input job_t head);
    int number;
    int b;
    int side;
    int latest;
    if (head_offered || !head.hd_valid) return;
    number = int'(head.desc.job_id);
    b      = int'(head.hd_buf);
    side   = slot_side(head.sides);
    checks++;
    if (!traced(head)) begin
      if (cycle != last_beat_cycle + 1) begin
        fail($sformatf(
             "untraced job %0d handed on %0d cycles after its last beat",
             number,
             cycle - last_beat_cycle
             ));
      end
      if (head.status.code == ST_DECODED && !model_settled[b][side]) cov_untraced_early++;
    end else if (!model_settled[b][side]) begin
      fail($sformatf("traced job %0d handed on before trace_done of its slot", number));
    end else begin
      latest = (done_cycle[b][side] + 2 > last_beat_cycle + 1) ? done_cycle[b][side] + 2 :
          last_beat_cycle + 1;
      if (cycle > latest) begin
        fail($sformatf(
             "traced job %0d handed on %0d cycles after its slot settled and its packet left",
             number,
             cycle - latest + 1
             ));
      end
      if (done_cycle[b][side] >= last_beat_cycle) begin
        cov_settle_wait++;
        if (job_stale.exists(number) && job_stale[number]) cov_claim_cleared++;
      end
    end
    if (head.status.code == ST_DECODED && model_settled[b][side]
        && !(head.desc.et_enable && head.desc.et_layer)) begin
      cov_not_confirmed[head.status.flags[FL_NOT_CONFIRMED]]++;
    end
  endtask

  // slot writes and flags at this edge, after the hand-on checks
  task automatic update_slots();
    int b;
    if (hd.claim) begin
      foreach (model_settled[c, s]) if (c == int'(hd.claim_buf)) model_settled[c][s] = 1'b0;
    end
    b = int'(hd.trace_buf);
    if (hd.trace_valid == SIDES_FULL) cov_both_sides++;
    for (int s = 0; s < SIDES; s++) begin
      if (hd.trace_valid[s]) begin
        if (model_settled[b][s]) fail("testbench: trace write into a settled slot");
        model_slot[b][s][hd.trace_index]  = hd.trace_word[s];
        model_known[b][s][hd.trace_index] = 1'b1;
        cov_slot_write[b][s]++;
      end
      if (hd.trace_done[s]) begin
        if (hd.trace_valid[s]) cov_done_at_write++;
        model_settled[b][s] = 1'b1;
        done_cycle[b][s]    = cycle;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Transport-block contexts, stepped in job order as each job reaches the head
  // ---------------------------------------------------------------------------
  typedef struct {
    bit          open;
    int          next;
    int          count;
    int          kprime;
    logic [23:0] crc;
    bit          incomplete;
    bit          cb_failed;
  } tb_context_t;

  tb_context_t model_ctx               [TB_CONTEXTS];
  bit          head_stepped;

  int          cov_tb_good_single      [          4];
  int          cov_tb_good_multi;
  int          cov_tb_crc_fail;
  int          cov_tb_fail_good_cb;
  int          cov_tb_abandon;
  int          cov_tb_orphan;
  int          cov_tb_mismatch;
  int          cov_tb_not_decoded      [          8];
  int          cov_tb_invalid;
  int          cov_tb_no_buffer_closes;
  int          cov_tb_share_mod        [          8];
  int          cov_tb_end_byte         [          8];
  int          cov_tb_all_open;
  int          cov_tb_reset_open;

  function automatic int open_contexts();
    int open;
    open = 0;
    foreach (model_ctx[c]) open += model_ctx[c].open;
    return open;
  endfunction

  function automatic logic [FLAGS_W-1:0] tb_step(input job_t token);
    logic        [FLAGS_W-1:0] flags;
    tb_context_t               state;
    int                        c;
    int                        index;
    int                        count;
    int                        kprime;
    int                        part;
    int                        number;
    logic        [        1:0] tb_crc;

    flags = '0;
    if (!marked(token)) begin
      if (token.desc.tb_mark) cov_tb_invalid += open_contexts() != 0;
      return flags;
    end
    c      = int'(token.desc.tb_context);
    index  = int'(token.desc.cb_index);
    count  = int'(token.desc.cb_count);
    kprime = int'(token.kprime);
    number = int'(token.desc.job_id);
    part   = kprime - cb_crc_bits(count);
    tb_crc = (count > 1) ? CRC_24A : token.desc.crc_type;
    state  = model_ctx[c];
    if (open_contexts() == TB_CONTEXTS) cov_tb_all_open++;

    if (index == 0) begin
      if (state.open) begin
        flags[FL_TB_INCOMPLETE] = 1'b1;
        cov_tb_abandon++;
      end
      state = '{1'b1, 0, count, kprime, 24'd0, 1'b0, 1'b0};
    end else begin
      if (!state.open) begin
        state.open       = 1'b1;
        state.incomplete = 1'b1;
        cov_tb_orphan++;
      end else if (index != state.next || count != state.count || kprime != state.kprime) begin
        state.incomplete = 1'b1;
        cov_tb_mismatch++;
      end
      state.count  = count;
      state.kprime = kprime;
    end

    if (token.status.code == ST_DECODED) begin
      state.crc = crc_advance(state.crc, job_word[number], part, tb_crc);
      if (token.desc.crc_type != CRC_NONE && crc_remainder(
              job_word[number], kprime, token.desc.crc_type
          ) != '0) begin
        state.cb_failed = 1'b1;
      end
      if (count > 1) cov_tb_share_mod[(sent_bits_of(token)/8)%8]++;
    end else begin
      state.incomplete = 1'b1;
      cov_tb_not_decoded[token.status.code]++;
      if (token.status.code == ST_NO_BUFFER && index == count - 1) cov_tb_no_buffer_closes++;
    end
    state.next = index + 1;

    if (index == count - 1) begin
      flags[FL_TB_CLOSED] = 1'b1;
      if (state.incomplete) begin
        flags[FL_TB_INCOMPLETE] = 1'b1;
      end else if (state.crc != '0) begin
        flags[FL_TB_CRC_FAIL] = 1'b1;
        cov_tb_crc_fail++;
        if (!state.cb_failed) cov_tb_fail_good_cb++;
      end else if (count == 1) begin
        cov_tb_good_single[token.desc.crc_type]++;
      end else begin
        cov_tb_good_multi++;
      end
      if (!state.incomplete && count > 1) cov_tb_end_byte[(part/8+7)%8]++;
      state.open = 1'b0;
    end
    model_ctx[c] = state;
    return flags;
  endfunction

  // the head job's TB flags, once it is the oldest job held
  task automatic step_head();
    job_t head;
    if (expect_queue.size() == 0 || head_stepped) return;
    head              = expect_queue[0];
    head.status.flags = head.status.flags | tb_step(head);
    expect_queue[0]   = head;
    head_stepped      = 1'b1;
  endtask

  function automatic bit mid_packet();
    return expect_queue.size() != 0 && expect_queue[0].hd_valid && sent > 0 &&
        sent < beats_of(expect_queue[0]);
  endfunction

  task automatic check_beat(input job_t head);
    logic [OUT_DATA_W-1:0] data;
    logic [OUT_USER_W-1:0] user;
    logic                  last;
    int                    number;
    int                    index;
    number = int'(head.desc.job_id);
    for (int i = 0; i < OUT_DATA_W; i++) begin
      index   = sent * OUT_DATA_W + i;
      data[i] = (index < sent_bits_of(head)) ? job_word[number][index] : 1'b0;
    end
    last = sent == beats_of(head) - 1;
    user = {last ? head.status : status_t'('0), head.desc.job_id};
    checks++;
    if (m_hd_tdata !== data) begin
      fail($sformatf("job %0d beat %0d: data %h, expected %h", number, sent, m_hd_tdata, data));
    end
    if (m_hd_tlast !== last) begin
      fail($sformatf("job %0d beat %0d of %0d: TLAST %b", number, sent, beats_of(head), m_hd_tlast
           ));
    end
    if (m_hd_tuser !== user) begin
      fail($sformatf("job %0d beat %0d: TUSER %h, expected %h", number, sent, m_hd_tuser, user));
    end
  endtask

  task automatic count_handoff(input job_t head);
    int number;
    number = int'(head.desc.job_id);
    if (!head.hd_valid) return;
    cov_buffer[head.hd_buf]++;
    if (head.desc.crc_type != CRC_NONE && head.status.flags[FL_CRC_FAIL]) begin
      cov_crc_fail[head.desc.crc_type]++;
    end else begin
      cov_crc_pass[head.desc.crc_type]++;
    end
    if (head.kprime % OUT_DATA_W != 0) cov_partial_beat++;
    else cov_whole_beats++;
    if (!head.hd_release) cov_buffer_kept++;
    if (job_role[number] == ROLE_ALONE) begin
      if (head.sides == SIDES_FULL) cov_full++;
      else if (head.sides == SIDES_LOWER) cov_lower_alone++;
      else cov_upper_alone++;
    end else if (job_role[number] == ROLE_FIRST) begin
      if (head.sides == SIDES_LOWER) cov_pair_lower_first++;
      else cov_pair_upper_first++;
    end
  endtask

  task automatic monitor_step();
    job_t head;
    int   sent_before;

    checks++;
    if (hd.free !== ~held) fail($sformatf("hd.free %b, expected %b", hd.free, ~held));
    if (busy !== (expect_queue.size() != 0 || m_hd_tvalid === 1'b1)) begin
      fail($sformatf("busy %b with %0d jobs held", busy, expect_queue.size()));
    end
    if (job_in.ready !== (expect_queue.size() < 2)) begin
      fail($sformatf("job_in.ready %b with %0d jobs held", job_in.ready, expect_queue.size()));
    end
    if (expect_queue.size() == 2) cov_queue_two++;
    step_head();

    // A held job must reach the stream or the hand-off within a bounded time.
    if (expect_queue.size() != 0 && m_hd_tvalid !== 1'b1 && job_out.valid !== 1'b1
        && !trace_wait()) begin
      stalled++;
    end else stalled = 0;
    if (stalled == STALL_LIMIT) begin
      fail($sformatf(
           "job %0d held %0d cycles with neither a beat nor a hand-off",
           expect_queue[0].desc.job_id,
           STALL_LIMIT
           ));
    end

    // stream
    sent_before = sent;
    if (m_hd_tvalid === 1'b1) begin
      if (expect_queue.size() == 0 || !expect_queue[0].hd_valid || sent >= beats_of(
              expect_queue[0]
          )) begin
        fail($sformatf("beat of job %0d while no packet is due", m_hd_tuser[JOB_ID_W-1:0]));
      end else begin
        head = expect_queue[0];
        check_beat(head);
        if (m_hd_tready) begin
          sent++;
          if (sent == beats_of(head)) last_beat_cycle = cycle;
          if (hd.valid != '0 && hd.buf_sel == head.hd_buf) cov_write_beside++;
          if (hd.valid != '0 && hd.buf_sel != head.hd_buf) cov_write_other++;
        end else begin
          cov_stream_held++;
        end
      end
    end else if (m_hd_tvalid !== 1'b0) begin
      fail("m_hd_tvalid unknown");
    end

    // hand-off, only after the last beat has been taken
    if (job_out.valid === 1'b1) begin
      if (expect_queue.size() == 0) begin
        fail($sformatf("job %0d handed on while none is held", job_out.job.desc.job_id));
      end else begin
        head = expect_queue[0];
        checks++;
        if (head.hd_valid && sent_before != beats_of(head)) begin
          fail($sformatf(
               "job %0d handed on after %0d of %0d beats",
               head.desc.job_id,
               sent_before,
               beats_of(
                   head
               )
               ));
        end
        check_trace(head);
        check_handon_time(head);
        head_offered = 1'b1;
        if (job_out.job !== head) begin
          fail($sformatf(
               "job %0d handed on as job %0d, status %h, expected status %h",
               head.desc.job_id,
               job_out.job.desc.job_id,
               job_out.job.status,
               head.status
               ));
        end
        if (job_out.ready) begin
          void'(expect_queue.pop_front());
          sent         = 0;
          head_stepped = 1'b0;
          head_offered = 1'b0;
          if (head.hd_valid && head.hd_release) held[head.hd_buf] = 1'b0;
          count_handoff(head);
        end else begin
          cov_handoff_held++;
        end
      end
    end else if (job_out.valid !== 1'b0) begin
      fail("job_out.valid unknown");
    end

    // claim and token entry
    if (hd.claim) begin
      if (held[hd.claim_buf]) fail("testbench: claim of a held buffer");
      held[hd.claim_buf] = 1'b1;
    end
    if (job_in.valid && job_in.ready === 1'b1) begin
      expect_queue.push_back(expected_token(job_in.job));
      pushes++;
    end
    update_slots();
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (in_reset) begin
        checks++;
        if (m_hd_tvalid !== 1'b0) fail("m_hd_tvalid in reset");
        if (job_in.ready !== 1'b0) fail("job_in.ready in reset");
        if (job_out.valid !== 1'b0) fail("job_out.valid in reset");
        if (hd.free !== 2'b11) fail($sformatf("hd.free %b in reset", hd.free));
      end else if (mid_packet()) begin
        cov_reset_mid_packet++;
      end
      if (!in_reset && open_contexts() != 0) cov_tb_reset_open++;
      foreach (model_ctx[c]) model_ctx[c].open = 1'b0;
      head_stepped = 1'b0;
      head_offered = 1'b0;
      foreach (model_settled[c, s]) model_settled[c][s] = 1'b0;
      in_reset = 1'b1;
      expect_queue.delete();
      sent    = 0;
      held    = '0;
      pushes  = 0;
      stalled = 0;
    end else begin
      in_reset = 1'b0;
      monitor_step();
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers, changing inputs at the falling edge
  // ---------------------------------------------------------------------------
  job_t handon_queue [$];
  int   handed;
  bit   offered;
  int   offer_delay;
  bit   current_buf;
  int   reset_left;
  int   resets;
  int   stream_mode;
  int   stream_left;
  int   handoff_mode;
  int   handoff_left;

  task automatic drop_decoder();
    program_ops.delete();
    late_dones.delete();
    trailing.delete();
    handon_queue.delete();
    handed       = 0;
    offered      = 1'b0;
    offer_delay  = 0;
    job_in.valid = 1'b0;
  endtask

  // ready patterns that change every few hundred cycles
  function automatic logic ready_of(input int mode);
    case (mode)
      0: return 1'b1;
      1: return 1'($urandom());
      2: return $urandom_range(0, 7) == 0;
      default: return 1'b0;
    endcase
  endfunction

  task automatic drive_sinks();
    if (stream_left == 0) begin
      stream_mode = $urandom_range(0, 3);
      stream_left = (stream_mode == 3) ? $urandom_range(5, 60) : $urandom_range(20, 300);
    end
    stream_left--;
    if (handoff_left == 0) begin
      handoff_mode = $urandom_range(0, 3);
      handoff_left = (handoff_mode == 3) ? $urandom_range(5, 80) : $urandom_range(20, 300);
    end
    handoff_left--;
    m_hd_tready   = ready_of(stream_mode);
    job_out.ready = ready_of(handoff_mode);
  endtask

  // Resets fall in mid-packet, spread over the run.
  function automatic bit reset_due();
    return resets < RESETS && start_count >= (resets + 1) * STARTS / (RESETS + 1) && mid_packet()
        && $urandom_range(0, 3) == 0;
  endfunction

  // trace signals of one program cycle
  task automatic drive_trace(input op_t op);
    if (op.kind == OP_HANDON) return;
    if (op.trace_valid != SIDES_NONE || op.trace_done != SIDES_NONE) hd.trace_buf = current_buf;
    hd.trace_valid = op.trace_valid;
    if (op.trace_valid != SIDES_NONE) begin
      hd.trace_index = op.trace_index;
      hd.trace_word  = op.trace_word;
    end
    hd.trace_done = op.trace_done;
  endtask

  // Trailing trace_done pulses of the last start, on cycles that the
  // program leaves free of trace writes
  task automatic drive_trailing();
    bit busy_trace;
    busy_trace = hd.trace_valid != SIDES_NONE || hd.trace_done != SIDES_NONE;
    for (int i = 0; i < trailing.size(); i++) begin
      if (trailing[i].delay == 0 && !busy_trace) begin
        hd.trace_buf  = trailing[i].buffer;
        hd.trace_done = trailing[i].sides;
        if (trailing[i].buffer != current_buf) cov_done_beside_next++;
        trailing.delete(i);
        break;
      end
    end
    foreach (trailing[i]) begin
      if (trailing[i].delay > 0) trailing[i].delay--;
    end
  endtask

  task automatic drive();
    int     pick;
    sides_t open;
    drive_sinks();
    hd.claim       = 1'b0;
    hd.claim_buf   = 1'($urandom());
    hd.valid       = '0;
    hd.buf_sel     = 1'($urandom());
    hd.col         = COL_W'($urandom_range(0, KB_MAX - 1));
    hd.bits        = random_lanes();
    hd.trace_valid = SIDES_NONE;
    hd.trace_buf   = 1'($urandom());
    hd.trace_index = TRACE_INDEX_W'($urandom());
    hd.trace_word  = {$urandom(), $urandom()};
    hd.trace_done  = SIDES_NONE;

    if (reset_left > 0) begin
      reset_left--;
      rst_n = 1'b0;
      drop_decoder();
      return;
    end
    rst_n = 1'b1;
    if (reset_due()) begin
      resets++;
      reset_left = $urandom_range(1, 3);
      rst_n      = 1'b0;
      drop_decoder();
      return;
    end

    // retire the token taken at the last edge
    if (pushes > handed) begin
      void'(handon_queue.pop_front());
      handed++;
      offered     = 1'b0;
      offer_delay = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 6) : 0;
    end

    // decoder program
    if (program_ops.size() == 0 && start_count < STARTS) build_start();
    while (program_ops.size() != 0 && program_ops[0].kind == OP_HANDON) begin
      handon_queue.push_back(job_token[int'(program_ops[0].job)]);
      void'(program_ops.pop_front());
    end
    if (program_ops.size() != 0) begin
      case (program_ops[0].kind)
        OP_CLAIM: begin
          open = hd.free;
          foreach (trailing[i]) open[trailing[i].buffer] = 1'b0;
          if (open != 2'b00) begin
            pick         = (open == 2'b11) ? $urandom_range(0, 1) : open[1];
            hd.claim     = 1'b1;
            hd.claim_buf = 1'(pick);
            current_buf  = 1'(pick);
            foreach (start_jobs[i]) begin
              job_token[start_jobs[i]].hd_buf = 1'(pick);
              job_stale[start_jobs[i]] =
                  model_settled[pick][slot_side(job_token[start_jobs[i]].sides)];
            end
            void'(program_ops.pop_front());
          end
        end
        OP_WRITE: begin
          hd.valid   = program_ops[0].sides;
          hd.buf_sel = current_buf;
          hd.col     = program_ops[0].col;
          hd.bits    = program_ops[0].bits;
          drive_trace(program_ops.pop_front());
        end
        default: drive_trace(program_ops.pop_front());
      endcase
    end
    if (program_ops.size() == 0) begin
      foreach (late_dones[i]) begin
        late_dones[i].buffer = current_buf;
        trailing.push_back(late_dones[i]);
      end
      late_dones.delete();
    end
    drive_trailing();

    // hand-on, held until taken
    job_in.valid = 1'b0;
    if (handon_queue.size() != 0) begin
      if (!offered && offer_delay > 0) begin
        offer_delay--;
      end else begin
        offered      = 1'b1;
        job_in.valid = 1'b1;
        job_in.job   = handon_queue[0];
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    hd.claim       = 1'b0;
    hd.claim_buf   = 1'b0;
    hd.valid       = '0;
    hd.buf_sel     = 1'b0;
    hd.col         = '0;
    hd.bits        = '0;
    hd.trace_valid = SIDES_NONE;
    hd.trace_buf   = 1'b0;
    hd.trace_index = '0;
    hd.trace_word  = '0;
    hd.trace_done  = SIDES_NONE;
    job_in.valid   = 1'b0;
    job_in.job     = '0;
    job_out.ready  = 1'b0;
    m_hd_tready    = 1'b0;
    make_lifting_sizes();
    check_crc_reference();

    repeat (4) @(negedge clk);
    while (start_count < STARTS || program_ops.size() != 0 || handon_queue.size() != 0
           || trailing.size() != 0) begin
      @(negedge clk);
      drive();
    end
    while (expect_queue.size() != 0 || m_hd_tvalid !== 1'b0 || reset_left > 0) begin
      @(negedge clk);
      drive();
    end
    repeat (4) begin
      @(negedge clk);
      drive();
    end
    checks++;
    if (hd.free !== 2'b11) fail($sformatf("hd.free %b after the last job", hd.free));
    if (busy !== 1'b0) fail("busy after the last job");

    $display("tb_out_stage: %0d jobs, %0d starts, %0d resets", job_count, start_count, resets);
    $display("tb_out_stage: full %0d, lower alone %0d, upper alone %0d, no packet %0d", cov_full,
             cov_lower_alone, cov_upper_alone, cov_nopkt);
    $display(
        "tb_out_stage: pairs lower first %0d, upper first %0d, skipped first %0d, second %0d, both %0d",
        cov_pair_lower_first, cov_pair_upper_first, cov_skip_first, cov_skip_second, cov_skip_both);
    $display("tb_out_stage: buffer 0 %0d, buffer 1 %0d, kept after a first job %0d", cov_buffer[0],
             cov_buffer[1], cov_buffer_kept);
    $display("tb_out_stage: CRC none %0d, 24A %0d/%0d, 24B %0d/%0d, 16 %0d/%0d (pass/fail)",
             cov_crc_pass[0], cov_crc_pass[1], cov_crc_fail[1], cov_crc_pass[2], cov_crc_fail[2],
             cov_crc_pass[3], cov_crc_fail[3]);
    $display("tb_out_stage: partial last beat %0d, whole beats %0d, two queued %0d cycles",
             cov_partial_beat, cov_whole_beats, cov_queue_two);
    $display("tb_out_stage: stream held %0d, hand-off held %0d, resets mid-packet %0d",
             cov_stream_held, cov_handoff_held, cov_reset_mid_packet);
    $display(
        "tb_out_stage: beats beside writes %0d, beside other-buffer writes %0d, trailing hand-ons %0d",
        cov_write_beside, cov_write_other, cov_trail);
    $display(
        "tb_out_stage: TB good C=1 24A %0d, 16 %0d, C>1 %0d, CRC fail %0d (good codeblocks %0d)",
        cov_tb_good_single[CRC_24A], cov_tb_good_single[CRC_16], cov_tb_good_multi,
        cov_tb_crc_fail, cov_tb_fail_good_cb);
    $display(
        "tb_out_stage: TB abandoned %0d, orphans %0d, mismatches %0d (out of order %0d, changed %0d)",
        cov_tb_abandon, cov_tb_orphan, cov_tb_mismatch, cov_out_of_order, cov_changed);
    $display(
        "tb_out_stage: TB not decoded %0d/%0d/%0d/%0d/%0d, INVALID in a TB %0d, all open %0d, reset open %0d",
        cov_tb_not_decoded[ST_NO_DATA], cov_tb_not_decoded[ST_LENGTH_ERROR],
        cov_tb_not_decoded[ST_DEADLINE], cov_tb_not_decoded[ST_BANK_INVALID],
        cov_tb_not_decoded[ST_NO_BUFFER], cov_tb_invalid, cov_tb_all_open, cov_tb_reset_open);
    $display("tb_out_stage: NO_BUFFER unmarked %0d, closing its TB %0d", cov_no_buffer_unmarked,
             cov_tb_no_buffer_closes);
    $display("tb_out_stage: TB share bytes mod 8 %p, TB CRC end byte %p", cov_tb_share_mod,
             cov_tb_end_byte);
    $display(
        "tb_out_stage: trace writes per slot %p, both sides %0d, done with a write %0d, beside the next start %0d",
        cov_slot_write, cov_both_sides, cov_done_at_write, cov_done_beside_next);
    $display("tb_out_stage: trace words of full %0d, lower %0d, upper %0d jobs, unknown words %0d",
             cov_trace_sides[SIDES_FULL], cov_trace_sides[SIDES_LOWER],
             cov_trace_sides[SIDES_UPPER], unknown_words);
    $display(
        "tb_out_stage: masked past iters %0d, without a decode %0d, settle waits %0d (after a stale flag %0d)",
        cov_mask_iters, cov_mask_code, cov_settle_wait, cov_claim_cleared);
    $display("tb_out_stage: untraced before settling %0d, NOT_CONFIRMED 0 %0d, 1 %0d",
             cov_untraced_early, cov_not_confirmed[0], cov_not_confirmed[1]);
    foreach (cov_slot_write[b, side]) begin
      if (cov_slot_write[b][side] == 0) fail("testbench: a trace slot was not written");
    end
    if (cov_both_sides == 0 || cov_done_at_write == 0 || cov_done_beside_next == 0
        || cov_trace_sides[SIDES_FULL] == 0
        || cov_trace_sides[SIDES_LOWER] == 0 || cov_trace_sides[SIDES_UPPER] == 0
        || cov_mask_iters == 0 || cov_mask_code == 0 || cov_settle_wait == 0
        || cov_claim_cleared == 0 || cov_untraced_early == 0 || cov_not_confirmed[0] == 0
        || cov_not_confirmed[1] == 0) begin
      fail("testbench: a trace case was not reached");
    end
    foreach (cov_tb_share_mod[i]) begin
      if (cov_tb_share_mod[i] == 0 || cov_tb_end_byte[i] == 0) begin
        fail("testbench: a share length or TB CRC end position was not reached");
      end
    end
    if (cov_tb_good_single[CRC_24A] == 0 || cov_tb_good_single[CRC_16] == 0
        || cov_tb_good_multi == 0 || cov_tb_fail_good_cb == 0 || cov_tb_abandon == 0
        || cov_tb_orphan == 0 || cov_out_of_order == 0 || cov_changed == 0
        || cov_tb_not_decoded[ST_NO_DATA] == 0 || cov_tb_not_decoded[ST_LENGTH_ERROR] == 0
        || cov_tb_not_decoded[ST_DEADLINE] == 0 || cov_tb_not_decoded[ST_BANK_INVALID] == 0
        || cov_tb_not_decoded[ST_NO_BUFFER] == 0 || cov_no_buffer_unmarked == 0
        || cov_tb_invalid == 0 || cov_tb_all_open == 0 || cov_tb_reset_open == 0) begin
      fail("testbench: a transport-block case was not reached");
    end
    if (cov_full == 0 || cov_lower_alone == 0 || cov_upper_alone == 0 || cov_nopkt == 0
        || cov_pair_lower_first == 0 || cov_pair_upper_first == 0 || cov_skip_first == 0
        || cov_skip_second == 0 || cov_skip_both == 0 || cov_buffer[0] == 0 || cov_buffer[1] == 0
        || cov_buffer_kept == 0 || cov_crc_pass[0] == 0 || cov_crc_pass[1] == 0
        || cov_crc_fail[1] == 0 || cov_crc_pass[2] == 0 || cov_crc_fail[2] == 0
        || cov_crc_pass[3] == 0 || cov_crc_fail[3] == 0 || cov_partial_beat == 0
        || cov_whole_beats == 0 || cov_queue_two == 0 || cov_stream_held == 0
        || cov_handoff_held == 0 || cov_reset_mid_packet == 0 || cov_write_beside == 0
        || cov_write_other == 0 || cov_trail == 0) begin
      fail("testbench: an output stage case was not reached");
    end

    $display("tb_out_stage: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $error("tb_out_stage: watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
