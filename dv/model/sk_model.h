/* ============================================================================
 * sk_model.h : bit-true transaction model of the decoder
 * ========================================================================== */
#ifndef SK_MODEL_H
#define SK_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ----------------------------------------------------------------------------
 * Status codes and flag bits (bit position within the 16-bit status)
 * -------------------------------------------------------------------------- */
#define SK_ST_DECODED       0
#define SK_ST_INVALID       1
#define SK_ST_NO_DATA       2
#define SK_ST_LENGTH_ERROR  3
#define SK_ST_DEADLINE_SKIP 4
#define SK_ST_BANK_INVALID  5
#define SK_ST_NO_BUFFER     6

#define SK_FL_CRC_FAIL      4
#define SK_FL_NOT_CONFIRMED 5
#define SK_FL_EARLY_TERM    6
#define SK_FL_CAPPED        7
#define SK_FL_ZERO_OLD      8
#define SK_FL_READ_ERROR    9
#define SK_FL_WRITE_ERROR   10
#define SK_FL_LATE          11
#define SK_FL_HDR_REJECT    12
#define SK_FL_TB_CLOSED     13
#define SK_FL_TB_CRC_FAIL   14
#define SK_FL_TB_INCOMPLETE 15

/* transport-block contexts */
#define SK_TB_CONTEXTS      4

/* packet outcome seen at the stream port */
#define SK_PKT_OK           0
#define SK_PKT_NONE         1
#define SK_PKT_LENGTH       2

/* injected soft-buffer read errors */
#define SK_RERR_NONE        0
#define SK_RERR_DATA        1
#define SK_RERR_HEADER      2

/* injected soft-buffer write errors */
#define SK_WERR_NONE        0
#define SK_WERR_DATA        1
#define SK_WERR_HEADER      2
#define SK_WERR_FINAL       3

/* what a job leaves in its soft buffer */
#define SK_SB_UNTOUCHED     0
#define SK_SB_WRITTEN       1
#define SK_SB_FLUSHED       2

/* soft-buffer formats */
#define SK_SB_FORMAT_BYTE   0
#define SK_SB_FORMAT_NIBBLE 1

/* ----------------------------------------------------------------------------
 * Set-up
 * -------------------------------------------------------------------------- */
int  sk_model_init(const char *sched_pkg_path, int lanes, int zc_max, int e_max);
const char *sk_model_error(void);
void sk_model_reset(void);
int  sk_model_verbose(int level);

/* table queries */
int  sk_model_t_start(void);
int  sk_model_period(int bg, int rows);
int  sk_model_tail(int bg, int rows);
int  sk_model_decode_time(int bg, int rows, int iters);
int  sk_model_timing_check(int bg, int rows, int iters);
int  sk_model_sched_w(int bg, int rows, int pos);
int  sk_model_sched_events(int bg, int rows, int iters, int kind);
int  sk_model_zc_set(int zc);
int  sk_model_shift(int bg, int set, int edge);
int  sk_model_graph_edges(int bg);
int  sk_model_graph_rows(int bg);
int  sk_model_row_order(int bg, int index);
int  sk_model_row_deg(int bg, int row);
int  sk_model_read_edge(int bg, int row, int position);
int  sk_model_edge_row(int bg, int edge);
int  sk_model_edge_col(int bg, int edge);

/* ----------------------------------------------------------------------------
 * Offset banks
 * -------------------------------------------------------------------------- */
void     sk_model_ofs_clear(void);
void     sk_model_ofs_byte(int index, int value);
uint32_t sk_model_ofs_crc(int format);
int      sk_model_ofs_commit(int bank, uint32_t expected_crc, int format);
void     sk_model_ofs_invalidate(int bank);
int      sk_model_ofs_valid(int bank);
int      sk_model_ofs_format(int bank);
int      sk_model_ofs_get(int bank, int bg, int iter, int edge);
uint32_t sk_model_crc32(const uint8_t *data, int length);

/* ----------------------------------------------------------------------------
 * Soft buffers held by the model (byte images keyed by base address)
 * -------------------------------------------------------------------------- */
void sk_model_sb_set(uint64_t addr, int offset, int value);
int  sk_model_sb_get(uint64_t addr, int offset);
void sk_model_sb_forget(uint64_t addr);

/* 4-bit code of a 6-bit value, its value, and the table rule, under L1..L7 */
int  sk_model_sb_quantize(int value, int l1, int l2, int l3, int l4, int l5, int l6, int l7);
int  sk_model_sb_dequantize(int code, int l1, int l2, int l3, int l4, int l5, int l6, int l7);
int  sk_model_sb_levels_valid(int l1, int l2, int l3, int l4, int l5, int l6, int l7);

/* ----------------------------------------------------------------------------
 * Jobs
 * -------------------------------------------------------------------------- */
int  sk_model_job_open(int job_id, int bg, int zc, int qm, int e, int rv, int ncb,
                       int filler, int crc_type, int llr_scale, uint64_t sb_addr,
                       int new_data, int et_enable, int min_iter, int max_iter,
                       int ofs_bank, uint64_t deadline);
void sk_model_job_llr(int h, int index, int value);
void sk_model_job_llr_block(int h, const int8_t *values, int count);
void sk_model_job_packet(int h, int outcome);
void sk_model_job_inject(int h, int read_error, int write_error);
void sk_model_job_et_layer(int h, int et_layer);
void sk_model_job_stored(int h, int stored);
void sk_model_job_tb(int h, int tb_mark, int tb_context, int cb_index, int cb_count);
void sk_model_job_sb_format(int h, int format, int l1, int l2, int l3, int l4, int l5, int l6,
                            int l7);
void sk_model_job_trace(int h, int trace, uint64_t trace_addr);
int  sk_model_job_prepare(int h);
int  sk_model_job_finish(int h, uint64_t tau, int iter_limit);
void sk_model_job_close(int h);

int  sk_model_job_valid(int h);
int  sk_model_job_status(int h);
int  sk_model_job_iters(int h);
int  sk_model_job_cap(int h);
int  sk_model_job_rows(int h);
int  sk_model_job_k0(int h);
int  sk_model_job_kprime(int h);
int  sk_model_job_cycles(int h);
int  sk_model_job_decoded(int h);
int  sk_model_job_et_iter(int h);
int  sk_model_job_stop_pos(int h);
int  sk_model_job_layer_deferred(int h);
int  sk_model_job_is_stored(int h);

int      sk_model_job_out_bits(int h);
int      sk_model_job_out_beats(int h);
uint64_t sk_model_job_out_beat(int h, int beat);
int      sk_model_job_share_bits(int h);

/* convergence trace, word i = flips in bits 31:15 and unsat in bits 14:0 */
uint32_t sk_model_job_trace_word(int h, int index);
uint32_t sk_model_job_trace_running(int h, int iter, int pos);
int      sk_model_job_traced(int h);

int  sk_model_job_writes(int h);
int  sk_model_job_writes_upto(int h, int iters);
int  sk_model_job_write_iter(int h, int n);
int  sk_model_job_write_row(int h, int n);
int  sk_model_job_write_col(int h, int n);
int  sk_model_job_write_cycle(int h, int n);
int  sk_model_job_write_lane(int h, int n, int lane);

int  sk_model_job_sb_mode(int h);
int  sk_model_job_sb_bytes(int h);
int  sk_model_job_sb_byte(int h, int index);

/* rate recovery views for the cross-checks */
int  sk_model_job_pos(int h, int k);
int  sk_model_job_value(int h, int k);
int  sk_model_job_new_sum(int h, int p);
int  sk_model_job_covered(int h, int p);
int  sk_model_job_combined(int h, int p);
int  sk_model_job_app_load(int h, int col, int lane);
int  sk_model_job_filler_first(int h);
int  sk_model_job_filler_count(int h);
int  sk_model_job_hard_bit(int h, int n);

/* ----------------------------------------------------------------------------
 * Transport-block contexts
 * -------------------------------------------------------------------------- */
int  sk_model_tb_step(int h);
void sk_model_tb_reset(void);
int  sk_model_tb_open(int tb_context);

#ifdef __cplusplus
}
#endif

#endif
