// =============================================================================
// sk_pkg.sv : shared widths, formats, records and register map
// =============================================================================
package sk_pkg;

  // ---------------------------------------------------------------------------
  // Build parameters
  // ---------------------------------------------------------------------------
  localparam int LANES = sk_cfg_pkg::CFG_LANES;
  localparam int ZC_MAX = sk_cfg_pkg::CFG_ZC_MAX;
  localparam int E_MAX = sk_cfg_pkg::CFG_E_MAX;

  // ---------------------------------------------------------------------------
  // Lane halves, APP half banks and pair slots
  // ---------------------------------------------------------------------------
  // A job with Zc at most HALF_LANES is a half job and sits in one side: the
  // lower side holds lanes [0, Zc), the upper side lanes [HALF_LANES,
  // HALF_LANES + Zc). A full job uses both sides.
  localparam int HALF_LANES = LANES / 2;
  localparam int SIDES = 2;
  localparam int SIDE_LOWER = 0;
  localparam int SIDE_UPPER = 1;
  localparam int BANKS_PER_SIDE = 2;
  localparam int JOB_SLOTS = 2;

  // one bit per side that a job's lanes use
  typedef logic [SIDES-1:0] sides_t;

  localparam sides_t SIDES_NONE = 2'b00;
  localparam sides_t SIDES_LOWER = 2'b01;
  localparam sides_t SIDES_UPPER = 2'b10;
  localparam sides_t SIDES_FULL = 2'b11;

  // half bank index within each side, bit s for side s
  typedef logic [SIDES-1:0] bank_index_t;

  // what a job entering the load stage claims
  typedef enum logic [1:0] {
    NEED_NONE = 2'd0,
    NEED_HALF = 2'd1,
    NEED_FULL = 2'd2
  } claim_need_e;

  // ---------------------------------------------------------------------------
  // Base graph geometry
  // ---------------------------------------------------------------------------
  localparam int NCOL_MAX = 68;
  localparam int NROW_MAX = 46;
  localparam int DEG_MAX = 19;
  localparam int KB_MAX = 22;
  localparam int ROWS_MIN = 4;
  localparam int EDGES_BG1 = 316;
  localparam int EDGES_BG2 = 197;

  localparam int COL_W = 7;
  localparam int ROW_W = 6;
  localparam int DEG_W = 5;
  localparam int EDGE_W = 9;
  localparam int ZC_W = 9;
  localparam int SET_W = 3;

  // ---------------------------------------------------------------------------
  // Job field widths
  // ---------------------------------------------------------------------------
  localparam int JOB_ID_W = 16;
  localparam int E_W = 16;
  localparam int NCB_W = 16;
  localparam int POS_W = 16;
  localparam int KP_W = 14;
  localparam int ITER_W = 6;
  localparam int ITER_MAX = 32;
  localparam int TIME_W = 64;
  localparam int ADDR_W = 40;
  localparam int SCALE_W = 8;
  localparam int RING_W = 16;

  // Transport-block marking of a codeblock
  localparam int TB_CONTEXTS = 4;
  localparam int TB_CTX_W = $clog2(TB_CONTEXTS);
  localparam int CB_W = 8;
  localparam int TB_CB_CRC_BITS = 24;
  localparam int CAP_LATENCY = 4;

  // ---------------------------------------------------------------------------
  // Numeric formats
  // ---------------------------------------------------------------------------
  localparam int LLR_W = 8;
  localparam int SCALE_FRAC = 4;
  localparam int CH_W = 6;
  localparam int CH_MAX = 31;
  localparam int SUM_W = 21;
  localparam int APP_W = 8;
  localparam int APP_MAX = 127;
  localparam int V2C_W = 9;
  localparam int MAG_W = 5;
  localparam int MAG_MAX = 31;
  localparam int OFS_W = 4;
  localparam int WCODE_W = 4;
  localparam int WEIGHT_FRAC = 3;
  localparam int WEIGHT_ONE = 8;
  localparam int IDX_W = 5;
  localparam int NEW_APP_W = 9;

  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic signed [CH_W-1:0] ch_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [APP_W-1:0] app_t;
  typedef logic signed [V2C_W-1:0] v2c_t;
  typedef logic [MAG_W-1:0] mag_t;
  typedef logic [OFS_W-1:0] ofs_t;

  // Weight code v of an edge; its weight is (v XOR 8) eighths, so code 0 is 1.0
  typedef logic [WCODE_W-1:0] wcode_t;

  // Table entry of one edge and iteration, laid out as a format-1 image byte
  typedef struct packed {
    wcode_t wcode;
    ofs_t   ofs;
  } coef_t;

  localparam int COEF_W = $bits(coef_t);

  // Compressed C2V word of one row and lane
  typedef struct packed {
    logic [DEG_MAX-1:0] signs;
    logic [IDX_W-1:0]   index;
    mag_t               min2;
    mag_t               min1;
  } c2v_word_t;

  localparam int C2V_WORD_W = $bits(c2v_word_t);

  // ---------------------------------------------------------------------------
  // Soft-buffer storage formats
  // ---------------------------------------------------------------------------
  // A 4-bit code is a sign and an index q into the job's magnitudes L0 = 0 <
  // L1 < ... < L7. Code (1, 0) is never written and reads as 0.
  localparam logic SB_FORMAT_BYTE = 1'b0;
  localparam logic SB_FORMAT_NIBBLE = 1'b1;
  localparam int SB_LEVELS = 8;
  localparam int SB_INDEX_W = $clog2(SB_LEVELS);
  localparam int SB_CODE_W = SB_INDEX_W + 1;

  // L1 to L7 of a job, or the rounding thresholds T1 to T7 between them
  typedef mag_t [SB_LEVELS-1:1] sb_levels_t;

  typedef struct packed {
    logic                  sign;
    logic [SB_INDEX_W-1:0] index;
  } sb_code_t;

  // 0 < L1 < L2 < ... < L7; L7 <= 31 holds by width
  function automatic logic sb_levels_valid(input sb_levels_t levels);
    logic valid;
    valid = levels[1] != '0;
    for (int i = 2; i < SB_LEVELS; i++) begin
      valid &= levels[i] > levels[i-1];
    end
    return valid;
  endfunction

  // T_i = ceil((L_{i-1} + L_i) / 2), so a tie rounds away from zero
  function automatic sb_levels_t sb_thresholds(input sb_levels_t levels);
    sb_levels_t thresholds;
    mag_t below;
    logic [MAG_W:0] sum;
    below = '0;
    for (int i = 1; i < SB_LEVELS; i++) begin
      sum           = (MAG_W + 1)'(levels[i]) + (MAG_W + 1)'(below) + (MAG_W + 1)'(1);
      thresholds[i] = mag_t'(sum >> 1);
      below         = levels[i];
    end
    return thresholds;
  endfunction

  // nearest level: q counts the thresholds at or below |v|
  function automatic sb_code_t sb_quantize(input ch_t value, input sb_levels_t thresholds);
    sb_code_t code;
    mag_t magnitude;
    magnitude  = value[CH_W-1] ? mag_t'(-value) : mag_t'(value);
    code.index = '0;
    for (int i = 1; i < SB_LEVELS; i++) begin
      code.index += SB_INDEX_W'(magnitude >= thresholds[i]);
    end
    code.sign = value[CH_W-1] && (code.index != '0);
    return code;
  endfunction

  function automatic ch_t sb_dequantize(input sb_code_t code, input sb_levels_t levels);
    mag_t magnitude;
    magnitude = (code.index == '0) ? '0 : levels[code.index];
    return code.sign ? -ch_t'(magnitude) : ch_t'(magnitude);
  endfunction

  // ---------------------------------------------------------------------------
  // Bus and stream widths
  // ---------------------------------------------------------------------------
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ADDR_W = ADDR_W;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int BEAT_BYTES = 32;
  localparam int BURST_MAX = 16;

  localparam logic [AXI_ID_W-1:0] AXI_ID_DESC = 4'd0;
  localparam logic [AXI_ID_W-1:0] AXI_ID_OFS = 4'd1;
  localparam logic [AXI_ID_W-1:0] AXI_ID_SOFT = 4'd2;
  localparam logic [AXI_ID_W-1:0] AXI_ID_CPL = 4'd3;

  // a trace is one burst on the record writer's ID
  localparam logic [AXI_LEN_W-1:0] AXI_LEN_TRACE = 8'd3;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;

  localparam int LLR_PER_BEAT = 32;
  localparam int IN_DATA_W = LLR_PER_BEAT * LLR_W;
  localparam int IN_ID_W = JOB_ID_W;
  localparam int OUT_DATA_W = 64;
  localparam int OUT_USER_W = 32;

  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    ST_DECODED      = 4'd0,
    ST_INVALID      = 4'd1,
    ST_NO_DATA      = 4'd2,
    ST_LENGTH_ERROR = 4'd3,
    ST_DEADLINE     = 4'd4,
    ST_BANK_INVALID = 4'd5,
    ST_NO_BUFFER    = 4'd6
  } status_code_e;

  localparam int FLAGS_W = 12;

  typedef struct packed {
    logic [FLAGS_W-1:0] flags;
    status_code_e       code;
  } status_t;

  // flag bits, as bit positions within status_t.flags
  localparam int FL_CRC_FAIL = 0;
  localparam int FL_NOT_CONFIRMED = 1;
  localparam int FL_EARLY_TERM = 2;
  localparam int FL_CAPPED = 3;
  localparam int FL_ZERO_OLD = 4;
  localparam int FL_READ_ERROR = 5;
  localparam int FL_WRITE_ERROR = 6;
  localparam int FL_LATE = 7;
  localparam int FL_HDR_REJECT = 8;
  localparam int FL_TB_CLOSED = 9;
  localparam int FL_TB_CRC_FAIL = 10;
  localparam int FL_TB_INCOMPLETE = 11;

  // ---------------------------------------------------------------------------
  // Descriptor (64 bytes in the ring)
  // ---------------------------------------------------------------------------
  localparam int DESC_BYTES = 64;
  localparam int DESC_W = DESC_BYTES * 8;

  typedef struct packed {
    logic [JOB_ID_W-1:0] job_id;
    logic                bg;
    logic                new_data;
    logic                stored;
    logic                et_enable;
    logic                et_layer;
    logic [1:0]          crc_type;
    logic [3:0]          qm;
    logic [1:0]          rv;
    logic                ofs_bank;
    logic [ZC_W-1:0]     zc;
    logic [15:0]         filler;
    logic [E_W-1:0]      e;
    logic [NCB_W-1:0]    ncb;
    logic [ITER_W-1:0]   min_iter;
    logic [ITER_W-1:0]   max_iter;
    logic [SCALE_W-1:0]  llr_scale;
    logic [ADDR_W-1:0]   sb_addr;
    logic [TIME_W-1:0]   deadline;
    logic                tb_mark;
    logic [TB_CTX_W-1:0] tb_context;
    logic [CB_W-1:0]     cb_index;
    logic [CB_W-1:0]     cb_count;
    logic                sb_format;
    sb_levels_t          sb_levels;
    logic                trace;
    logic [ADDR_W-1:0]   trace_addr;
  } desc_t;

  localparam logic [1:0] CRC_NONE = 2'd0;
  localparam logic [1:0] CRC_24A = 2'd1;
  localparam logic [1:0] CRC_24B = 2'd2;
  localparam logic [1:0] CRC_16 = 2'd3;

  // Transport-block CRC lengths of a marked job. A part leaves out the
  // codeblock's CRC24B when C > 1, and the TB CRC is CRC16 only for C = 1
  // with crc_type CRC16.
  localparam int TB_CRC24_BITS = 24;
  localparam int TB_CRC16_BITS = 16;

  function automatic logic tb_crc16(input logic [CB_W-1:0] cb_count, input logic [1:0] crc_type);
    return cb_count <= CB_W'(1) && crc_type == CRC_16;
  endfunction

  function automatic logic [KP_W-1:0] tb_cb_crc_length(input logic [CB_W-1:0] cb_count);
    return (cb_count > CB_W'(1)) ? KP_W'(TB_CB_CRC_BITS) : '0;
  endfunction

  function automatic logic [KP_W-1:0] tb_crc_length(input logic [CB_W-1:0] cb_count,
                                                    input logic [1:0] crc_type);
    return tb_crc16(cb_count, crc_type) ? KP_W'(TB_CRC16_BITS) : KP_W'(TB_CRC24_BITS);
  endfunction

  // Byte image to fields; dword n is bits [32n+31:32n]
  function automatic desc_t desc_unpack(input logic [DESC_W-1:0] raw);
    desc_t d;
    d.job_id     = raw[15:0];
    d.bg         = raw[16];
    d.new_data   = raw[17];
    d.stored     = raw[22];
    d.et_enable  = raw[18];
    d.et_layer   = raw[19];
    d.crc_type   = raw[21:20];
    d.qm         = raw[27:24];
    d.rv         = raw[29:28];
    d.ofs_bank   = raw[31];
    d.zc         = raw[32+:ZC_W];
    d.filler     = raw[48+:16];
    d.e          = raw[64+:E_W];
    d.ncb        = raw[96+:NCB_W];
    d.min_iter   = raw[128+:ITER_W];
    d.max_iter   = raw[136+:ITER_W];
    d.llr_scale  = raw[144+:SCALE_W];
    d.sb_addr    = raw[192+:ADDR_W];
    d.deadline   = raw[256+:TIME_W];
    d.tb_mark    = raw[160];
    d.tb_context = raw[164+:TB_CTX_W];
    d.cb_index   = raw[168+:CB_W];
    d.cb_count   = raw[176+:CB_W];
    d.sb_format  = raw[320];
    for (int i = 1; i < SB_LEVELS; i++) begin
      d.sb_levels[i] = raw[320+8*i+:MAG_W];
    end
    d.trace      = raw[23];
    d.trace_addr = {raw[416+:8], raw[384+:32]};
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // Convergence trace
  // ---------------------------------------------------------------------------
  // Word i - 1 of a trace holds iteration i: flips(i) in bits 31:15 and
  // unsat(i) in bits 14:0, summed over the job's own lanes.
  localparam int TRACE_WORDS = ITER_MAX;
  localparam int TRACE_INDEX_W = $clog2(TRACE_WORDS);
  localparam int TRACE_WORD_W = 32;
  localparam int TRACE_BYTES = TRACE_WORDS * TRACE_WORD_W / 8;
  localparam int TRACE_BEATS = TRACE_BYTES / BEAT_BYTES;
  localparam int TRACE_WORDS_PER_BEAT = TRACE_WORDS / TRACE_BEATS;
  localparam int TRACE_ALIGN_W = $clog2(TRACE_BYTES);
  localparam int TRACE_UNSAT_W = 15;
  localparam int TRACE_FLIPS_W = 17;

  // count bounds of one side and of a whole job
  localparam int SIDE_UNSAT_MAX = NROW_MAX * HALF_LANES;
  localparam int SIDE_FLIPS_MAX = EDGES_BG1 * HALF_LANES;
  localparam int JOB_UNSAT_MAX = NROW_MAX * LANES;
  localparam int JOB_FLIPS_MAX = EDGES_BG1 * LANES;
  localparam int SIDE_UNSAT_W = $clog2(SIDE_UNSAT_MAX + 1);
  localparam int SIDE_FLIPS_W = $clog2(SIDE_FLIPS_MAX + 1);

  typedef struct packed {
    logic [TRACE_FLIPS_W-1:0] flips;
    logic [TRACE_UNSAT_W-1:0] unsat;
  } trace_word_t;

  typedef trace_word_t [TRACE_WORDS-1:0] trace_t;

  // Cycles from a row's last APP write to its word in the trace slot
  localparam int TRACE_LATENCY = 5;

  // Record writer queue of handed-on jobs, traced or not
  localparam int TRACE_QUEUE_DEPTH = 4;

  // ---------------------------------------------------------------------------
  // Job token, carried from stage to stage
  // ---------------------------------------------------------------------------
  typedef struct packed {
    desc_t             desc;
    logic [RING_W-1:0] ring_index;
    logic [SET_W-1:0]  zc_set;
    logic [POS_W-1:0]  k0;
    logic [KP_W-1:0]   kprime;
    status_t           status;
    logic              store;
    sides_t            sides;
    bank_index_t       bank_index;
    logic [ROW_W-1:0]  rows;
    logic              paired;
    logic              hd_valid;
    logic              hd_buf;
    logic              hd_release;
    logic [ITER_W-1:0] iter_cap;
    logic [ITER_W-1:0] iters;
    logic [ROW_W-1:0]  stop_pos;
    logic [TIME_W-1:0] t_start;
    logic [TIME_W-1:0] t_finish;
  } job_t;

  // ---------------------------------------------------------------------------
  // Completion record (32 bytes in the ring)
  // ---------------------------------------------------------------------------
  localparam int CPL_BYTES = 32;
  localparam int CPL_W = CPL_BYTES * 8;

  // dw1 bit 26, set by the record writer after a trace write error
  localparam int CPL_TRACE_ERROR = 58;

  function automatic logic [CPL_W-1:0] cpl_pack(input job_t job);
    logic [CPL_W-1:0] raw;
    raw          = '0;
    raw[15:0]    = job.desc.job_id;
    raw[31:16]   = job.status;
    raw[32+:6]   = job.iters;
    raw[40+:6]   = job.iter_cap;
    raw[48+:6]   = job.rows;
    raw[56]      = job.desc.bg;
    raw[57]      = job.paired;
    raw[64+:16]  = job.ring_index;
    raw[80+:6]   = job.stop_pos;
    raw[128+:64] = job.t_start;
    raw[192+:64] = job.t_finish;
    raw[96]      = job.desc.tb_mark;
    raw[100+:2]  = job.desc.tb_context;
    raw[104+:8]  = job.desc.cb_index;
    raw[112+:8]  = job.desc.cb_count;
    return raw;
  endfunction

  // ---------------------------------------------------------------------------
  // Soft-buffer header beat
  // ---------------------------------------------------------------------------
  localparam logic [15:0] HDR_MAGIC = 16'h5342;

  typedef struct packed {
    logic                bg;
    logic                pending;
    logic                write_error;
    logic                zero_old;
    logic [ZC_W-1:0]     zc;
    logic [NCB_W-1:0]    ncb;
    logic [15:0]         filler;
    logic [JOB_ID_W-1:0] writer;
    logic [NCOL_MAX-1:0] coverage;
    logic                sb_format;
    sb_levels_t          sb_levels;
  } hdr_t;

  function automatic logic [AXI_DATA_W-1:0] hdr_pack(input hdr_t h);
    logic [AXI_DATA_W-1:0] raw;
    raw                = '0;
    raw[15:0]          = HDR_MAGIC;
    raw[16]            = h.bg;
    raw[17]            = h.pending;
    raw[18]            = h.write_error;
    raw[19]            = h.zero_old;
    raw[32+:ZC_W]      = h.zc;
    raw[48+:NCB_W]     = h.ncb;
    raw[64+:16]        = h.filler;
    raw[96+:JOB_ID_W]  = h.writer;
    raw[128+:NCOL_MAX] = h.coverage;
    raw[20]            = h.sb_format;
    for (int i = 1; i < SB_LEVELS; i++) begin
      raw[192+8*i+:MAG_W] = h.sb_levels[i];
    end
    return raw;
  endfunction

  function automatic logic hdr_magic_ok(input logic [AXI_DATA_W-1:0] raw);
    return raw[15:0] == HDR_MAGIC;
  endfunction

  function automatic hdr_t hdr_unpack(input logic [AXI_DATA_W-1:0] raw);
    hdr_t h;
    h.bg          = raw[16];
    h.pending     = raw[17];
    h.write_error = raw[18];
    h.zero_old    = raw[19];
    h.zc          = raw[32+:ZC_W];
    h.ncb         = raw[48+:NCB_W];
    h.filler      = raw[64+:16];
    h.writer      = raw[96+:JOB_ID_W];
    h.coverage    = raw[128+:NCOL_MAX];
    h.sb_format   = raw[20];
    for (int i = 1; i < SB_LEVELS; i++) begin
      h.sb_levels[i] = raw[192+8*i+:MAG_W];
    end
    return h;
  endfunction

  // ---------------------------------------------------------------------------
  // Offset table images and banks
  // ---------------------------------------------------------------------------
  // Format 0 packs two 4-bit offsets a byte and loads every weight code as 0.
  // Format 1 holds one coef_t byte an entry, and its CRC-32 runs over the
  // image followed by the byte OFS_FORMAT1_TAG.
  localparam int OFS_ITERS = 20;
  localparam int OFS_ENTRIES = (EDGES_BG1 + EDGES_BG2) * OFS_ITERS;
  localparam int OFS_BG2_BASE = EDGES_BG1 * OFS_ITERS;

  localparam int OFS_FORMAT_0 = 0;
  localparam int OFS_FORMAT_1 = 1;
  localparam int OFS_IMAGE0_BYTES = 5152;
  localparam int OFS_IMAGE1_BYTES = 10272;
  localparam int OFS_IMAGE0_BEATS = OFS_IMAGE0_BYTES / BEAT_BYTES;
  localparam int OFS_IMAGE1_BEATS = OFS_IMAGE1_BYTES / BEAT_BYTES;
  localparam logic [7:0] OFS_FORMAT1_TAG = 8'h01;

  // bank words hold COEF_PER_WORD entries, entry i in bits [8i+7:8i]
  localparam int COEF_WORD_W = 64;
  localparam int COEF_PER_WORD = COEF_WORD_W / COEF_W;
  localparam int COEF_WORDS = OFS_IMAGE1_BYTES / COEF_PER_WORD;
  localparam int COEF_ADDR_W = $clog2(COEF_WORDS);

  // ---------------------------------------------------------------------------
  // Register map (byte addresses)
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CONFIG = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_INT_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_INT_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_DRING_BASE_LO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_DRING_BASE_HI = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_DRING_SIZE = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_DRING_TAIL = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_DRING_HEAD = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_CRING_BASE_LO = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_CRING_BASE_HI = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_CRING_SIZE = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_CRING_HEAD = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_CRING_TAIL = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_OFS_ADDR_LO = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_OFS_ADDR_HI = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_OFS_CRC = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_OFS_CTRL = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_NODATA_TIMEOUT = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_STRAY_COUNT = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_COUNT = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_TIME_LO = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_TIME_HI = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] REG_DECODE_COUNT = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_ITER_COUNT = 12'h094;
  localparam logic [APB_ADDR_W-1:0] REG_ET_COUNT = 12'h098;
  localparam logic [APB_ADDR_W-1:0] REG_CRC_FAIL_COUNT = 12'h09C;
  localparam logic [APB_ADDR_W-1:0] REG_SKIP_COUNT = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] REG_CAPPED_COUNT = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] REG_BUSY_CYCLES = 12'h0A8;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h534B_4C44;

  // VERSION fields and the release of this tree
  localparam int VERSION_MINOR_LSB = 0;
  localparam int VERSION_MAJOR_LSB = 8;
  localparam int RELEASE_MAJOR = 1;
  localparam int RELEASE_MINOR = 1;
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE = (RELEASE_MAJOR << VERSION_MAJOR_LSB) | (RELEASE_MINOR << VERSION_MINOR_LSB);

  // CTRL bits
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_RING_RESET = 1;
  localparam int CTRL_PAIR_DISABLE = 2;
  localparam int CTRL_COUNT_CLEAR = 3;

  // STATUS bits
  localparam int STAT_IDLE = 0;
  localparam int STAT_FATAL = 1;
  localparam int STAT_OFS_BUSY = 2;
  localparam int STAT_BANK0_VALID = 4;
  localparam int STAT_BANK1_VALID = 5;
  localparam int STAT_BANK0_FORMAT = 6;
  localparam int STAT_BANK1_FORMAT = 7;
  localparam int STAT_FATAL_DESC = 8;
  localparam int STAT_FATAL_CPL = 9;

  // INT_STATUS and INT_ENABLE bits
  localparam int INT_COMPLETION = 0;
  localparam int INT_FATAL = 1;
  localparam int INT_OFS_DONE = 2;
  localparam int INT_STRAY = 3;
  localparam int INT_BITS = 4;

  // OFS_CTRL bits
  localparam int OFS_CTRL_START = 0;
  localparam int OFS_CTRL_BANK = 4;
  localparam int OFS_CTRL_FORMAT = 8;

endpackage
