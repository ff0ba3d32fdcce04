/* ============================================================================
 * sk_model.c : bit-true transaction model of the decoder
 * ========================================================================== */
#include "sk_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* ----------------------------------------------------------------------------
 * Geometry limits
 * -------------------------------------------------------------------------- */
#define NUM_BG      2
#define ROW_MAX     46
#define COL_MAX     68
#define EDGE_MAX    316
#define DEG_MAX     19
#define NUM_SETS    8
#define ROW_INDEX   47
#define ROWS_MIN    4
#define ITER_MAX    32
#define OFS_ITERS   20
#define OFS_BYTES_0 5152
#define OFS_BYTES_1 10272
#define OFS_TAG_1   0x01
#define ZC_LIMIT    384
#define HDR_MAGIC   0x5342u
#define WRITE_DELAY 8
#define CH_MAX      31
#define APP_MAX     127
#define JOB_SLOTS   256
#define SB_SLOTS    1024
#define SB_BYTES    (32 * (1 + (66 * ZC_LIMIT + 31) / 32))
#define SB_LEVELS   8
#define SB_LEVEL_W  5
#define SB_SIGN     8
#define HDR_FORMAT  20
#define HDR_LEVELS  24
#define TRACE_ALIGN 128
#define UNSAT_BITS  15

/* ----------------------------------------------------------------------------
 * CRC types and transport-block lengths
 * -------------------------------------------------------------------------- */
#define CRC_NONE    0
#define CRC_24A     1
#define CRC_24B     2
#define CRC_16      3
#define CB_CRC_BITS 24
#define PART_ALIGN  8
#define SHARE_MIN   8

typedef struct {
    int rows;
    int cols;
    int edges;
    int kb;
    int order[ROW_MAX];
    int deg[ROW_MAX];
    int first_edge[ROW_MAX];
    int read_col[ROW_MAX][DEG_MAX];
    int read_edge[ROW_MAX][DEG_MAX];
    int write_pos[ROW_MAX][DEG_MAX];
    int edge_row[EDGE_MAX];
    int edge_col[EDGE_MAX];
    int shift[NUM_SETS][EDGE_MAX];
    int period[ROW_INDEX];
    int tail[ROW_INDEX];
    int last_write[ROW_INDEX][ROW_MAX];
} graph_t;

typedef struct {
    int      used;
    /* descriptor */
    int      job_id, bg, zc, qm, e, rv, ncb, filler, crc_type, llr_scale;
    uint64_t sb_addr;
    int      new_data, et_enable, min_iter, max_iter, ofs_bank;
    uint64_t deadline;
    int      et_layer;
    int      stored;
    int      sb_format;
    int      sb_levels[SB_LEVELS];
    /* inputs */
    int8_t  *llr;
    int      packet;
    int      read_error, write_error;
    /* derived */
    int      valid;
    int      set, k, kprime, n, ncol, kb, k0, pf0, pf1;
    int     *pos;
    int     *value;
    int32_t *new_sum;
    uint8_t *covered;
    int8_t  *combined;
    int8_t  *app_load;
    int      rows;
    uint8_t  coverage[COL_MAX];
    int      prepared, finished;
    int      code, flags;
    int      sb_mode;
    uint8_t *sb_image;
    int      sb_bytes;
    /* decode */
    int      decodable;
    uint8_t  entries[ITER_MAX][EDGE_MAX];
    int      iters_run_max;
    int      et_pass[ITER_MAX + 1];
    uint8_t *hard;
    int      wr_count;
    int     *wr_iter, *wr_row, *wr_col, *wr_cycle;
    int8_t  *wr_data;
    int      wr_per_iter;
    int      wr_through[ROW_MAX];
    /* clean-row counter after each position, and the layer-level stop */
    uint8_t  clean_run[ITER_MAX + 1][ROW_MAX];
    int      layer_iter, layer_pos;
    uint8_t *hard_stop;
    /* result */
    int      cap, iters, et_iter, cycles, decoded;
    int      stop_pos, layer_end;
    /* transport-block marking */
    int      tb_mark, tb_context, cb_index, cb_count;
    int      tb_stepped;
    /* convergence trace: per position of each iteration, the rows of odd
     * written parity and the written signs that differ from the read ones,
     * over the job's own Zc lanes */
    int      trace;
    uint64_t trace_addr;
    uint32_t row_unsat[ITER_MAX + 1][ROW_MAX];
    uint32_t row_flips[ITER_MAX + 1][ROW_MAX];
} job_t;

typedef struct {
    int      open;
    int      next_index;
    int      count;
    int      kprime;
    int      incomplete;
    uint32_t state;
} tb_context_t;

typedef struct {
    int      used;
    uint64_t addr;
    uint8_t  bytes[SB_BYTES];
} sbuf_t;

static graph_t  graph[NUM_BG];
static int      t_start_cycles;
static int      loaded;
static int      cfg_lanes = 384, cfg_zc_max = 384, cfg_e_max = 32768;
static int      verbose;
static char     error_text[512];
static job_t   *jobs[JOB_SLOTS];
static sbuf_t  *sbufs[SB_SLOTS];
static uint8_t  ofs_stage[OFS_BYTES_1];
static uint8_t  ofs_bank_image[2][OFS_BYTES_1];
static int      ofs_bank_ok[2];
static int      ofs_bank_format[2];
static tb_context_t tb_contexts[SK_TB_CONTEXTS];

static void fail(const char *fmt, ...)
{
    va_list ap;
    va_start(ap, fmt);
    vsnprintf(error_text, sizeof error_text, fmt, ap);
    va_end(ap);
    if (verbose)
        fprintf(stderr, "sk_model: %s\n", error_text);
}

const char *sk_model_error(void) { return error_text; }

int sk_model_verbose(int level)
{
    int old = verbose;
    verbose = level;
    return old;
}

static int sat(int v, int limit)
{
    if (v > limit)
        return limit;
    if (v < -limit)
        return -limit;
    return v;
}

/* ============================================================================
 * Package reader
 * The schedule package lists packed constants highest index first, so each
 * braced literal list is reversed into ascending flattened order.
 * ========================================================================== */
typedef struct {
    char     name[64];
    int64_t *values;
    int      count;
} param_t;

static param_t params[160];
static int     param_count;

static int is_ident(int c)
{
    return (c >= 'A' && c <= 'Z') || (c >= 'a' && c <= 'z') || (c >= '0' && c <= '9') || c == '_';
}

static int digit_value(int c)
{
    if (c >= '0' && c <= '9')
        return c - '0';
    if (c >= 'a' && c <= 'f')
        return c - 'a' + 10;
    if (c >= 'A' && c <= 'F')
        return c - 'A' + 10;
    return -1;
}

static void strip_comments(char *text)
{
    char *p = text;
    while (*p) {
        if (p[0] == '/' && p[1] == '/') {
            while (*p && *p != '\n')
                *p++ = ' ';
        } else if (p[0] == '/' && p[1] == '*') {
            while (*p && !(p[0] == '*' && p[1] == '/'))
                *p++ = ' ';
            if (*p) {
                p[0] = ' ';
                p[1] = ' ';
                p += 2;
            }
        } else {
            p++;
        }
    }
}

static int parse_literals(const char *start, const char *end, param_t *param)
{
    int      capacity = 64;
    int      braced = 0;
    const char *p = start;
    param->values = (int64_t *)malloc(sizeof(int64_t) * capacity);
    param->count = 0;
    while (p < end) {
        int     have = 0;
        int64_t value = 0;
        if (*p == '{')
            braced = 1;
        if ((*p >= 'A' && *p <= 'Z') || (*p >= 'a' && *p <= 'z') || *p == '_') {
            while (p < end && is_ident(*p))
                p++;
            continue;
        }
        if ((*p >= '0' && *p <= '9') || *p == '\'') {
            int64_t plain = 0;
            while (p < end && ((*p >= '0' && *p <= '9') || *p == '_')) {
                if (*p != '_')
                    plain = plain * 10 + (*p - '0');
                p++;
            }
            if (p < end && *p == '\'') {
                int base = 10;
                int digits = 0;
                p++;
                if (*p == 's' || *p == 'S')
                    p++;
                switch (*p) {
                case 'd': case 'D': base = 10; break;
                case 'h': case 'H': base = 16; break;
                case 'b': case 'B': base = 2; break;
                case 'o': case 'O': base = 8; break;
                default: return -1;
                }
                p++;
                while (p < end && (digit_value(*p) >= 0 || *p == '_')) {
                    if (*p != '_') {
                        value = value * base + digit_value(*p);
                        digits++;
                    }
                    p++;
                }
                /* flag vectors wider than a word are not needed */
                have = !(base == 2 && digits > 62);
            } else {
                value = plain;
                have = 1;
            }
            if (have) {
                if (param->count == capacity) {
                    capacity *= 2;
                    param->values = (int64_t *)realloc(param->values, sizeof(int64_t) * capacity);
                }
                param->values[param->count++] = value;
            }
            continue;
        }
        p++;
    }
    if (braced) {
        for (int i = 0; i < param->count / 2; i++) {
            int64_t t = param->values[i];
            param->values[i] = param->values[param->count - 1 - i];
            param->values[param->count - 1 - i] = t;
        }
    }
    return 0;
}

static int read_package(const char *path)
{
    FILE *f = fopen(path, "rb");
    long  size;
    char *text;
    char *p;
    if (!f) {
        fail("cannot open %s", path);
        return -1;
    }
    fseek(f, 0, SEEK_END);
    size = ftell(f);
    fseek(f, 0, SEEK_SET);
    text = (char *)malloc(size + 1);
    if (fread(text, 1, size, f) != (size_t)size) {
        fclose(f);
        free(text);
        fail("cannot read %s", path);
        return -1;
    }
    text[size] = 0;
    fclose(f);
    strip_comments(text);

    for (int i = 0; i < param_count; i++)
        free(params[i].values);
    param_count = 0;

    p = text;
    while ((p = strstr(p, "localparam")) != NULL) {
        char *eq;
        char *semi;
        char *q;
        int   depth = 0;
        char  name[64] = "";
        if ((p > text && is_ident(p[-1])) || is_ident(p[10])) {
            p += 10;
            continue;
        }
        p += 10;
        eq = strchr(p, '=');
        if (!eq)
            break;
        for (q = p; q < eq; q++) {
            if (*q == '[')
                depth++;
            else if (*q == ']')
                depth--;
            else if (depth == 0 && is_ident(*q) && !is_ident(q[-1])) {
                int n = 0;
                while (is_ident(q[n]) && n < 63)
                    n++;
                memcpy(name, q, n);
                name[n] = 0;
                q += n - 1;
            }
        }
        semi = strchr(eq, ';');
        if (!semi)
            break;
        if (param_count < (int)(sizeof params / sizeof params[0])) {
            param_t *param = &params[param_count];
            snprintf(param->name, sizeof param->name, "%s", name);
            if (parse_literals(eq + 1, semi, param) == 0)
                param_count++;
        }
        p = semi + 1;
    }
    free(text);
    return 0;
}

static const param_t *find_param(const char *name, int count)
{
    for (int i = 0; i < param_count; i++) {
        if (strcmp(params[i].name, name) == 0) {
            if (params[i].count < count) {
                fail("table %s holds %d values, %d expected", name, params[i].count, count);
                return NULL;
            }
            return &params[i];
        }
    }
    fail("table %s not found", name);
    return NULL;
}

#define PARAM(var, name, count)              \
    const param_t *var = find_param(name, count); \
    if (!var)                                \
        return -1

static int build_graphs(void)
{
    PARAM(p_tstart, "T_START", 1);
    PARAM(p_rows, "BG_ROWS", 2);
    PARAM(p_cols, "BG_COLS", 2);
    PARAM(p_edges, "BG_EDGES", 2);
    PARAM(p_kb, "KB", 2);
    PARAM(p_order, "ROW_ORDER", 2 * ROW_MAX);
    PARAM(p_deg, "ROW_DEG", 2 * ROW_MAX);
    PARAM(p_first, "ROW_FIRST_EDGE", 2 * ROW_MAX);
    PARAM(p_slot, "ROW_SLOT", 2 * ROW_MAX);
    PARAM(p_scol, "SLOT_COL", 2 * EDGE_MAX);
    PARAM(p_sedge, "SLOT_EDGE", 2 * EDGE_MAX);
    PARAM(p_srow, "SLOT_ROW", 2 * EDGE_MAX);
    PARAM(p_swpos, "SLOT_WRITE_POS", 2 * EDGE_MAX);
    PARAM(p_shift, "EDGE_SHIFT", 2 * NUM_SETS * EDGE_MAX);
    PARAM(p_period, "P_TABLE", 2 * ROW_INDEX);
    PARAM(p_tail, "T_TAIL_TABLE", 2 * ROW_INDEX);

    t_start_cycles = (int)p_tstart->values[0];
    for (int bg = 0; bg < NUM_BG; bg++) {
        graph_t *g = &graph[bg];
        int      seen[ROW_MAX];
        memset(g, 0, sizeof *g);
        memset(seen, 0, sizeof seen);
        g->rows = (int)p_rows->values[bg];
        g->cols = (int)p_cols->values[bg];
        g->edges = (int)p_edges->values[bg];
        g->kb = (int)p_kb->values[bg];
        if (g->rows < ROWS_MIN || g->rows > ROW_MAX || g->cols > COL_MAX || g->edges > EDGE_MAX) {
            fail("BG%d geometry out of range", bg + 1);
            return -1;
        }
        for (int i = 0; i < g->rows; i++) {
            int r = (int)p_order->values[bg * ROW_MAX + i];
            if (r < 0 || r >= g->rows || seen[r]) {
                fail("BG%d row order is not a permutation", bg + 1);
                return -1;
            }
            seen[r] = 1;
            g->order[i] = r;
        }
        for (int r = 0; r < g->rows; r++) {
            int slot = (int)p_slot->values[bg * ROW_MAX + r];
            int used[DEG_MAX];
            g->deg[r] = (int)p_deg->values[bg * ROW_MAX + r];
            g->first_edge[r] = (int)p_first->values[bg * ROW_MAX + r];
            if (g->deg[r] < 3 || g->deg[r] > DEG_MAX) {
                fail("BG%d row %d degree %d out of range", bg + 1, r, g->deg[r]);
                return -1;
            }
            memset(used, 0, sizeof used);
            for (int j = 0; j < g->deg[r]; j++) {
                int s = bg * EDGE_MAX + slot + j;
                int e = (int)p_sedge->values[s];
                int w = (int)p_swpos->values[s];
                g->read_col[r][j] = (int)p_scol->values[s];
                g->read_edge[r][j] = e;
                g->write_pos[r][j] = w;
                if ((int)p_srow->values[s] != r || e < g->first_edge[r] ||
                    e >= g->first_edge[r] + g->deg[r] || w < 0 || w >= g->deg[r] || used[w]) {
                    fail("BG%d row %d slot table inconsistent", bg + 1, r);
                    return -1;
                }
                used[w] = 1;
                g->edge_row[e] = r;
                g->edge_col[e] = g->read_col[r][j];
            }
        }
        /* edge ids ascend with the column within a row */
        for (int e = 1; e < g->edges; e++) {
            if (g->edge_row[e] == g->edge_row[e - 1] && g->edge_col[e] <= g->edge_col[e - 1]) {
                fail("BG%d edge %d out of column order", bg + 1, e);
                return -1;
            }
        }
        for (int s = 0; s < NUM_SETS; s++)
            for (int e = 0; e < EDGE_MAX; e++)
                g->shift[s][e] = (int)p_shift->values[(bg * NUM_SETS + s) * EDGE_MAX + e];
        for (int r = 0; r < ROW_INDEX; r++) {
            g->period[r] = (int)p_period->values[bg * ROW_INDEX + r];
            g->tail[r] = (int)p_tail->values[bg * ROW_INDEX + r];
        }
    }
    return 0;
}

/* ============================================================================
 * Set-up and table queries
 * ========================================================================== */
static void build_last_writes(void);

int sk_model_init(const char *sched_pkg_path, int lanes, int zc_max, int e_max)
{
    loaded = 0;
    if (read_package(sched_pkg_path) != 0)
        return -1;
    if (build_graphs() != 0)
        return -1;
    build_last_writes();
    cfg_lanes = lanes;
    cfg_zc_max = zc_max;
    cfg_e_max = e_max;
    loaded = 1;
    sk_model_reset();
    return 0;
}

void sk_model_reset(void)
{
    for (int i = 0; i < JOB_SLOTS; i++)
        if (jobs[i])
            sk_model_job_close(i);
    ofs_bank_ok[0] = 0;
    ofs_bank_ok[1] = 0;
    ofs_bank_format[0] = 0;
    ofs_bank_format[1] = 0;
    sk_model_tb_reset();
}

int sk_model_t_start(void) { return t_start_cycles; }

static int rows_ok(int bg, int rows)
{
    return loaded && bg >= 0 && bg < NUM_BG && rows >= ROWS_MIN && rows <= graph[bg].rows;
}

int sk_model_period(int bg, int rows) { return rows_ok(bg, rows) ? graph[bg].period[rows] : -1; }
int sk_model_tail(int bg, int rows) { return rows_ok(bg, rows) ? graph[bg].tail[rows] : -1; }

int sk_model_decode_time(int bg, int rows, int iters)
{
    if (!rows_ok(bg, rows))
        return -1;
    return t_start_cycles + iters * graph[bg].period[rows] + graph[bg].tail[rows];
}

int sk_model_zc_set(int zc)
{
    static const int bases[NUM_SETS] = {2, 3, 5, 7, 9, 11, 13, 15};
    for (int s = 0; s < NUM_SETS; s++)
        for (int z = bases[s]; z <= ZC_LIMIT; z *= 2)
            if (z == zc)
                return s;
    return -1;
}

int sk_model_shift(int bg, int set, int edge) { return graph[bg].shift[set][edge]; }
int sk_model_row_order(int bg, int index) { return graph[bg].order[index]; }
int sk_model_row_deg(int bg, int row) { return graph[bg].deg[row]; }
int sk_model_read_edge(int bg, int row, int position) { return graph[bg].read_edge[row][position]; }
int sk_model_graph_rows(int bg) { return graph[bg].rows; }
int sk_model_graph_edges(int bg) { return graph[bg].edges; }
int sk_model_edge_row(int bg, int edge) { return graph[bg].edge_row[edge]; }
int sk_model_edge_col(int bg, int edge) { return graph[bg].edge_col[edge]; }

/* ============================================================================
 * Cycle rules of the decode pipeline
 * Replays the read-side rules (one read a cycle, column scoreboard, write
 * window of the previous row, iteration start S_k) and returns the cycle of
 * every APP write relative to the decode start.
 * ========================================================================== */
/* reads held by a busy column up to the cycle of its write, and last reads
 * held by the write window of the previous row, counted by the last replay */
static int sched_events[2];

static int schedule_cycles(int bg, int rows, int period, int iters, int *write_cycle, int *last_write,
                           int *row_write)
{
    const graph_t *g = &graph[bg];
    int ready[COL_MAX];
    int cycle = -1;
    int prev_last = -1000000;
    int prev_deg = 0;
    int n = 0;
    sched_events[0] = 0;
    sched_events[1] = 0;
    for (int c = 0; c < COL_MAX; c++)
        ready[c] = -1000000;
    for (int k = 1; k <= iters; k++) {
        int start = t_start_cycles + (k - 1) * period;
        int first = 1;
        int pos = 0;
        for (int i = 0; i < g->rows; i++) {
            int r = g->order[i];
            int d = g->deg[r];
            int t_last = 0;
            if (r >= rows)
                continue;
            for (int j = 0; j < d; j++) {
                int c = g->read_col[r][j];
                int t = cycle + 1;
                int held = t;
                if (first && held < start)
                    held = start;
                if (t < ready[c])
                    t = ready[c];
                if (first && t < start)
                    t = start;
                if (t == ready[c] && t > held)
                    sched_events[0]++;
                if (j == d - 1 && t < prev_last + prev_deg) {
                    t = prev_last + prev_deg;
                    sched_events[1]++;
                }
                first = 0;
                cycle = t;
                ready[c] = 1000000000;
                t_last = t;
            }
            for (int w = 0; w < d; w++) {
                int c = g->read_col[r][g->write_pos[r][w]];
                int wc = t_last + WRITE_DELAY + w;
                ready[c] = wc + 1;
                if (write_cycle)
                    write_cycle[n] = wc;
                n++;
                if (last_write)
                    last_write[k] = wc;
                if (row_write)
                    row_write[(k - 1) * ROW_MAX + pos] = wc;
            }
            pos++;
            prev_last = t_last;
            prev_deg = d;
        }
    }
    return n;
}

/* Pipeline events of a decode of iters iterations: kind 0 counts reads held
 * by a busy column that issue in the cycle after its write, kind 1 counts
 * last reads held by the write window of the previous row. */
int sk_model_sched_events(int bg, int rows, int iters, int kind)
{
    int last_write[ITER_MAX + 2];
    if (!rows_ok(bg, rows) || iters < 1 || iters > ITER_MAX || kind < 0 || kind > 1)
        return -1;
    schedule_cycles(bg, rows, graph[bg].period[rows], iters, NULL, last_write, NULL);
    return sched_events[kind];
}

/* Returns 0 when the replayed cycles end every iteration k <= iters exactly at
 * T(bg, rows, k) and the period is the smallest that does so, else the first
 * failing k (or iters + 1 when a smaller period would also fit). */
int sk_model_timing_check(int bg, int rows, int iters)
{
    int last_write[ITER_MAX + 2];
    int period;
    if (!rows_ok(bg, rows) || iters < 1 || iters > ITER_MAX)
        return -1;
    period = graph[bg].period[rows];
    schedule_cycles(bg, rows, period, iters, NULL, last_write, NULL);
    for (int k = 1; k <= iters; k++)
        if (last_write[k] + 1 != sk_model_decode_time(bg, rows, k))
            return k;
    if (iters >= 3 && period > 1) {
        int base;
        int periodic = 1;
        schedule_cycles(bg, rows, period - 1, iters, NULL, last_write, NULL);
        base = last_write[1] - (period - 1);
        for (int k = 2; k <= iters; k++)
            if (last_write[k] - k * (period - 1) != base)
                periodic = 0;
        if (periodic)
            return iters + 1;
    }
    return 0;
}

/* ----------------------------------------------------------------------------
 * Last write of each schedule position
 * W(bg, R, b) is the offset of the last write of position b from its own
 * iteration start. A replay of ITER_MAX iterations must give the same offset
 * in every one of them, else the entry is held at -1.
 * -------------------------------------------------------------------------- */
static void build_last_writes(void)
{
    static int row_write[ITER_MAX * ROW_MAX];
    for (int bg = 0; bg < NUM_BG; bg++) {
        graph_t *g = &graph[bg];
        for (int rows = 0; rows < ROW_INDEX; rows++)
            for (int b = 0; b < ROW_MAX; b++)
                g->last_write[rows][b] = -1;
        for (int rows = ROWS_MIN; rows <= g->rows; rows++) {
            int period = g->period[rows];
            schedule_cycles(bg, rows, period, ITER_MAX, NULL, NULL, row_write);
            for (int b = 0; b < rows; b++) {
                int w = row_write[b] - t_start_cycles;
                for (int k = 2; k <= ITER_MAX; k++)
                    if (row_write[(k - 1) * ROW_MAX + b] - t_start_cycles - (k - 1) * period != w)
                        w = -1;
                g->last_write[rows][b] = w;
            }
        }
    }
}

int sk_model_sched_w(int bg, int rows, int pos)
{
    if (!rows_ok(bg, rows) || pos < 0 || pos >= rows)
        return -1;
    return graph[bg].last_write[rows][pos];
}

/* T(bg, R, k, b): the cycle after the last write of position b of iteration k */
static int stop_time(int bg, int rows, int iters, int pos)
{
    if (pos == rows - 1)
        return sk_model_decode_time(bg, rows, iters);
    return t_start_cycles + (iters - 1) * graph[bg].period[rows] + graph[bg].last_write[rows][pos] + 1;
}

/* ============================================================================
 * Offset banks
 * ========================================================================== */
static uint32_t crc32_update(uint32_t crc, const uint8_t *data, int length)
{
    for (int i = 0; i < length; i++) {
        crc ^= data[i];
        for (int b = 0; b < 8; b++)
            crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
    }
    return crc;
}

uint32_t sk_model_crc32(const uint8_t *data, int length)
{
    return crc32_update(0xFFFFFFFFu, data, length) ^ 0xFFFFFFFFu;
}

void sk_model_ofs_clear(void) { memset(ofs_stage, 0, sizeof ofs_stage); }

void sk_model_ofs_byte(int index, int value)
{
    if (index >= 0 && index < OFS_BYTES_1)
        ofs_stage[index] = (uint8_t)value;
}

/* A format-1 checksum also covers one tag byte after the image, so it never
 * matches a load started as format 0. */
uint32_t sk_model_ofs_crc(int format)
{
    static const uint8_t tag = OFS_TAG_1;
    uint32_t crc;
    if (format == 0)
        return sk_model_crc32(ofs_stage, OFS_BYTES_0);
    if (format != 1)
        return 0;
    crc = crc32_update(0xFFFFFFFFu, ofs_stage, OFS_BYTES_1);
    crc = crc32_update(crc, &tag, 1);
    return crc ^ 0xFFFFFFFFu;
}

int sk_model_ofs_commit(int bank, uint32_t expected_crc, int format)
{
    if (bank < 0 || bank > 1)
        return 0;
    memcpy(ofs_bank_image[bank], ofs_stage, OFS_BYTES_1);
    ofs_bank_format[bank] = format == 1;
    ofs_bank_ok[bank] = (format == 0 || format == 1) && sk_model_ofs_crc(format) == expected_crc;
    return ofs_bank_ok[bank];
}

void sk_model_ofs_invalidate(int bank)
{
    if (bank == 0 || bank == 1)
        ofs_bank_ok[bank] = 0;
}

int sk_model_ofs_valid(int bank) { return (bank == 0 || bank == 1) ? ofs_bank_ok[bank] : 0; }

int sk_model_ofs_format(int bank)
{
    return (bank == 0 || bank == 1) && ofs_bank_ok[bank] && ofs_bank_format[bank];
}

/* Table entry: weight code in bits 7:4, offset in bits 3:0 */
static int entry_from_image(const uint8_t *image, int format, int bg, int iter, int edge)
{
    int k = iter > OFS_ITERS ? OFS_ITERS : iter;
    int index = (bg == 0 ? 0 : OFS_ITERS * EDGE_MAX) + (k - 1) * graph[bg].edges + edge;
    int byte;
    if (format == 1)
        return image[index];
    byte = image[index >> 1];
    return (index & 1) ? (byte >> 4) & 15 : byte & 15;
}

int sk_model_ofs_get(int bank, int bg, int iter, int edge)
{
    if (bank < 0 || bank > 1 || bg < 0 || bg > 1 || iter < 1 || edge < 0 ||
        edge >= graph[bg].edges)
        return -1;
    return entry_from_image(ofs_bank_image[bank], ofs_bank_format[bank], bg, iter, edge);
}

/* C2V magnitude of a minimum m under one table entry; code v is weight
 * (v XOR 8) eighths, so code 0 leaves m unchanged */
static int c2v_magnitude(int m, int entry)
{
    int weight = ((entry >> 4) & 15) ^ 8;
    int offset = entry & 15;
    int mag = ((weight * m + 4) >> 3) - offset;
    if (mag < 0)
        return 0;
    return mag > CH_MAX ? CH_MAX : mag;
}

/* ============================================================================
 * Soft buffers
 * ========================================================================== */
static sbuf_t *sb_find(uint64_t addr, int create)
{
    int free_slot = -1;
    for (int i = 0; i < SB_SLOTS; i++) {
        if (sbufs[i] && sbufs[i]->addr == addr)
            return sbufs[i];
        if (!sbufs[i] && free_slot < 0)
            free_slot = i;
    }
    if (!create || free_slot < 0)
        return NULL;
    sbufs[free_slot] = (sbuf_t *)calloc(1, sizeof(sbuf_t));
    sbufs[free_slot]->addr = addr;
    return sbufs[free_slot];
}

void sk_model_sb_set(uint64_t addr, int offset, int value)
{
    sbuf_t *b = sb_find(addr, 1);
    if (b && offset >= 0 && offset < SB_BYTES)
        b->bytes[offset] = (uint8_t)value;
}

int sk_model_sb_get(uint64_t addr, int offset)
{
    sbuf_t *b = sb_find(addr, 0);
    if (!b || offset < 0 || offset >= SB_BYTES)
        return 0;
    return b->bytes[offset];
}

void sk_model_sb_forget(uint64_t addr)
{
    for (int i = 0; i < SB_SLOTS; i++) {
        if (sbufs[i] && sbufs[i]->addr == addr) {
            free(sbufs[i]);
            sbufs[i] = NULL;
        }
    }
}

/* ----------------------------------------------------------------------------
 * 4-bit codes
 * Level 0 is always 0, so code (1, 0) reads as 0 and is never formed.
 * -------------------------------------------------------------------------- */
static int sb_levels_ok(const int *levels)
{
    for (int i = 1; i < SB_LEVELS; i++)
        if (levels[i] <= levels[i - 1])
            return 0;
    return 1;
}

static int sb_quantize(int value, const int *levels)
{
    int magnitude = value < 0 ? -value : value;
    int index = 0;
    for (int i = 1; i < SB_LEVELS; i++)
        if (magnitude >= (levels[i - 1] + levels[i] + 1) / 2)
            index++;
    return (value < 0 && index > 0 ? SB_SIGN : 0) | index;
}

static int sb_dequantize(int code, const int *levels)
{
    int magnitude = levels[code & (SB_LEVELS - 1)];
    return (code & SB_SIGN) ? -magnitude : magnitude;
}

static void sb_level_table(int *levels, int l1, int l2, int l3, int l4, int l5, int l6, int l7)
{
    const int given[SB_LEVELS - 1] = {l1, l2, l3, l4, l5, l6, l7};
    levels[0] = 0;
    for (int i = 1; i < SB_LEVELS; i++)
        levels[i] = given[i - 1] & ((1 << SB_LEVEL_W) - 1);
}

int sk_model_sb_quantize(int value, int l1, int l2, int l3, int l4, int l5, int l6, int l7)
{
    int levels[SB_LEVELS];
    sb_level_table(levels, l1, l2, l3, l4, l5, l6, l7);
    return sb_quantize(value, levels);
}

int sk_model_sb_dequantize(int code, int l1, int l2, int l3, int l4, int l5, int l6, int l7)
{
    int levels[SB_LEVELS];
    sb_level_table(levels, l1, l2, l3, l4, l5, l6, l7);
    return sb_dequantize(code, levels);
}

int sk_model_sb_levels_valid(int l1, int l2, int l3, int l4, int l5, int l6, int l7)
{
    int levels[SB_LEVELS];
    sb_level_table(levels, l1, l2, l3, l4, l5, l6, l7);
    return sb_levels_ok(levels);
}

static uint32_t get32(const uint8_t *p) { return p[0] | (p[1] << 8) | (p[2] << 16) | ((uint32_t)p[3] << 24); }

static void put32(uint8_t *p, uint32_t v)
{
    p[0] = v & 255;
    p[1] = (v >> 8) & 255;
    p[2] = (v >> 16) & 255;
    p[3] = (v >> 24) & 255;
}

/* ============================================================================
 * Jobs
 * ========================================================================== */
static job_t *job_get(int h)
{
    if (h < 0 || h >= JOB_SLOTS)
        return NULL;
    return jobs[h];
}

int sk_model_job_open(int job_id, int bg, int zc, int qm, int e, int rv, int ncb,
                      int filler, int crc_type, int llr_scale, uint64_t sb_addr,
                      int new_data, int et_enable, int min_iter, int max_iter,
                      int ofs_bank, uint64_t deadline)
{
    int    h;
    job_t *j;
    for (h = 0; h < JOB_SLOTS; h++)
        if (!jobs[h])
            break;
    if (h == JOB_SLOTS) {
        fail("no free job slot");
        return -1;
    }
    j = (job_t *)calloc(1, sizeof(job_t));
    jobs[h] = j;
    j->used = 1;
    j->job_id = job_id & 0xFFFF;
    j->bg = bg & 1;
    j->zc = zc;
    j->qm = qm;
    j->e = e;
    j->rv = rv & 3;
    j->ncb = ncb;
    j->filler = filler;
    j->crc_type = crc_type & 3;
    j->llr_scale = llr_scale & 255;
    j->sb_addr = sb_addr;
    j->new_data = new_data & 1;
    j->et_enable = et_enable & 1;
    j->min_iter = min_iter;
    j->max_iter = max_iter;
    j->ofs_bank = ofs_bank & 1;
    j->deadline = deadline;
    j->llr = (int8_t *)calloc(e > 0 ? e : 1, 1);
    j->packet = SK_PKT_OK;
    return h;
}

void sk_model_job_llr(int h, int index, int value)
{
    job_t *j = job_get(h);
    if (j && index >= 0 && index < j->e)
        j->llr[index] = (int8_t)value;
}

void sk_model_job_llr_block(int h, const int8_t *values, int count)
{
    job_t *j = job_get(h);
    if (!j)
        return;
    if (count > j->e)
        count = j->e;
    memcpy(j->llr, values, count);
}

void sk_model_job_packet(int h, int outcome)
{
    job_t *j = job_get(h);
    if (j)
        j->packet = outcome;
}

void sk_model_job_inject(int h, int read_error, int write_error)
{
    job_t *j = job_get(h);
    if (j) {
        j->read_error = read_error;
        j->write_error = write_error;
    }
}

void sk_model_job_sb_format(int h, int format, int l1, int l2, int l3, int l4, int l5, int l6,
                            int l7)
{
    job_t *j = job_get(h);
    if (!j)
        return;
    if (j->prepared) {
        fail("job %d: soft-buffer format set after prepare", h);
        return;
    }
    j->sb_format = format & 1;
    sb_level_table(j->sb_levels, l1, l2, l3, l4, l5, l6, l7);
}

void sk_model_job_et_layer(int h, int et_layer)
{
    job_t *j = job_get(h);
    if (!j)
        return;
    if (j->prepared) {
        fail("job %d: et_layer set after prepare", h);
        return;
    }
    j->et_layer = et_layer & 1;
}

void sk_model_job_stored(int h, int stored)
{
    job_t *j = job_get(h);
    if (!j)
        return;
    if (j->prepared) {
        fail("job %d: stored bit set after prepare", h);
        return;
    }
    j->stored = stored & 1;
}

void sk_model_job_tb(int h, int tb_mark, int tb_context, int cb_index, int cb_count)
{
    job_t *j = job_get(h);
    if (!j)
        return;
    if (j->prepared) {
        fail("job %d: TB marking set after prepare", h);
        return;
    }
    j->tb_mark = tb_mark & 1;
    j->tb_context = tb_context & (SK_TB_CONTEXTS - 1);
    j->cb_index = cb_index & 255;
    j->cb_count = cb_count & 255;
}

void sk_model_job_trace(int h, int trace, uint64_t trace_addr)
{
    job_t *j = job_get(h);
    if (!j)
        return;
    if (j->prepared) {
        fail("job %d: trace set after prepare", h);
        return;
    }
    j->trace = trace & 1;
    j->trace_addr = trace_addr & ((1ull << 40) - 1);
}

void sk_model_job_close(int h)
{
    job_t *j = job_get(h);
    if (!j)
        return;
    free(j->llr);
    free(j->pos);
    free(j->value);
    free(j->new_sum);
    free(j->covered);
    free(j->combined);
    free(j->app_load);
    free(j->sb_image);
    free(j->hard);
    free(j->hard_stop);
    free(j->wr_iter);
    free(j->wr_row);
    free(j->wr_col);
    free(j->wr_cycle);
    free(j->wr_data);
    free(j);
    jobs[h] = NULL;
}

/* ----------------------------------------------------------------------------
 * Descriptor checks and derived values
 * -------------------------------------------------------------------------- */
static int job_kprime(const job_t *j) { return (j->bg == 0 ? 22 : 10) * j->zc - j->filler; }

/* codeblock CRC length L and TB CRC length L_TB */
static int tb_cb_crc_bits(const job_t *j) { return j->cb_count > 1 ? CB_CRC_BITS : 0; }

static int tb_crc_bits(const job_t *j)
{
    if (j->cb_count == 1 && j->crc_type == CRC_16)
        return 16;
    return 24;
}

/* A TB of several codeblocks carries CRC24A, a single codeblock's TB CRC is
 * the codeblock CRC itself. */
static int tb_crc_type(const job_t *j) { return j->cb_count > 1 ? CRC_24A : j->crc_type; }

static int tb_part_bits(const job_t *j) { return job_kprime(j) - tb_cb_crc_bits(j); }

static int tb_share_bits(const job_t *j)
{
    int share = tb_part_bits(j);
    if (j->cb_index == j->cb_count - 1)
        share -= tb_crc_bits(j);
    return share < 0 ? 0 : share;
}

static int tb_marking_ok(const job_t *j)
{
    int part = tb_part_bits(j);
    if (j->cb_count < 1 || j->cb_index >= j->cb_count)
        return 0;
    if (j->cb_count > 1 && j->crc_type != CRC_24B)
        return 0;
    if (j->cb_count == 1 && j->crc_type != CRC_24A && j->crc_type != CRC_16)
        return 0;
    if (part - tb_crc_bits(j) < SHARE_MIN || part % PART_ALIGN != 0)
        return 0;
    return 1;
}

static int descriptor_ok(job_t *j)
{
    int kb_full = j->bg == 0 ? 22 : 10;
    int ncol = j->bg == 0 ? 66 : 50;
    if (j->set < 0 || j->zc > cfg_zc_max)
        return 0;
    if (j->stored && j->new_data)
        return 0;

    /* qm and e have no effect on a stored job */
    if (!j->stored) {
        if (!(j->qm == 1 || j->qm == 2 || j->qm == 4 || j->qm == 6 || j->qm == 8))
            return 0;
        if (j->e < 1 || j->e > cfg_e_max || j->e % j->qm != 0)
            return 0;
    }
    if (j->ncb <= kb_full * j->zc - 2 * j->zc || j->ncb > ncol * j->zc)
        return 0;
    if (j->filler < 0 || j->filler >= kb_full * j->zc - 2 * j->zc)
        return 0;
    if (j->min_iter < 1 || j->max_iter < j->min_iter || j->max_iter > ITER_MAX)
        return 0;
    if (j->sb_addr & 511)
        return 0;
    if (j->tb_mark && !tb_marking_ok(j))
        return 0;
    if (j->sb_format && !sb_levels_ok(j->sb_levels))
        return 0;
    if (j->trace && (j->trace_addr % TRACE_ALIGN) != 0)
        return 0;
    return 1;
}

static void derive(job_t *j)
{
    static const int k0_num[2][4] = {{0, 17, 33, 56}, {0, 13, 25, 43}};
    int ncol_cw;
    j->set = sk_model_zc_set(j->zc);
    j->kb = j->bg == 0 ? 22 : 10;
    ncol_cw = j->bg == 0 ? 66 : 50;
    j->ncol = graph[j->bg].cols;
    j->k = j->kb * j->zc;
    j->n = ncol_cw * j->zc;
    j->kprime = j->k - j->filler;
    j->pf0 = j->kprime - 2 * j->zc;
    j->pf1 = j->k - 2 * j->zc;
    j->k0 = 0;
    if (j->zc > 0 && j->rv > 0)
        j->k0 = (int)(((int64_t)k0_num[j->bg][j->rv] * j->ncb) / j->n) * j->zc;
}

/* ----------------------------------------------------------------------------
 * Rate recovery: scale, deinterleave, position map and repetition sums
 * -------------------------------------------------------------------------- */
static void rate_recover(job_t *j)
{
    int h_len = j->e / j->qm;
    int pos = 0;
    j->pos = (int *)calloc(j->e, sizeof(int));
    j->value = (int *)calloc(j->e, sizeof(int));
    j->new_sum = (int32_t *)calloc(j->ncb, sizeof(int32_t));
    j->covered = (uint8_t *)calloc(j->ncb, 1);

    for (int s = 0; s < j->e; s++) {
        int scaled = ((int)j->llr[s] * j->llr_scale + 8) >> 4;
        int i = s % j->qm;
        int jj = s / j->qm;
        j->value[i * h_len + jj] = sat(scaled, CH_MAX);
    }

    pos = j->k0;
    for (int k = 0; k < j->e;) {
        if (!(pos >= j->pf0 && pos < j->pf1)) {
            j->pos[k] = pos;
            j->new_sum[pos] += j->value[k];
            j->covered[pos] = 1;
            k++;
        }
        pos++;
        if (pos == j->ncb)
            pos = 0;
    }
}

static int sext6(int byte)
{
    int v = byte & 63;
    return v >= 32 ? v - 64 : v;
}

/* ----------------------------------------------------------------------------
 * Stored form of a position: a byte, or a nibble of byte 32 + p / 2
 * -------------------------------------------------------------------------- */
static int sb_span_bytes(const job_t *j)
{
    if (j->sb_format)
        return 32 * (1 + (j->ncb + 63) / 64);
    return 32 * (1 + (j->ncb + 31) / 32);
}

static int sb_stored(const job_t *j, const uint8_t *bytes, int p)
{
    if (j->sb_format)
        return (bytes[32 + p / 2] >> (4 * (p & 1))) & 15;
    return bytes[32 + p];
}

static void sb_put(const job_t *j, uint8_t *bytes, int p, int stored)
{
    if (j->sb_format) {
        int shift = 4 * (p & 1);
        uint8_t *byte = &bytes[32 + p / 2];
        *byte = (uint8_t)((*byte & ~(15 << shift)) | ((stored & 15) << shift));
    } else {
        bytes[32 + p] = (uint8_t)stored;
    }
}

static int sb_decode(const job_t *j, int stored)
{
    return j->sb_format ? sb_dequantize(stored, j->sb_levels) : sext6(stored);
}

static int sb_encode(const job_t *j, int value)
{
    return j->sb_format ? sb_quantize(value, j->sb_levels) : (uint8_t)value;
}

/* ----------------------------------------------------------------------------
 * Soft-buffer combine, header and APP bank load
 * -------------------------------------------------------------------------- */
static void write_header(uint8_t *hdr, const job_t *j, int pending, int write_error, int zero_old,
                         const uint8_t *coverage)
{
    uint32_t cov[3] = {0, 0, 0};
    memset(hdr, 0, 32);
    put32(hdr, HDR_MAGIC | ((uint32_t)j->bg << 16) | ((uint32_t)pending << 17) |
                   ((uint32_t)write_error << 18) | ((uint32_t)zero_old << 19));
    put32(hdr + 4, (uint32_t)j->zc | ((uint32_t)j->ncb << 16));
    put32(hdr + 8, (uint32_t)j->filler);
    put32(hdr + 12, (uint32_t)j->job_id);
    for (int c = 0; c < COL_MAX; c++)
        if (coverage && coverage[c])
            cov[c >> 5] |= 1u << (c & 31);
    put32(hdr + 16, cov[0]);
    put32(hdr + 20, cov[1]);
    put32(hdr + 24, cov[2]);

    /* format and levels, which a byte-format header writes as 0 */
    if (j->sb_format) {
        hdr[2] |= 1 << (HDR_FORMAT - 16);
        for (int i = 1; i < SB_LEVELS; i++)
            hdr[HDR_LEVELS + i] = (uint8_t)j->sb_levels[i];
    }
}

/* Geometry, format and, for a 4-bit job, the levels. Level bits are reserved
 * in the byte format, so they are never compared there. */
static int header_usable(const job_t *j, const uint8_t *hdr)
{
    uint32_t dw0 = get32(hdr);
    uint32_t dw1 = get32(hdr + 4);
    uint32_t dw2 = get32(hdr + 8);
    int      usable;
    usable = (dw0 & 0xFFFF) == HDR_MAGIC && ((dw0 >> 17) & 1) == 0 && ((dw0 >> 18) & 1) == 0 &&
             (int)((dw0 >> 16) & 1) == j->bg && (int)(dw1 & 0x1FF) == j->zc &&
             (int)((dw1 >> 16) & 0xFFFF) == j->ncb && (int)(dw2 & 0xFFFF) == j->filler;
    if ((int)((dw0 >> HDR_FORMAT) & 1) != j->sb_format)
        usable = 0;
    if (j->sb_format)
        for (int i = 1; i < SB_LEVELS; i++)
            if ((hdr[HDR_LEVELS + i] & ((1 << SB_LEVEL_W) - 1)) != j->sb_levels[i])
                usable = 0;
    return usable;
}

/* Active rows from the coverage, Numerics Specification section 3.7 */
static void set_rows(job_t *j)
{
    int c_max = -1;
    for (int c = 0; c < COL_MAX; c++)
        if (j->coverage[c])
            c_max = c;
    j->rows = c_max - j->kb + 1;
    if (j->rows < ROWS_MIN)
        j->rows = ROWS_MIN;
    if (j->rows > graph[j->bg].rows)
        j->rows = graph[j->bg].rows;
}

static void load_app(job_t *j)
{
    j->app_load = (int8_t *)calloc(COL_MAX * ZC_LIMIT, 1);
    for (int c = 2; c < j->ncol; c++) {
        for (int l = 0; l < j->zc; l++) {
            int p = (c - 2) * j->zc + l;
            if (p < j->ncb)
                j->app_load[c * ZC_LIMIT + l] = j->combined[p];
        }
    }
}

static void combine(job_t *j)
{
    sbuf_t  *old = j->new_data ? NULL : sb_find(j->sb_addr, 0);
    uint8_t  old_hdr[32];
    int      usable = 0;
    int      zero_old;
    uint8_t  old_cov[COL_MAX];

    memset(old_hdr, 0, sizeof old_hdr);
    memset(old_cov, 0, sizeof old_cov);
    if (old)
        memcpy(old_hdr, old->bytes, 32);
    if (!j->new_data) {
        usable = header_usable(j, old_hdr);
        /* A header beat with an error response is never checked. A rejected
         * header ends the read, so a later read error cannot occur. */
        if (j->read_error == SK_RERR_HEADER) {
            j->flags |= 1 << SK_FL_READ_ERROR;
            j->flags |= 1 << SK_FL_ZERO_OLD;
            usable = 0;
        } else if (!usable) {
            j->flags |= 1 << SK_FL_HDR_REJECT;
            j->flags |= 1 << SK_FL_ZERO_OLD;
        } else if (j->read_error) {
            j->flags |= 1 << SK_FL_READ_ERROR;
            j->flags |= 1 << SK_FL_ZERO_OLD;
            usable = 0;
        }
    }
    zero_old = !j->new_data && !usable;
    if (usable)
        for (int c = 0; c < COL_MAX; c++)
            old_cov[c] = (get32(old_hdr + 16 + 4 * (c >> 5)) >> (c & 31)) & 1;

    j->combined = (int8_t *)calloc(j->ncb, 1);
    for (int p = 0; p < j->ncb; p++) {
        if (p >= j->pf0 && p < j->pf1) {
            j->combined[p] = CH_MAX;
        } else {
            int o = usable ? sb_decode(j, sb_stored(j, old->bytes, p)) : 0;
            j->combined[p] = (int8_t)sat(o + j->new_sum[p], CH_MAX);
        }
    }

    for (int c = 0; c < COL_MAX; c++)
        j->coverage[c] = old_cov[c];
    for (int p = 0; p < j->ncb; p++)
        if (j->covered[p])
            j->coverage[p / j->zc + 2] = 1;
    set_rows(j);

    j->sb_bytes = sb_span_bytes(j);
    j->sb_image = (uint8_t *)calloc(j->sb_bytes, 1);
    write_header(j->sb_image, j, 0,
                 j->write_error == SK_WERR_DATA || j->write_error == SK_WERR_HEADER, zero_old,
                 j->coverage);
    for (int p = 0; p < j->ncb; p++)
        sb_put(j, j->sb_image, p, sb_encode(j, j->combined[p]));
    j->sb_mode = SK_SB_WRITTEN;
    if (j->write_error)
        j->flags |= 1 << SK_FL_WRITE_ERROR;

    /* A final header with an error response leaves the pending header over
     * the new data, so the next job rejects it. */
    if (j->write_error == SK_WERR_FINAL)
        write_header(j->sb_image, j, 1, 0, 0, j->coverage);

    /* An error on the pending header stops the data writes, so the old data
     * stays under a final header flagged with write_error. */
    {
        sbuf_t *b = sb_find(j->sb_addr, 1);
        if (b && j->write_error == SK_WERR_HEADER) {
            memset(j->sb_image + 32, 0, j->sb_bytes - 32);
            for (int p = 0; p < j->ncb; p++)
                sb_put(j, j->sb_image, p, sb_stored(j, b->bytes, p));
        }
        /* beats past the job's own span keep what an earlier job left */
        if (b)
            memcpy(b->bytes, j->sb_image, j->sb_bytes);
    }

    load_app(j);
}

/* A stored job loads the buffer as it stands and writes nothing. The first
 * event of its walk decides the outcome: an error on the header beat, then a
 * rejected header, then an error on a data beat. */
static int load_stored(job_t *j)
{
    sbuf_t  *old = sb_find(j->sb_addr, 0);
    uint8_t  hdr[32];
    int      usable;

    memset(hdr, 0, sizeof hdr);
    if (old)
        memcpy(hdr, old->bytes, 32);
    usable = header_usable(j, hdr);
    j->sb_mode = SK_SB_UNTOUCHED;
    j->new_sum = (int32_t *)calloc(j->ncb, sizeof(int32_t));
    j->covered = (uint8_t *)calloc(j->ncb, 1);
    if (j->read_error == SK_RERR_HEADER) {
        j->flags |= 1 << SK_FL_READ_ERROR;
        return 0;
    }
    if (!usable) {
        j->flags |= 1 << SK_FL_HDR_REJECT;
        return 0;
    }
    if (j->read_error) {
        j->flags |= 1 << SK_FL_READ_ERROR;
        return 0;
    }

    for (int c = 0; c < COL_MAX; c++)
        j->coverage[c] = (get32(hdr + 16 + 4 * (c >> 5)) >> (c & 31)) & 1;
    set_rows(j);

    /* the stored byte is taken whole, so a byte past 6 bits saturates */
    j->combined = (int8_t *)calloc(j->ncb, 1);
    for (int p = 0; p < j->ncb; p++) {
        int stored = sb_stored(j, old->bytes, p);
        if (p >= j->pf0 && p < j->pf1)
            j->combined[p] = CH_MAX;
        else if (j->sb_format)
            j->combined[p] = (int8_t)sb_dequantize(stored, j->sb_levels);
        else
            j->combined[p] = (int8_t)sat((int8_t)stored, CH_MAX);
    }
    load_app(j);
    return 1;
}

/* A job that ends without usable data and carries the new-data flag leaves a
 * pending header, so the next reader takes its buffer as zero. A flush header
 * with an error response sets WRITE_ERROR and leaves the old buffer as it was,
 * since the flush writes nothing else. */
static void flush_buffer(job_t *j)
{
    sbuf_t *b = sb_find(j->sb_addr, 1);
    uint8_t none[COL_MAX];
    memset(none, 0, sizeof none);
    j->sb_bytes = 32;
    j->sb_image = (uint8_t *)calloc(32, 1);
    write_header(j->sb_image, j, 1, 0, 0, none);
    j->sb_mode = SK_SB_FLUSHED;
    if (j->write_error) {
        j->flags |= 1 << SK_FL_WRITE_ERROR;
        return;
    }
    if (b)
        memcpy(b->bytes, j->sb_image, 32);
}

/* ----------------------------------------------------------------------------
 * Layered weighted offset min-sum decode
 * -------------------------------------------------------------------------- */
typedef struct {
    uint8_t  min1, min2, index;
    uint32_t signs;
} c2v_word_t;

/* The old C2V is rebuilt from the row's compressed word and the entry that
 * the edge's previous write applied, held in the side store. */
static int c2v_value(const c2v_word_t *word, int q, int entry)
{
    int mag = c2v_magnitude(q == word->index ? word->min2 : word->min1, entry);
    return ((word->signs >> q) & 1u) ? -mag : mag;
}

static void decode(job_t *j)
{
    const graph_t *g = &graph[j->bg];
    int         zc = j->zc;
    int         iters = j->max_iter;
    int         writes_per_iter = 0;
    int8_t     *app = (int8_t *)malloc(COL_MAX * ZC_LIMIT);
    c2v_word_t *store = (c2v_word_t *)calloc((size_t)ROW_MAX * zc, sizeof(c2v_word_t));
    uint8_t     side[EDGE_MAX] = {0};
    int         v2c[DEG_MAX];
    int         read_sign[DEG_MAX];
    int         n = 0;
    int         run = 0;
    int         layer = j->et_enable && j->et_layer;

    memcpy(app, j->app_load, COL_MAX * ZC_LIMIT);
    for (int i = 0, pos = 0; i < g->rows; i++) {
        if (g->order[i] < j->rows) {
            writes_per_iter += g->deg[g->order[i]];
            j->wr_through[pos++] = writes_per_iter;
        }
    }
    j->wr_per_iter = writes_per_iter;
    j->wr_count = writes_per_iter * iters;
    j->wr_iter = (int *)malloc(sizeof(int) * j->wr_count);
    j->wr_row = (int *)malloc(sizeof(int) * j->wr_count);
    j->wr_col = (int *)malloc(sizeof(int) * j->wr_count);
    j->wr_cycle = (int *)malloc(sizeof(int) * j->wr_count);
    j->wr_data = (int8_t *)malloc((size_t)j->wr_count * zc);
    j->hard = (uint8_t *)calloc((size_t)(iters + 1) * j->k, 1);
    j->hard_stop = (uint8_t *)calloc(j->k, 1);
    j->layer_iter = 0;
    j->layer_pos = 0;
    schedule_cycles(j->bg, j->rows, g->period[j->rows], iters, j->wr_cycle, NULL, NULL);

    for (int k = 1; k <= iters; k++) {
        int pass = 1;
        int pos = 0;
        for (int oi = 0; oi < g->rows; oi++) {
            int r = g->order[oi];
            int d = g->deg[r];
            int clean = 1;
            uint32_t unsat = 0;
            uint32_t flips = 0;
            if (r >= j->rows)
                continue;
            for (int lane = 0; lane < zc; lane++) {
                c2v_word_t *word = &store[r * zc + lane];
                int min1 = CH_MAX;
                int min2 = CH_MAX;
                int index = 0;
                int sign_all = 0;
                int parity = 0;
                for (int q = 0; q < d; q++) {
                    int c = g->read_col[r][q];
                    int e = g->read_edge[r][q];
                    int s = g->shift[j->set][e] % zc;
                    int a = app[c * ZC_LIMIT + (lane + s) % zc];
                    int old = k == 1 ? 0 : c2v_value(word, q, side[e]);
                    int v = a - old;
                    int m = v < 0 ? -v : v;
                    if (m > CH_MAX)
                        m = CH_MAX;
                    if (m < min1) {
                        min2 = min1;
                        min1 = m;
                        index = q;
                    } else if (m < min2) {
                        min2 = m;
                    }
                    v2c[q] = v;
                    read_sign[q] = a < 0;
                    sign_all ^= v < 0;
                }
                word->min1 = (uint8_t)min1;
                word->min2 = (uint8_t)min2;
                word->index = (uint8_t)index;
                word->signs = 0;
                for (int q = 0; q < d; q++) {
                    int c = g->read_col[r][q];
                    int e = g->read_edge[r][q];
                    int s = g->shift[j->set][e] % zc;
                    int cnew;
                    int a;
                    if (sign_all ^ (v2c[q] < 0))
                        word->signs |= 1u << q;
                    cnew = c2v_value(word, q, j->entries[k - 1][e]);
                    a = sat(v2c[q] + cnew, APP_MAX);
                    app[c * ZC_LIMIT + (lane + s) % zc] = (int8_t)a;
                    parity ^= a < 0;
                    if ((a < 0) != read_sign[q]) {
                        clean = 0;
                        flips++;
                    }
                }
                if (parity) {
                    clean = 0;
                    unsat++;
                }
            }
            j->row_unsat[k][pos] = unsat;
            j->row_flips[k][pos] = flips;
            if (!clean)
                pass = 0;
            for (int q = 0; q < d; q++)
                side[g->read_edge[r][q]] = j->entries[k - 1][g->read_edge[r][q]];
            for (int w = 0; w < d; w++) {
                int c = g->read_col[r][g->write_pos[r][w]];
                j->wr_iter[n] = k;
                j->wr_row[n] = r;
                j->wr_col[n] = c;
                memcpy(&j->wr_data[(size_t)n * zc], &app[c * ZC_LIMIT], zc);
                n++;
            }

            /* clean-row counter, saturating at R across iteration boundaries */
            run = clean ? (run < j->rows ? run + 1 : j->rows) : 0;
            j->clean_run[k][pos] = (uint8_t)run;
            if (layer && !j->layer_iter && run == j->rows &&
                (k > j->min_iter || (k == j->min_iter && pos == j->rows - 1))) {
                j->layer_iter = k;
                j->layer_pos = pos;
                for (int bit = 0; bit < j->k; bit++)
                    j->hard_stop[bit] = app[(bit / zc) * ZC_LIMIT + bit % zc] < 0;
            }
            pos++;
        }
        j->et_pass[k] = pass;
        for (int b = 0; b < j->k; b++)
            j->hard[(size_t)k * j->k + b] = app[(b / zc) * ZC_LIMIT + b % zc] < 0;
    }
    j->iters_run_max = iters;
    j->et_iter = 0;
    if (j->et_enable)
        for (int k = j->min_iter; k <= iters && !j->et_iter; k++)
            if (j->et_pass[k])
                j->et_iter = k;
    free(app);
    free(store);
}

int sk_model_job_prepare(int h)
{
    job_t *j = job_get(h);
    if (!j || !loaded)
        return -1;
    if (j->prepared)
        return j->code | j->flags;
    j->prepared = 1;
    derive(j);
    j->valid = descriptor_ok(j);
    j->decodable = 0;
    if (!j->valid) {
        j->code = SK_ST_INVALID;
        return j->code;
    }
    if (j->stored) {
        if (!load_stored(j)) {
            j->code = SK_ST_NO_BUFFER;
            j->rows = 0;
            return j->code | j->flags;
        }
    } else if (j->packet != SK_PKT_OK) {
        j->code = j->packet == SK_PKT_NONE ? SK_ST_NO_DATA : SK_ST_LENGTH_ERROR;
        if (j->new_data)
            flush_buffer(j);
        return j->code;
    } else {
        rate_recover(j);
        combine(j);
    }
    if (!ofs_bank_ok[j->ofs_bank]) {
        j->code = SK_ST_BANK_INVALID;
        return j->code | j->flags;
    }
    for (int k = 1; k <= ITER_MAX; k++)
        for (int e = 0; e < graph[j->bg].edges; e++)
            j->entries[k - 1][e] = (uint8_t)entry_from_image(ofs_bank_image[j->ofs_bank],
                                                             ofs_bank_format[j->ofs_bank],
                                                             j->bg, k, e);
    j->decodable = 1;
    decode(j);
    j->code = SK_ST_DECODED;
    return j->code | j->flags;
}

/* ----------------------------------------------------------------------------
 * Iteration cap, termination, CRC and status
 * -------------------------------------------------------------------------- */
/* Bit-serial division by the generator of 3GPP TS 38.212, section 5.1, so a
 * sequence that ends in its own parity bits leaves the register at 0. */
static uint32_t crc_advance(uint32_t reg, int crc_type, const uint8_t *bits, int count)
{
    uint32_t poly;
    int      length;
    switch (crc_type) {
    case CRC_24A: poly = 0x864CFB; length = 24; break;
    case CRC_24B: poly = 0x800063; length = 24; break;
    case CRC_16: poly = 0x1021; length = 16; break;
    default: return reg;
    }
    for (int i = 0; i < count; i++) {
        int top = (reg >> (length - 1)) & 1;
        reg = ((reg << 1) | bits[i]) & ((1u << length) - 1);
        if (top)
            reg ^= poly;
    }
    return reg;
}

/* hard decisions at the end of the decode */
static const uint8_t *final_hard(const job_t *j)
{
    if (j->layer_end)
        return j->hard_stop;
    return &j->hard[(size_t)j->iters * j->k];
}

static int crc_check(const job_t *j)
{
    if (j->crc_type == CRC_NONE)
        return 1;
    return crc_advance(0, j->crc_type, final_hard(j), j->kprime) == 0;
}

int sk_model_job_finish(int h, uint64_t tau, int iter_limit)
{
    job_t *j = job_get(h);
    int    cap = 0;
    if (!j || !j->prepared)
        return -1;
    j->finished = 1;
    j->decoded = 0;
    j->iters = 0;
    j->cap = 0;
    j->cycles = 0;
    j->stop_pos = 0;
    j->layer_end = 0;
    if (!j->decodable)
        return j->code | j->flags;
    for (int i = j->max_iter; i >= 1; i--) {
        if (tau + (uint64_t)sk_model_decode_time(j->bg, j->rows, i) <= j->deadline) {
            cap = i;
            break;
        }
    }
    j->cap = cap;
    if (cap < j->min_iter) {
        j->code = SK_ST_DEADLINE_SKIP;
        return j->code | j->flags;
    }
    if (cap < j->max_iter)
        j->flags |= 1 << SK_FL_CAPPED;
    j->iters = cap;
    if (iter_limit > 0 && iter_limit < j->iters)
        j->iters = iter_limit;
    j->stop_pos = j->rows - 1;
    if (j->et_enable && j->et_layer) {
        /* a stop on the last position of the end iteration is that boundary,
         * which is still early below the cap, where a time load lowered iters */
        if (j->layer_iter &&
            (j->layer_iter < j->iters ||
             (j->layer_iter == j->iters && (j->layer_pos < j->rows - 1 || j->iters < cap)))) {
            j->iters = j->layer_iter;
            j->stop_pos = j->layer_pos;
            j->layer_end = j->layer_pos < j->rows - 1;
            j->flags |= 1 << SK_FL_EARLY_TERM;
        }
        if (j->clean_run[j->iters][j->stop_pos] < j->rows)
            j->flags |= 1 << SK_FL_NOT_CONFIRMED;
    } else {
        /* a test that passes where a time load ends the decode is early below the cap */
        if (j->et_iter && j->et_iter <= j->iters && j->et_iter < cap) {
            j->iters = j->et_iter;
            j->flags |= 1 << SK_FL_EARLY_TERM;
        }
        if (!j->et_pass[j->iters])
            j->flags |= 1 << SK_FL_NOT_CONFIRMED;
    }
    if (!crc_check(j))
        j->flags |= 1 << SK_FL_CRC_FAIL;
    j->cycles = stop_time(j->bg, j->rows, j->iters, j->stop_pos);
    j->decoded = 1;
    j->code = SK_ST_DECODED;
    return j->code | j->flags;
}

/* ----------------------------------------------------------------------------
 * Transport-block step
 * Called in job order once the job's status is otherwise final. A marked job
 * that is not INVALID continues, opens or closes the TB of its context.
 * -------------------------------------------------------------------------- */
void sk_model_tb_reset(void) { memset(tb_contexts, 0, sizeof tb_contexts); }

int sk_model_tb_open(int context)
{
    if (context < 0 || context >= SK_TB_CONTEXTS)
        return -1;
    return tb_contexts[context].open;
}

int sk_model_tb_step(int h)
{
    job_t        *j = job_get(h);
    tb_context_t *tb;
    int           kprime;
    if (!j) {
        fail("TB step of job %d, which is not open", h);
        return -1;
    }
    if (!j->prepared || (j->decodable && !j->finished)) {
        fail("TB step of job %d before its status is final", h);
        return -1;
    }
    if (j->tb_stepped) {
        fail("second TB step of job %d", h);
        return -1;
    }
    j->tb_stepped = 1;
    if (!j->tb_mark || j->code == SK_ST_INVALID)
        return (j->code & 15) | j->flags;

    tb = &tb_contexts[j->tb_context];
    kprime = job_kprime(j);

    /* open or continue */
    if (j->cb_index == 0) {
        if (tb->open)
            j->flags |= 1 << SK_FL_TB_INCOMPLETE;
        tb->open = 1;
        tb->incomplete = 0;
        tb->state = 0;
    } else if (!tb->open) {
        tb->open = 1;
        tb->incomplete = 1;
        tb->state = 0;
    } else if (j->cb_index != tb->next_index || j->cb_count != tb->count || kprime != tb->kprime) {
        tb->incomplete = 1;
    }
    tb->count = j->cb_count;
    tb->kprime = kprime;

    /* part */
    if (j->decoded)
        tb->state = crc_advance(tb->state, tb_crc_type(j), final_hard(j), tb_part_bits(j));
    else
        tb->incomplete = 1;
    tb->next_index = j->cb_index + 1;

    /* close */
    if (j->cb_index == j->cb_count - 1) {
        j->flags |= 1 << SK_FL_TB_CLOSED;
        if (tb->incomplete)
            j->flags |= 1 << SK_FL_TB_INCOMPLETE;
        else if (tb->state != 0)
            j->flags |= 1 << SK_FL_TB_CRC_FAIL;
        tb->open = 0;
    }
    return (j->code & 15) | j->flags;
}

/* ----------------------------------------------------------------------------
 * Job queries
 * -------------------------------------------------------------------------- */
/* A layer-level stop that min_iter deferred: the counter was already at R
 * after the position before the stop, where the stop was not yet allowed. */
static int layer_deferred(const job_t *j)
{
    int k = j->iters;
    int b = j->stop_pos;
    if (!j->decoded || !j->et_enable || !j->et_layer || !j->layer_iter)
        return 0;
    if (j->layer_iter != k || j->layer_pos != b)
        return 0;
    if (b > 0)
        return j->clean_run[k][b - 1] == j->rows;
    return k > 1 && j->clean_run[k - 1][j->rows - 1] == j->rows;
}

#define JOB_FIELD(fn, expr)         \
    int fn(int h)                   \
    {                               \
        job_t *j = job_get(h);      \
        return j ? (expr) : -1;     \
    }

JOB_FIELD(sk_model_job_valid, j->valid)
JOB_FIELD(sk_model_job_status, (j->code & 15) | j->flags)
JOB_FIELD(sk_model_job_iters, j->iters)
JOB_FIELD(sk_model_job_cap, j->cap)
JOB_FIELD(sk_model_job_rows, j->rows)
JOB_FIELD(sk_model_job_k0, j->k0)
JOB_FIELD(sk_model_job_kprime, j->kprime)
JOB_FIELD(sk_model_job_cycles, j->cycles)
JOB_FIELD(sk_model_job_decoded, j->decoded)
JOB_FIELD(sk_model_job_et_iter, j->et_iter)
JOB_FIELD(sk_model_job_stop_pos, j->decoded ? j->stop_pos : 0)
JOB_FIELD(sk_model_job_layer_deferred, layer_deferred(j))
JOB_FIELD(sk_model_job_sb_mode, j->sb_mode)
JOB_FIELD(sk_model_job_is_stored, j->stored)
JOB_FIELD(sk_model_job_sb_bytes, j->sb_bytes)
JOB_FIELD(sk_model_job_filler_first, j->pf0)
JOB_FIELD(sk_model_job_filler_count, j->pf1 - j->pf0)
JOB_FIELD(sk_model_job_share_bits, j->tb_mark ? tb_share_bits(j) : job_kprime(j))

/* A marked job sends only its share of the TB payload. */
static int packet_bits(const job_t *j)
{
    if (!j->decoded)
        return 0;
    return j->tb_mark ? tb_share_bits(j) : j->kprime;
}

JOB_FIELD(sk_model_job_out_bits, packet_bits(j))
JOB_FIELD(sk_model_job_out_beats, (packet_bits(j) + 63) / 64)

uint64_t sk_model_job_out_beat(int h, int beat)
{
    job_t   *j = job_get(h);
    uint64_t word = 0;
    int      bits;
    if (!j || !j->decoded)
        return 0;
    bits = packet_bits(j);
    for (int i = 0; i < 64; i++) {
        int b = beat * 64 + i;
        if (b < bits && final_hard(j)[b])
            word |= (uint64_t)1 << i;
    }
    return word;
}

int sk_model_job_hard_bit(int h, int n)
{
    job_t *j = job_get(h);
    if (!j || !j->decoded || n < 0 || n >= j->k)
        return -1;
    return final_hard(j)[n];
}

/* ----------------------------------------------------------------------------
 * Convergence trace
 * -------------------------------------------------------------------------- */
static uint32_t trace_pack(uint32_t unsat, uint32_t flips) { return (flips << UNSAT_BITS) | unsat; }

/* Word of iteration iter over positions 0 to pos, as the decoder holds it
 * after the writes of pos, for every iteration the decode ran up to its cap. */
uint32_t sk_model_job_trace_running(int h, int iter, int pos)
{
    job_t   *j = job_get(h);
    uint32_t unsat = 0, flips = 0;
    if (!j || !j->decodable || iter < 1 || iter > j->iters_run_max || pos < 0 || pos >= j->rows)
        return 0;
    for (int b = 0; b <= pos; b++) {
        unsat += j->row_unsat[iter][b];
        flips += j->row_flips[iter][b];
    }
    return trace_pack(unsat, flips);
}

/* Word index of the finished job's trace: iteration index + 1 through its
 * last row, the stop position in the final iteration, 0 past the iterations
 * run and 0 for every word of a job that was not decoded. */
uint32_t sk_model_job_trace_word(int h, int index)
{
    job_t *j = job_get(h);
    int    iter = index + 1;
    if (!j || !j->finished || !j->decoded || index < 0 || iter > j->iters)
        return 0;
    return sk_model_job_trace_running(h, iter, iter == j->iters ? j->stop_pos : j->rows - 1);
}

int sk_model_job_traced(int h)
{
    job_t *j = job_get(h);
    return j ? j->trace : -1;
}

int sk_model_job_writes(int h)
{
    job_t *j = job_get(h);
    if (!j || !j->decodable)
        return 0;
    if (j->finished)
        return j->decoded ? j->wr_per_iter * (j->iters - 1) + j->wr_through[j->stop_pos] : 0;
    return j->wr_count;
}

int sk_model_job_writes_upto(int h, int iters)
{
    job_t *j = job_get(h);
    if (!j || !j->decodable)
        return 0;
    return j->wr_per_iter * iters;
}

static int write_ok(job_t *j, int n) { return j && j->decodable && n >= 0 && n < j->wr_count; }

int sk_model_job_write_iter(int h, int n)
{
    job_t *j = job_get(h);
    return write_ok(j, n) ? j->wr_iter[n] : -1;
}

int sk_model_job_write_row(int h, int n)
{
    job_t *j = job_get(h);
    return write_ok(j, n) ? j->wr_row[n] : -1;
}

int sk_model_job_write_col(int h, int n)
{
    job_t *j = job_get(h);
    return write_ok(j, n) ? j->wr_col[n] : -1;
}

int sk_model_job_write_cycle(int h, int n)
{
    job_t *j = job_get(h);
    return write_ok(j, n) ? j->wr_cycle[n] : -1;
}

int sk_model_job_write_lane(int h, int n, int lane)
{
    job_t *j = job_get(h);
    if (!write_ok(j, n) || lane < 0 || lane >= j->zc)
        return 0;
    return j->wr_data[(size_t)n * j->zc + lane];
}

int sk_model_job_sb_byte(int h, int index)
{
    job_t *j = job_get(h);
    if (!j || !j->sb_image || index < 0 || index >= j->sb_bytes)
        return 0;
    return j->sb_image[index];
}

int sk_model_job_pos(int h, int k)
{
    job_t *j = job_get(h);
    return (j && j->pos && k >= 0 && k < j->e) ? j->pos[k] : -1;
}

int sk_model_job_value(int h, int k)
{
    job_t *j = job_get(h);
    return (j && j->value && k >= 0 && k < j->e) ? j->value[k] : 0;
}

int sk_model_job_new_sum(int h, int p)
{
    job_t *j = job_get(h);
    return (j && j->new_sum && p >= 0 && p < j->ncb) ? j->new_sum[p] : 0;
}

int sk_model_job_covered(int h, int p)
{
    job_t *j = job_get(h);
    return (j && j->covered && p >= 0 && p < j->ncb) ? j->covered[p] : 0;
}

int sk_model_job_combined(int h, int p)
{
    job_t *j = job_get(h);
    return (j && j->combined && p >= 0 && p < j->ncb) ? j->combined[p] : 0;
}

int sk_model_job_app_load(int h, int col, int lane)
{
    job_t *j = job_get(h);
    if (!j || !j->app_load || col < 0 || col >= COL_MAX || lane < 0 || lane >= ZC_LIMIT)
        return 0;
    return j->app_load[col * ZC_LIMIT + lane];
}
