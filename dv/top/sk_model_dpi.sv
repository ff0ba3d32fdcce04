// =============================================================================
// sk_model_dpi.sv : DPI-C imports of the bit-true model
// =============================================================================
package sk_model_dpi;

  // ---------------------------------------------------------------------------
  // Set-up and tables
  // ---------------------------------------------------------------------------
  import "DPI-C" function int sk_model_init(input string sched_pkg_path, input int lanes,
                                            input int zc_max, input int e_max);
  import "DPI-C" function string sk_model_error();
  import "DPI-C" function void sk_model_reset();
  import "DPI-C" function int sk_model_t_start();
  import "DPI-C" function int sk_model_period(input int bg, input int rows);
  import "DPI-C" function int sk_model_tail(input int bg, input int rows);
  import "DPI-C" function int sk_model_decode_time(input int bg, input int rows, input int iters);
  import "DPI-C" function int sk_model_timing_check(input int bg, input int rows, input int iters);
  import "DPI-C" function int sk_model_sched_w(input int bg, input int rows, input int pos);
  import "DPI-C" function int sk_model_sched_events(input int bg, input int rows, input int iters,
                                                    input int kind);
  import "DPI-C" function int sk_model_zc_set(input int zc);

  // ---------------------------------------------------------------------------
  // Offset banks
  // ---------------------------------------------------------------------------
  import "DPI-C" function void sk_model_ofs_clear();
  import "DPI-C" function void sk_model_ofs_byte(input int index, input int value);
  import "DPI-C" function int unsigned sk_model_ofs_crc(input int format);
  import "DPI-C" function int sk_model_ofs_commit(input int bank, input int unsigned expected_crc,
                                                  input int format);
  import "DPI-C" function void sk_model_ofs_invalidate(input int bank);
  import "DPI-C" function int sk_model_ofs_valid(input int bank);
  import "DPI-C" function int sk_model_ofs_format(input int bank);
  import "DPI-C" function int sk_model_ofs_get(input int bank, input int bg, input int iter,
                                               input int edge_id);

  // ---------------------------------------------------------------------------
  // Soft buffers
  // ---------------------------------------------------------------------------
  import "DPI-C" function void sk_model_sb_set(input longint unsigned addr, input int offset,
                                               input int value);
  import "DPI-C" function int sk_model_sb_get(input longint unsigned addr, input int offset);
  import "DPI-C" function void sk_model_sb_forget(input longint unsigned addr);

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------
  import "DPI-C" function int sk_model_job_open(
      input int job_id, input int bg, input int zc, input int qm, input int e, input int rv,
      input int ncb, input int filler, input int crc_type, input int llr_scale,
      input longint unsigned sb_addr, input int new_data, input int et_enable,
      input int min_iter, input int max_iter, input int ofs_bank,
      input longint unsigned deadline);
  import "DPI-C" function void sk_model_job_llr(input int h, input int index, input int value);
  import "DPI-C" function void sk_model_job_packet(input int h, input int outcome);
  import "DPI-C" function void sk_model_job_inject(input int h, input int read_error,
                                                   input int write_error);
  import "DPI-C" function void sk_model_job_et_layer(input int h, input int et_layer);
  import "DPI-C" function void sk_model_job_stored(input int h, input int stored);
  import "DPI-C" function void sk_model_job_tb(input int h, input int tb_mark, input int tb_context,
                                               input int cb_index, input int cb_count);
  import "DPI-C" function void sk_model_job_sb_format(input int h, input int format, input int l1,
                                                      input int l2, input int l3, input int l4,
                                                      input int l5, input int l6, input int l7);
  import "DPI-C" function void sk_model_job_trace(input int h, input int trace,
                                                  input longint unsigned trace_addr);
  import "DPI-C" function int sk_model_job_prepare(input int h);
  import "DPI-C" function int sk_model_job_finish(input int h, input longint unsigned tau,
                                                  input int iter_limit);
  import "DPI-C" function void sk_model_job_close(input int h);

  import "DPI-C" function int sk_model_job_valid(input int h);
  import "DPI-C" function int sk_model_job_status(input int h);
  import "DPI-C" function int sk_model_job_iters(input int h);
  import "DPI-C" function int sk_model_job_cap(input int h);
  import "DPI-C" function int sk_model_job_rows(input int h);
  import "DPI-C" function int sk_model_job_kprime(input int h);
  import "DPI-C" function int sk_model_job_cycles(input int h);
  import "DPI-C" function int sk_model_job_decoded(input int h);
  import "DPI-C" function int sk_model_job_et_iter(input int h);
  import "DPI-C" function int sk_model_job_stop_pos(input int h);
  import "DPI-C" function int sk_model_job_layer_deferred(input int h);
  import "DPI-C" function int sk_model_job_is_stored(input int h);
  import "DPI-C" function int sk_model_job_out_bits(input int h);
  import "DPI-C" function int sk_model_job_out_beats(input int h);
  import "DPI-C" function longint unsigned sk_model_job_out_beat(input int h, input int beat);
  import "DPI-C" function int sk_model_job_share_bits(input int h);

  // convergence trace
  import "DPI-C" function int unsigned sk_model_job_trace_word(input int h, input int index);
  import "DPI-C" function int unsigned sk_model_job_trace_running(input int h, input int iter,
                                                                  input int pos);
  import "DPI-C" function int sk_model_job_traced(input int h);

  import "DPI-C" function int sk_model_job_writes(input int h);
  import "DPI-C" function int sk_model_job_writes_upto(input int h, input int iters);
  import "DPI-C" function int sk_model_job_write_iter(input int h, input int n);
  import "DPI-C" function int sk_model_job_write_row(input int h, input int n);
  import "DPI-C" function int sk_model_job_write_col(input int h, input int n);
  import "DPI-C" function int sk_model_job_write_cycle(input int h, input int n);
  import "DPI-C" function int sk_model_job_write_lane(input int h, input int n, input int lane);

  import "DPI-C" function int sk_model_job_combined(input int h, input int p);
  import "DPI-C" function int sk_model_job_app_load(input int h, input int col, input int lane);
  import "DPI-C" function int sk_model_job_sb_mode(input int h);
  import "DPI-C" function int sk_model_job_sb_bytes(input int h);
  import "DPI-C" function int sk_model_job_sb_byte(input int h, input int index);

  // ---------------------------------------------------------------------------
  // Transport-block contexts
  // ---------------------------------------------------------------------------
  import "DPI-C" function int sk_model_tb_step(input int h);
  import "DPI-C" function void sk_model_tb_reset();
  import "DPI-C" function int sk_model_tb_open(input int tb_context);

  // ---------------------------------------------------------------------------
  // Codes shared with the model
  // ---------------------------------------------------------------------------
  localparam int PKT_OK = 0;
  localparam int PKT_NONE = 1;
  localparam int PKT_LENGTH = 2;

  localparam int RERR_NONE = 0;
  localparam int RERR_DATA = 1;
  localparam int RERR_HEADER = 2;

  localparam int WERR_NONE = 0;
  localparam int WERR_DATA = 1;
  localparam int WERR_HEADER = 2;
  localparam int WERR_FINAL = 3;

  localparam int SB_UNTOUCHED = 0;
  localparam int SB_WRITTEN = 1;
  localparam int SB_FLUSHED = 2;

endpackage
