/* =============================================================================
 * sk_ldpc_regs.h : register map and memory formats for software
 * ============================================================================= */
#ifndef SK_LDPC_REGS_H
#define SK_LDPC_REGS_H

#include <stdint.h>

/* ---------------------------------------------------------------------------
 * Register offsets
 * --------------------------------------------------------------------------- */
#define SK_REG_ID              0x000u
#define SK_REG_CONFIG          0x004u
#define SK_REG_CTRL            0x008u
#define SK_REG_STATUS          0x00Cu
#define SK_REG_INT_STATUS      0x010u
#define SK_REG_INT_ENABLE      0x014u
#define SK_REG_VERSION         0x018u
#define SK_REG_DRING_BASE_LO   0x020u
#define SK_REG_DRING_BASE_HI   0x024u
#define SK_REG_DRING_SIZE      0x028u
#define SK_REG_DRING_TAIL      0x02Cu
#define SK_REG_DRING_HEAD      0x030u
#define SK_REG_CRING_BASE_LO   0x040u
#define SK_REG_CRING_BASE_HI   0x044u
#define SK_REG_CRING_SIZE      0x048u
#define SK_REG_CRING_HEAD      0x04Cu
#define SK_REG_CRING_TAIL      0x050u
#define SK_REG_OFS_ADDR_LO     0x060u
#define SK_REG_OFS_ADDR_HI     0x064u
#define SK_REG_OFS_CRC         0x068u
#define SK_REG_OFS_CTRL        0x06Cu
#define SK_REG_NODATA_TIMEOUT  0x070u
#define SK_REG_STRAY_COUNT     0x080u
#define SK_REG_JOB_COUNT       0x084u
#define SK_REG_TIME_LO         0x088u
#define SK_REG_TIME_HI         0x08Cu
#define SK_REG_DECODE_COUNT    0x090u
#define SK_REG_ITER_COUNT      0x094u
#define SK_REG_ET_COUNT        0x098u
#define SK_REG_CRC_FAIL_COUNT  0x09Cu
#define SK_REG_SKIP_COUNT      0x0A0u
#define SK_REG_CAPPED_COUNT    0x0A4u
#define SK_REG_BUSY_CYCLES     0x0A8u

#define SK_ID_VALUE            0x534B4C44u
#define SK_VERSION_VALUE       0x00000101u

/* ---------------------------------------------------------------------------
 * Register fields
 * --------------------------------------------------------------------------- */
#define SK_CONFIG_LANES(v)       ((v) & 0x3FFu)
#define SK_CONFIG_ZC_MAX(v)      (((v) >> 10) & 0x3FFu)
#define SK_CONFIG_E_MAX_LOG2(v)  (((v) >> 20) & 0x1Fu)

#define SK_VERSION_MINOR(v)      ((v) & 0xFFu)
#define SK_VERSION_MAJOR(v)      (((v) >> 8) & 0xFFu)

#define SK_CTRL_ENABLE           (1u << 0)
#define SK_CTRL_RING_RESET       (1u << 1)
#define SK_CTRL_PAIR_DISABLE     (1u << 2)
#define SK_CTRL_COUNT_CLEAR      (1u << 3)

#define SK_STATUS_IDLE           (1u << 0)
#define SK_STATUS_FATAL          (1u << 1)
#define SK_STATUS_OFS_BUSY       (1u << 2)
#define SK_STATUS_BANK0_VALID    (1u << 4)
#define SK_STATUS_BANK1_VALID    (1u << 5)
#define SK_STATUS_BANK0_FORMAT   (1u << 6)
#define SK_STATUS_BANK1_FORMAT   (1u << 7)
#define SK_STATUS_FATAL_DESC     (1u << 8)
#define SK_STATUS_FATAL_CPL      (1u << 9)

#define SK_INT_COMPLETION        (1u << 0)
#define SK_INT_FATAL             (1u << 1)
#define SK_INT_OFS_DONE          (1u << 2)
#define SK_INT_STRAY             (1u << 3)

#define SK_OFS_CTRL_START        (1u << 0)
#define SK_OFS_CTRL_BANK(b)      (((uint32_t)(b) & 1u) << 4)
#define SK_OFS_CTRL_FORMAT(f)    (((uint32_t)(f) & 1u) << 8)

/* ---------------------------------------------------------------------------
 * Descriptor, 64 bytes, little-endian words
 * --------------------------------------------------------------------------- */
#define SK_DESC_BYTES            64u

typedef struct {
    uint32_t word0;     /* job_id 15:0, bg 16, new_data 17, et_enable 18,
                           et_layer 19, crc_type 21:20, stored 22, trace 23,
                           qm 27:24, rv 29:28, ofs_bank 31 */
    uint32_t word1;     /* zc 8:0, filler 31:16 */
    uint32_t e;         /* E 15:0 */
    uint32_t ncb;       /* Ncb 15:0 */
    uint32_t iter;      /* min_iter 5:0, max_iter 13:8, llr_scale 23:16 */
    uint32_t tb;        /* tb_mark 0, tb_context 5:4, cb_index 15:8,
                           cb_count 23:16 */
    uint32_t sb_addr_lo;
    uint32_t sb_addr_hi; /* address bits 39:32 in 7:0 */
    uint32_t deadline_lo;
    uint32_t deadline_hi;
    uint32_t sb_word0;  /* sb_format 0, L1 12:8, L2 20:16, L3 28:24 */
    uint32_t sb_word1;  /* L4 4:0, L5 12:8, L6 20:16, L7 28:24 */
    uint32_t trace_addr_lo;
    uint32_t trace_addr_hi; /* address bits 39:32 in 7:0 */
    uint32_t reserved[2];
} sk_desc_t;

#define SK_DESC_WORD0(job_id, bg, new_data, et, crc_type, qm, rv, bank)           \
    (((uint32_t)(job_id) & 0xFFFFu) | (((uint32_t)(bg) & 1u) << 16) |              \
     (((uint32_t)(new_data) & 1u) << 17) | (((uint32_t)(et) & 1u) << 18) |         \
     (((uint32_t)(crc_type) & 3u) << 20) | (((uint32_t)(qm) & 0xFu) << 24) |       \
     (((uint32_t)(rv) & 3u) << 28) | (((uint32_t)(bank) & 1u) << 31))

/* layer-level termination, ORed into word0, needs et_enable */
#define SK_DESC_ET_LAYER         (1u << 19)

/* decode of the stored soft buffer, ORed into word0, needs new_data 0 */
#define SK_DESC_STORED           (1u << 22)

/* convergence trace, ORed into word0; trace_addr must be 128-byte aligned */
#define SK_DESC_TRACE            (1u << 23)
#define SK_DESC_TRACE_ADDR_LO(a) ((uint32_t)((uint64_t)(a) & 0xFFFFFFFFu))
#define SK_DESC_TRACE_ADDR_HI(a) ((uint32_t)(((uint64_t)(a) >> 32) & 0xFFu))

#define SK_DESC_WORD1(zc, filler)                                                  \
    (((uint32_t)(zc) & 0x1FFu) | (((uint32_t)(filler) & 0xFFFFu) << 16))
#define SK_DESC_ITER(min_iter, max_iter, scale)                                    \
    (((uint32_t)(min_iter) & 0x3Fu) | (((uint32_t)(max_iter) & 0x3Fu) << 8) |      \
     (((uint32_t)(scale) & 0xFFu) << 16))

#define SK_CRC_NONE              0u
#define SK_CRC_24A               1u
#define SK_CRC_24B               2u
#define SK_CRC_16                3u

/* transport-block marking, descriptor dw5 and record dw3 */
#define SK_TB_CONTEXTS           4u
#define SK_TB_MARK               (1u << 0)
#define SK_TB_CONTEXT(x)         (((uint32_t)(x) & 3u) << 4)
#define SK_TB_CB_INDEX(x)        (((uint32_t)(x) & 0xFFu) << 8)
#define SK_TB_CB_COUNT(x)        (((uint32_t)(x) & 0xFFu) << 16)
#define SK_DESC_TB(context, index, count)                                          \
    (SK_TB_MARK | SK_TB_CONTEXT(context) | SK_TB_CB_INDEX(index) |                 \
     SK_TB_CB_COUNT(count))

/* soft-buffer format and level table, descriptor dw10 and dw11 */
#define SK_SB_FORMAT_BYTE        0u
#define SK_SB_FORMAT_NIBBLE      1u
#define SK_SB_LEVELS             8u
#define SK_SB_LEVEL_MAX          31u
#define SK_DESC_SB_FORMAT(f)     (((uint32_t)(f) & 1u) << 0)

/* L_i (i = 1 to 7) is bits 4:0 of descriptor byte 40 + i and of header byte
   24 + i, so it sits in word SK_SB_LEVEL_WORD(i) counted from descriptor dw10
   or header dw6 */
#define SK_SB_LEVEL_WORD(i)      ((uint32_t)(i) >> 2)
#define SK_SB_LEVEL_SHIFT(i)     (((uint32_t)(i) & 3u) * 8u)
#define SK_SB_LEVEL(i, level)    (((uint32_t)(level) & 0x1Fu) << SK_SB_LEVEL_SHIFT(i))
#define SK_SB_LEVEL_GET(word, i) (((uint32_t)(word) >> SK_SB_LEVEL_SHIFT(i)) & 0x1Fu)

#define SK_DESC_SB_WORD0(format, l1, l2, l3)                                       \
    (SK_DESC_SB_FORMAT(format) | SK_SB_LEVEL(1, l1) | SK_SB_LEVEL(2, l2) |         \
     SK_SB_LEVEL(3, l3))
#define SK_DESC_SB_WORD1(l4, l5, l6, l7)                                           \
    (SK_SB_LEVEL(4, l4) | SK_SB_LEVEL(5, l5) | SK_SB_LEVEL(6, l6) |                \
     SK_SB_LEVEL(7, l7))

/* ---------------------------------------------------------------------------
 * Completion record, 32 bytes
 * --------------------------------------------------------------------------- */
#define SK_CPL_BYTES             32u

typedef struct {
    uint32_t word0;     /* job_id 15:0, status 31:16 */
    uint32_t word1;     /* iterations 5:0, cap 13:8, rows 21:16, bg 24,
                           paired 25, trace_error 26 */
    uint32_t word2;     /* ring_index 15:0, stop_pos 21:16 */
    uint32_t tb;        /* copy of descriptor dw5 fields */
    uint32_t t_start_lo;
    uint32_t t_start_hi;
    uint32_t t_finish_lo;
    uint32_t t_finish_hi;
} sk_cpl_t;

#define SK_CPL_JOB_ID(c)         ((c)->word0 & 0xFFFFu)
#define SK_CPL_STATUS(c)         ((c)->word0 >> 16)
#define SK_CPL_ITERS(c)          ((c)->word1 & 0x3Fu)
#define SK_CPL_CAP(c)            (((c)->word1 >> 8) & 0x3Fu)
#define SK_CPL_ROWS(c)           (((c)->word1 >> 16) & 0x3Fu)
#define SK_CPL_PAIRED(c)         (((c)->word1 >> 25) & 1u)
#define SK_CPL_TRACE_ERROR(c)    (((c)->word1 >> 26) & 1u)
#define SK_CPL_RING_INDEX(c)     ((c)->word2 & 0xFFFFu)
#define SK_CPL_STOP_POS(c)       (((c)->word2 >> 16) & 0x3Fu)
#define SK_CPL_TB_MARK(c)        ((c)->tb & 1u)
#define SK_CPL_TB_CONTEXT(c)     (((c)->tb >> 4) & 3u)
#define SK_CPL_CB_INDEX(c)       (((c)->tb >> 8) & 0xFFu)
#define SK_CPL_CB_COUNT(c)       (((c)->tb >> 16) & 0xFFu)

/* ---------------------------------------------------------------------------
 * Status: code in 3:0, flags above
 * --------------------------------------------------------------------------- */
#define SK_STATUS_CODE(s)        ((s) & 0xFu)
#define SK_CODE_DECODED          0u
#define SK_CODE_INVALID          1u
#define SK_CODE_NO_DATA          2u
#define SK_CODE_LENGTH_ERROR     3u
#define SK_CODE_DEADLINE         4u
#define SK_CODE_BANK_INVALID     5u
#define SK_CODE_NO_BUFFER        6u

#define SK_FLAG_CRC_FAIL         (1u << 4)
#define SK_FLAG_NOT_CONFIRMED    (1u << 5)
#define SK_FLAG_EARLY_TERM       (1u << 6)
#define SK_FLAG_CAPPED           (1u << 7)
#define SK_FLAG_ZERO_OLD         (1u << 8)
#define SK_FLAG_READ_ERROR       (1u << 9)
#define SK_FLAG_WRITE_ERROR      (1u << 10)
#define SK_FLAG_LATE             (1u << 11)
#define SK_FLAG_HDR_REJECT       (1u << 12)
#define SK_FLAG_TB_CLOSED        (1u << 13)
#define SK_FLAG_TB_CRC_FAIL      (1u << 14)
#define SK_FLAG_TB_INCOMPLETE    (1u << 15)

/* ---------------------------------------------------------------------------
 * Convergence trace: word i - 1 holds iteration i
 * --------------------------------------------------------------------------- */
#define SK_TRACE_BYTES           128u
#define SK_TRACE_ALIGN           128u
#define SK_TRACE_WORDS           32u
#define SK_TRACE_BEATS           4u
#define SK_TRACE_UNSAT(w)        ((uint32_t)(w) & 0x7FFFu)
#define SK_TRACE_FLIPS(w)        ((uint32_t)(w) >> 15)

/* ---------------------------------------------------------------------------
 * Transport-block shares of marked jobs
 * --------------------------------------------------------------------------- */
#define SK_TB_CB_CRC_BITS        24u

/* information bits K' of a codeblock, fillers removed */
static inline uint32_t sk_kprime(uint32_t bg2, uint32_t zc, uint32_t filler)
{
    return (bg2 ? 10u : 22u) * zc - filler;
}

/* part bits K' - L: the codeblock CRC is left out when count > 1 */
static inline uint32_t sk_tb_part_bits(uint32_t kprime, uint32_t count)
{
    return (count > 1u) ? kprime - SK_TB_CB_CRC_BITS : kprime;
}

/* share bytes of codeblock index; the last one also drops the TB CRC */
static inline uint32_t sk_tb_share_bytes(uint32_t kprime, uint32_t crc_type,
                                         uint32_t index, uint32_t count)
{
    uint32_t bits = sk_tb_part_bits(kprime, count);
    if (index + 1u == count)
        bits -= (count == 1u && crc_type == SK_CRC_16) ? 16u : 24u;
    return bits / 8u;
}

/* payload byte at which the share of codeblock index starts */
static inline uint32_t sk_tb_share_offset(uint32_t kprime, uint32_t index, uint32_t count)
{
    return index * (sk_tb_part_bits(kprime, count) / 8u);
}

/* ---------------------------------------------------------------------------
 * Soft buffer: header beat, then a byte or a 4-bit code per position
 * --------------------------------------------------------------------------- */
#define SK_SOFT_ALIGN            512u
#define SK_SOFT_BEAT_BYTES       32u
#define SK_SOFT_HDR_BYTES        32u
#define SK_HDR_MAGIC             0x5342u
#define SK_HDR_BG                (1u << 16)
#define SK_HDR_PENDING           (1u << 17)
#define SK_HDR_WRITE_ERROR       (1u << 18)
#define SK_HDR_ZERO_OLD          (1u << 19)
#define SK_HDR_SB_FORMAT         (1u << 20)

/* header words: L1 to L3 in dw6 above coverage 3:0, L4 to L7 in dw7 */
#define SK_HDR_LEVEL_WORD        6u

/* 4-bit code: sign in bit 3, level index in 2:0 */
#define SK_SB_CODE_SIGN          0x8u
#define SK_SB_CODE_INDEX         0x7u

/* byte and nibble shift of position p in a 4-bit buffer */
#define SK_SOFT4_BYTE(p)         (SK_SOFT_HDR_BYTES + ((uint32_t)(p) >> 1))
#define SK_SOFT4_SHIFT(p)        (((uint32_t)(p) & 1u) * 4u)

static inline uint32_t sk_soft_data_beats(uint32_t ncb, uint32_t format)
{
    return (format == SK_SB_FORMAT_NIBBLE) ? (ncb + 63u) / 64u : (ncb + 31u) / 32u;
}

static inline uint32_t sk_soft_beats(uint32_t ncb, uint32_t format)
{
    return 1u + sk_soft_data_beats(ncb, format);
}

static inline uint32_t sk_soft_format_bytes(uint32_t ncb, uint32_t format)
{
    return SK_SOFT_BEAT_BYTES * sk_soft_beats(ncb, format);
}

/* byte-format size, also the allocation for an address used in both formats */
static inline uint32_t sk_soft_bytes(uint32_t ncb)
{
    return sk_soft_format_bytes(ncb, SK_SB_FORMAT_BYTE);
}

/* ---------------------------------------------------------------------------
 * Offset table images
 * --------------------------------------------------------------------------- */
#define SK_OFS_FORMAT_0          0u
#define SK_OFS_FORMAT_1          1u
#define SK_OFS_BEAT_BYTES        32u
#define SK_OFS_IMAGE0_BYTES      5152u
#define SK_OFS_IMAGE1_BYTES      10272u
#define SK_OFS_IMAGE0_BEATS      (SK_OFS_IMAGE0_BYTES / SK_OFS_BEAT_BYTES)
#define SK_OFS_IMAGE1_BEATS      (SK_OFS_IMAGE1_BYTES / SK_OFS_BEAT_BYTES)
#define SK_OFS_ITERS             20u
#define SK_OFS_EDGES_BG1         316u
#define SK_OFS_EDGES_BG2         197u

/* appended to a format-1 image for its CRC-32, never stored in memory */
#define SK_OFS_FORMAT1_TAG       0x01u

/* format-1 entry: offset 3:0, weight code 7:4 */
#define SK_OFS_ENTRY(ofs, wcode)                                                   \
    ((uint8_t)(((uint32_t)(ofs) & 0xFu) | (((uint32_t)(wcode) & 0xFu) << 4)))
#define SK_OFS_ENTRY_OFS(e)      ((uint32_t)(e) & 0xFu)
#define SK_OFS_ENTRY_WCODE(e)    (((uint32_t)(e) >> 4) & 0xFu)

/* weights count eighths, 0 to 15; code 0 is a weight of 8 (1.0) */
#define SK_WEIGHT_ONE            8u

static inline uint32_t sk_wcode(uint32_t eighths)
{
    return (eighths & 0xFu) ^ SK_WEIGHT_ONE;
}

static inline uint32_t sk_weight(uint32_t wcode)
{
    return (wcode & 0xFu) ^ SK_WEIGHT_ONE;
}

/* entry number of an edge: nibble of a format-0 image, byte of a format-1
   image; iterations past 20 use 20 */
static inline uint32_t sk_ofs_entry_index(uint32_t bg2, uint32_t iter, uint32_t edge)
{
    uint32_t it = (iter > SK_OFS_ITERS) ? SK_OFS_ITERS : iter;
    if (bg2)
        return SK_OFS_EDGES_BG1 * SK_OFS_ITERS + (it - 1u) * SK_OFS_EDGES_BG2 + edge;
    return (it - 1u) * SK_OFS_EDGES_BG1 + edge;
}

#endif
