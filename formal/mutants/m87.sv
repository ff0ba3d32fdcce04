// =============================================================================
// m87.sv : output-stage miter of mutant m87
// =============================================================================
module sk_m87_out_fv
  import sk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decoder side, free
    input logic               claim,
    input logic               claim_buf,
    input sides_t             hd_valid,
    input logic               hd_buf_sel,
    input logic   [COL_W-1:0] hd_col,
    input logic   [LANES-1:0] hd_bits,

    // trace slot writes, free
    input sides_t                          trace_valid,
    input logic                            trace_buf,
    input logic        [TRACE_INDEX_W-1:0] trace_index,
    input trace_word_t [        SIDES-1:0] trace_word,
    input sides_t                          trace_done,

    // job handoff, free
    input logic job_in_valid,
    input job_t job_in_job,
    input logic job_out_ready,

    // stream sink, free
    input logic m_hd_tready
);

  localparam int HD_DEPTH = 2 * KB_MAX;

  function automatic logic half_fits(input job_t job);
    return job.sides != SIDES_NONE && (job.sides == SIDES_FULL || job.desc.zc <= ZC_W'(HALF_LANES));
  endfunction

  // ===========================================================================
  // Reset at the first step
  // ===========================================================================
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // Shipped and mutated output stages
  // ===========================================================================
  sk_hd_if gold_hd ();
  sk_job_if gold_job_in ();
  sk_job_if gold_job_out ();
  sk_trace_if gold_trace_out ();
  sk_hd_if gate_hd ();
  sk_job_if gate_job_in ();
  sk_job_if gate_job_out ();
  sk_trace_if gate_trace_out ();

  assign gold_hd.claim       = claim;
  assign gold_hd.claim_buf   = claim_buf;
  assign gold_hd.valid       = hd_valid;
  assign gold_hd.buf_sel     = hd_buf_sel;
  assign gold_hd.col         = hd_col;
  assign gold_hd.bits        = hd_bits;
  assign gold_hd.trace_valid = trace_valid;
  assign gold_hd.trace_buf   = trace_buf;
  assign gold_hd.trace_index = trace_index;
  assign gold_hd.trace_word  = trace_word;
  assign gold_hd.trace_done  = trace_done;
  assign gold_job_in.valid   = job_in_valid;
  assign gold_job_in.job     = job_in_job;
  assign gold_job_out.ready  = job_out_ready;
  assign gate_hd.claim       = claim;
  assign gate_hd.claim_buf   = claim_buf;
  assign gate_hd.valid       = hd_valid;
  assign gate_hd.buf_sel     = hd_buf_sel;
  assign gate_hd.col         = hd_col;
  assign gate_hd.bits        = hd_bits;
  assign gate_hd.trace_valid = trace_valid;
  assign gate_hd.trace_buf   = trace_buf;
  assign gate_hd.trace_index = trace_index;
  assign gate_hd.trace_word  = trace_word;
  assign gate_hd.trace_done  = trace_done;
  assign gate_job_in.valid   = job_in_valid;
  assign gate_job_in.job     = job_in_job;
  assign gate_job_out.ready  = job_out_ready;

  logic                  gold_tvalid;
  logic [OUT_DATA_W-1:0] gold_tdata;
  logic                  gold_tlast;
  logic [OUT_USER_W-1:0] gold_tuser;
  logic                  gold_busy;
  logic                  gate_tvalid;
  logic [OUT_DATA_W-1:0] gate_tdata;
  logic                  gate_tlast;
  logic [OUT_USER_W-1:0] gate_tuser;
  logic                  gate_busy;

  sk_out_stage u_gold (
      .clk        (clk),
      .rst_n      (rst_n),
      .hd         (gold_hd),
      .job_in     (gold_job_in),
      .job_out    (gold_job_out),
      .trace_out  (gold_trace_out),
      .m_hd_tvalid(gold_tvalid),
      .m_hd_tready(m_hd_tready),
      .m_hd_tdata (gold_tdata),
      .m_hd_tlast (gold_tlast),
      .m_hd_tuser (gold_tuser),
      .busy       (gold_busy)
  );

  sk_out_stage_m87 u_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .hd         (gate_hd),
      .job_in     (gate_job_in),
      .job_out    (gate_job_out),
      .trace_out  (gate_trace_out),
      .m_hd_tvalid(gate_tvalid),
      .m_hd_tready(m_hd_tready),
      .m_hd_tdata (gate_tdata),
      .m_hd_tlast (gate_tlast),
      .m_hd_tuser (gate_tuser),
      .busy       (gate_busy)
  );

  // ===========================================================================
  // Power-up and decoder rules
  // ===========================================================================
  // Both copies leave their first reset cycle in the same state, so their
  // registers without reset and their store words start equal as well. A job
  // with hard decisions holds at least one side, and a job on one side only
  // is half of a pair, whose lifting size fits the half.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    reset_seen <= started;
  end

  always_comb begin
    if (started && !reset_seen) begin
      assume (u_gold.token[0] == u_gate.token[0]);
      assume (u_gold.token[1] == u_gate.token[1]);
      assume (u_gold.tail == u_gate.tail);
      assume (u_gold.trace_store == u_gate.trace_store);
      for (int word = 0; word < HD_DEPTH; word++) begin
        assume (u_gold.g_side[SIDE_LOWER].u_store.g_flops.mem[word]
                == u_gate.g_side[SIDE_LOWER].u_store.g_flops.mem[word]);
        assume (u_gold.g_side[SIDE_UPPER].u_store.g_flops.mem[word]
                == u_gate.g_side[SIDE_UPPER].u_store.g_flops.mem[word]);
      end
      assume (u_gold.side_rd_data == u_gate.side_rd_data);
    end
    if (job_in_valid && job_in_job.hd_valid) begin
      assume (half_fits(job_in_job));
    end
  end

  // ===========================================================================
  // Equal outputs
  // ===========================================================================
  always_comb begin
    if (started) begin
      assert (gold_tvalid == gate_tvalid);
      assert (gold_tdata == gate_tdata);
      assert (gold_tlast == gate_tlast);
      assert (gold_tuser == gate_tuser);
      assert (gold_busy == gate_busy);
      assert (gold_hd.free == gate_hd.free);
      assert (gold_job_in.ready == gate_job_in.ready);
      assert (gold_job_out.valid == gate_job_out.valid);
      assert (gold_job_out.job == gate_job_out.job);
      assert (gold_trace_out.words == gate_trace_out.words);
    end
  end

  // ===========================================================================
  // Induction strengthening
  // ===========================================================================
  // Every register and store word matches. The fault reads a side the job
  // holds in every cycle, and a side it does not hold on every column load.
  // A column is merged only in the cycle after its load, in which the read
  // data of every side the job holds match, and lanes past the lifting size
  // are masked.
  // state codes of sk_out_stage, in the order of its state_e
  localparam logic [2:0] PACK_MERGE = 3'd3;

  always_comb begin
    if (started) begin
      assert (u_gold.state == u_gate.state);
      assert (u_gold.acc == u_gate.acc);
      assert (u_gold.cnt == u_gate.cnt);
      assert (u_gold.load_left == u_gate.load_left);
      assert (u_gold.col_next == u_gate.col_next);
      assert (u_gold.settle_count == u_gate.settle_count);
      assert (u_gold.crc == u_gate.crc);
      assert (u_gold.beat_index == u_gate.beat_index);
      assert (u_gold.reserved == u_gate.reserved);
      assert (u_gold.token_valid == u_gate.token_valid);
      assert (u_gold.token[0] == u_gate.token[0]);
      assert (u_gold.token[1] == u_gate.token[1]);
      assert (u_gold.tail == u_gate.tail);
      assert (u_gold.trace_store == u_gate.trace_store);
      assert (u_gold.settled == u_gate.settled);
      assert (u_gold.u_tb_check.contexts == u_gate.u_tb_check.contexts);
      assert (u_gold.u_tb_check.running == u_gate.u_tb_check.running);
      assert (!u_gold.token_valid[0] || !u_gold.token[0].hd_valid || half_fits(u_gold.token[0]));
      assert (!u_gold.token_valid[1] || !u_gold.token[1].hd_valid || half_fits(u_gold.token[1]));
      assert (u_gold.state == 3'd0 || (u_gold.token_valid[0] && u_gold.token[0].hd_valid)
              || u_gold.state > PACK_MERGE);
      if (u_gold.state == PACK_MERGE) begin
        if (u_gold.head.sides[SIDE_LOWER]) begin
          assert (u_gold.side_rd_data[SIDE_LOWER] == u_gate.side_rd_data[SIDE_LOWER]);
        end
        if (u_gold.head.sides[SIDE_UPPER]) begin
          assert (u_gold.side_rd_data[SIDE_UPPER] == u_gate.side_rd_data[SIDE_UPPER]);
        end
      end
      for (int word = 0; word < HD_DEPTH; word++) begin
        assert (u_gold.g_side[SIDE_LOWER].u_store.g_flops.mem[word]
                == u_gate.g_side[SIDE_LOWER].u_store.g_flops.mem[word]);
        assert (u_gold.g_side[SIDE_UPPER].u_store.g_flops.mem[word]
                == u_gate.g_side[SIDE_UPPER].u_store.g_flops.mem[word]);
      end
    end
  end

endmodule
