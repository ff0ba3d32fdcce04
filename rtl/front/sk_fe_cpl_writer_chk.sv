// =============================================================================
// sk_fe_cpl_writer_chk.sv : record and trace order assertions
// =============================================================================
module sk_fe_cpl_writer_chk
  import sk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic clear,

    // hand-on
    input logic   done_valid,
    input logic   done_ready,
    input job_t   done_job,
    input trace_t done_words,

    // write channels of the record writer
    input logic                  awvalid,
    input logic                  awready,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [ AXI_LEN_W-1:0] awlen,
    input logic                  wvalid,
    input logic                  wready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic                  wlast,
    input logic                  bvalid,
    input logic                  bready,
    input logic [           1:0] bresp,

    // events
    input logic                 record_written,
    input status_t              record_status,
    input logic    [ITER_W-1:0] record_iters,
    input logic                 cpl_error,
    input logic    [       1:0] jobs_released,

    // queue and counts
    input logic [2:0] queue_count,
    input logic [2:0] open_records,
    input logic [2:0] open_traces
);

  default clocking cb @(posedge clk);
  endclocking

  // Checks follow the reset as the unit's registers saw it at each edge,
  // because the registered reset changes on the edge itself.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  localparam int OPEN_MAX = 4;
  localparam int MODEL_DEPTH = 16;
  localparam int MODEL_W = $clog2(MODEL_DEPTH);
  localparam int BEAT_W = $clog2(TRACE_BEATS);
  localparam int OWED_W = 8;
  localparam int JOB_ID_LSB = 0;
  localparam int RING_INDEX_LSB = 64;

  typedef logic [MODEL_W-1:0] seq_t;

  // ---------------------------------------------------------------------------
  // Reference of handed-on jobs, in job order
  // ---------------------------------------------------------------------------
  logic                   job_traced      [MODEL_DEPTH];
  logic                   job_sent        [MODEL_DEPTH];
  logic                   job_replied     [MODEL_DEPTH];
  logic                   job_error       [MODEL_DEPTH];
  logic    [  ADDR_W-1:0] job_addr        [MODEL_DEPTH];
  logic    [JOB_ID_W-1:0] job_id          [MODEL_DEPTH];
  logic    [  RING_W-1:0] job_ring        [MODEL_DEPTH];
  status_t                job_status      [MODEL_DEPTH];
  logic    [  ITER_W-1:0] job_iters       [MODEL_DEPTH];
  trace_t                 job_words       [MODEL_DEPTH];
  seq_t                   job_wr;
  seq_t                   record_next;
  logic                   model_halted;

  // writes in issue order, each with its kind and job
  logic                   write_trace     [MODEL_DEPTH];
  seq_t                   write_job       [MODEL_DEPTH];
  seq_t                   write_wr;
  seq_t                   data_rd;
  seq_t                   reply_rd;
  logic    [ MODEL_W-1:0] data_count;
  logic    [ MODEL_W-1:0] reply_count;
  logic    [  BEAT_W-1:0] data_beat;
  logic    [         2:0] records_open;
  logic    [         2:0] traces_open;
  logic    [  OWED_W-1:0] owed;

  logic                   aw_held;
  logic                   aw_new;
  logic                   aw_trace;
  logic                   w_fire;
  logic                   b_fire;
  logic                   b_bad;
  logic                   done_fire;
  logic                   done_traced;
  logic                   queued_traced;

  logic                   trace_expected;
  seq_t                   trace_job;
  logic                   record_expected;
  logic                   data_trace;
  seq_t                   data_job;
  logic                   reply_trace;
  seq_t                   reply_job;

  assign aw_new      = awvalid && !aw_held;
  assign aw_trace    = awlen != '0;
  assign w_fire      = wvalid && wready;
  assign b_fire      = bvalid && bready;
  assign b_bad       = bresp != AXI_RESP_OKAY;
  assign done_fire   = done_valid && done_ready;
  assign done_traced = done_job.desc.trace && done_job.status.code != ST_INVALID;

  // the oldest job without a record whose trace is still to come
  always_comb begin
    trace_expected = 1'b0;
    trace_job      = record_next;
    for (int age = MODEL_DEPTH - 1; age >= 0; age--) begin
      if (seq_t'(age) < seq_t'(job_wr - record_next) && job_traced[record_next+seq_t'(age)]
          && !job_sent[record_next+seq_t'(age)]) begin
        trace_expected = 1'b1;
        trace_job      = record_next + seq_t'(age);
      end
    end
  end

  assign record_expected = record_next != job_wr;
  assign data_trace      = write_trace[data_rd];
  assign data_job        = write_job[data_rd];
  assign reply_trace     = write_trace[reply_rd];
  assign reply_job       = write_job[reply_rd];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_wr       = '0;
      record_next  = '0;
      write_wr     = '0;
      data_count   = '0;
      reply_count  = '0;
      records_open = '0;
      traces_open  = '0;
      model_halted <= 1'b0;
      data_rd      <= '0;
      reply_rd     <= '0;
      data_beat    <= '0;
      owed         <= '0;
      aw_held      <= 1'b0;
    end else begin
      aw_held <= awvalid && !awready;
      owed    <= owed + OWED_W'(done_fire) - OWED_W'(jobs_released);

      // a write presented: a trace of the oldest traced job, or the next record
      if (aw_new) begin
        write_trace[write_wr] = aw_trace;
        write_job[write_wr]   = aw_trace ? trace_job : record_next;
        write_wr              = write_wr + 1'b1;
        data_count            = data_count + 1'b1;
        reply_count           = reply_count + 1'b1;
        if (aw_trace) begin
          job_sent[trace_job] = 1'b1;
          traces_open         = traces_open + 1'b1;
        end else begin
          record_next  = record_next + 1'b1;
          records_open = records_open + 1'b1;
        end
      end

      // data beats of the oldest write with data to send
      if (w_fire && data_count != '0) begin
        data_beat <= wlast ? '0 : data_beat + 1'b1;
        if (wlast) begin
          data_rd <= data_rd + 1'b1;
          data_count = data_count - 1'b1;
        end
      end

      // responses in issue order
      if (b_fire && reply_count != '0) begin
        reply_rd <= reply_rd + 1'b1;
        reply_count = reply_count - 1'b1;
        if (reply_trace) begin
          traces_open = traces_open - 1'b1;
          if (!model_halted) begin
            job_replied[reply_job] = 1'b1;
            job_error[reply_job]   = b_bad;
          end
        end else begin
          records_open = records_open - 1'b1;
          if (!model_halted && b_bad) begin
            model_halted <= 1'b1;
          end
        end
      end

      if (done_fire && !model_halted) begin
        job_traced[job_wr]  = done_traced && !model_halted;
        job_sent[job_wr]    = 1'b0;
        job_replied[job_wr] = 1'b0;
        job_error[job_wr]   = 1'b0;
        job_addr[job_wr]    = done_job.desc.trace_addr;
        job_id[job_wr]      = done_job.desc.job_id;
        job_ring[job_wr]    = done_job.ring_index;
        job_status[job_wr]  = done_job.status;
        job_iters[job_wr]   = done_job.iters;
        job_words[job_wr]   = done_words;
        job_wr              = job_wr + 1'b1;
      end

      // a ring reset happens only at idle
      if (clear) begin
        record_next = job_wr;
        model_halted <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Traces
  // ---------------------------------------------------------------------------
  // no trace for an untraced or INVALID job, none after a fatal record error
  a_trace_expected :
  assert property (aw_new && aw_trace |-> trace_expected && !model_halted)
  else $error("trace write with no traced job waiting for one");

  a_trace_burst :
  assert property (aw_new && aw_trace |-> awlen == AXI_LEN_TRACE && awaddr[TRACE_ALIGN_W-1:0] == '0)
  else $error("trace burst at %h with AWLEN %0d", awaddr, awlen);

  a_trace_address :
  assert property (aw_new && aw_trace && trace_expected |-> awaddr == job_addr[trace_job])
  else $error("trace burst at %h, off the job's trace area", awaddr);

  // beat j holds words 8j to 8j + 7 of the words handed on with the job
  a_trace_data :
  assert property (w_fire && data_count != '0 && data_trace
                   |-> wdata == job_words[data_job][TRACE_WORDS_PER_BEAT*data_beat+:TRACE_WORDS_PER_BEAT]
                   && wlast == (data_beat == BEAT_W'(TRACE_BEATS - 1)))
  else $error("trace beat differs from the words handed on with the job");

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  a_record_expected :
  assert property (aw_new && !aw_trace |-> record_expected)
  else $error("record write with no job handed on");

  a_record_after_trace :
  assert property (aw_new && !aw_trace && record_expected
                   |-> !job_traced[record_next] || job_replied[record_next])
  else $error("record of a traced job before its trace response");

  // records in job order, trace_error from the trace response
  a_record_order :
  assert property (w_fire && data_count != '0 && !data_trace
                   |-> wdata[JOB_ID_LSB+:JOB_ID_W] == job_id[data_job]
                   && wdata[RING_INDEX_LSB+:RING_W] == job_ring[data_job]
                   && wdata[CPL_TRACE_ERROR] == job_error[data_job] && wlast)
  else $error("record out of job order or with the wrong trace_error");

  // ---------------------------------------------------------------------------
  // Outstanding writes and responses
  // ---------------------------------------------------------------------------
  // The writer counts a write from the cycle before it is presented.
  logic [2:0] records_counted;
  logic [2:0] traces_counted;

  assign records_counted = records_open + 3'(aw_new && !aw_trace);
  assign traces_counted  = traces_open + 3'(aw_new && aw_trace);

  a_records_open :
  assert property (records_counted <= 3'(OPEN_MAX) && open_records == records_counted)
  else $error("record writes outstanding past 4 or unlike the writer's count");

  a_traces_open :
  assert property (traces_counted <= 3'(TRACE_QUEUE_DEPTH) && open_traces == traces_counted)
  else $error("trace writes outstanding past 4 or unlike the writer's count");

  a_queue_bound :
  assert property (32'(queue_count) <= TRACE_QUEUE_DEPTH);

  a_data_after_address :
  assert property (w_fire |-> data_count != '0);

  a_response_expected :
  assert property (b_fire |-> reply_count != '0);

  // ---------------------------------------------------------------------------
  // Record events
  // ---------------------------------------------------------------------------
  logic record_reply;
  assign record_reply = b_fire && reply_count != '0 && !reply_trace;

  a_record_written :
  assert property (record_written == (record_reply && !b_bad && !model_halted));

  a_record_fields :
  assert property (record_written |-> record_status == job_status[reply_job]
                   && record_iters == job_iters[reply_job])
  else $error("counted record carries the status of another job");

  a_cpl_error :
  assert property (cpl_error == (record_reply && b_bad && !model_halted));

  // every job gives back its descriptor entry once, two a cycle at most
  a_release_bound :
  assert property (jobs_released <= 2'd2 && OWED_W'(jobs_released) <= owed + OWED_W'(done_fire));

  // a ring clear finds the writer idle, so no start needs to look at it
  a_clear_idle :
  assert property (clear |-> !done_valid && queue_count == '0 && open_records == '0
                   && open_traces == '0 && !awvalid && !wvalid);

  // ---------------------------------------------------------------------------
  // Hand-on
  // ---------------------------------------------------------------------------
  // an untraced job taken into an empty queue starts its record at once
  a_untraced_at_once :
  assert property (done_fire && queue_count == '0 && !done_traced && !model_halted
                   |=> aw_new && !aw_trace);

  // every other job waits only for room in the queue
  assign queued_traced = done_traced || queue_count != '0;

  a_queued_on_room :
  assert property (done_valid && !model_halted && queued_traced
                   && 32'(queue_count) < TRACE_QUEUE_DEPTH |-> done_ready);

  // job fields that no rule of the writer reads
  logic unused_job;
  assign unused_job = ^done_job;

endmodule
