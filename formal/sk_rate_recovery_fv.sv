// =============================================================================
// sk_rate_recovery_fv.sv : proof harness of the deinterleave store rule
// =============================================================================
module sk_rate_recovery_fv
  import sk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // front end side, free
    input logic                 job_in_valid,
    input job_t                 job_in_job,
    input logic                 beat_valid,
    input logic [IN_DATA_W-1:0] beat_data,
    input logic                 beat_last,

    // load stage, free within the rules below
    input logic             job_out_ready,
    input logic             req_valid,
    input logic             req_store,
    input logic [POS_W-6:0] req_beat,
    input logic             rsp_ready,
    input logic             release_valid,
    input logic             release_store,
    input logic             stored_done
);

  // ===========================================================================
  // Reset at the first step only
  // ===========================================================================
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started);
  end

  // ===========================================================================
  // Design
  // ===========================================================================
  sk_job_if job_in ();
  sk_job_if job_out ();
  sk_beat_if beat_in ();
  sk_cbuf_if cbuf ();

  assign job_in.valid       = job_in_valid;
  assign job_in.job         = job_in_job;
  assign beat_in.valid      = beat_valid;
  assign beat_in.data       = beat_data;
  assign beat_in.last       = beat_last;
  assign job_out.ready      = job_out_ready;
  assign cbuf.req_valid     = req_valid;
  assign cbuf.req_store     = req_store;
  assign cbuf.req_beat      = req_beat;
  assign cbuf.rsp_ready     = rsp_ready;
  assign cbuf.release_valid = release_valid;
  assign cbuf.release_store = release_store;

  sk_rate_recovery u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .job_in (job_in),
      .beat_in(beat_in),
      .job_out(job_out),
      .cbuf   (cbuf)
  );

  // ===========================================================================
  // Front end rules
  // ===========================================================================
  always_comb begin
    assume (job_in_job.desc.e != '0);
    assume (job_in_job.desc.e <= E_W'(E_MAX));
  end

  always_ff @(posedge clk) begin
    if (started && rst_n && $past(rst_n) && $past(job_in_valid && !job_in.ready)) begin
      assume (job_in_valid);
      assume (job_in_job == $past(job_in_job));
    end
  end

  // ===========================================================================
  // Load stage rules, as the soft-buffer DMA keeps them
  // ===========================================================================
  // The load stage takes one job at a time. It holds the store of a loaded
  // job, asks only that store, and hands it back once every request has its
  // response. A stored job, whose bit is free in the job at the port, holds
  // no store. Its requests and its optional release name any store, and it
  // ends once every request has its response.
  logic       out_fire;
  logic       req_fire;
  logic       rsp_fire;
  logic       held;
  logic       held_store;
  logic       held_stored;
  logic [4:0] open;

  assign out_fire = job_out.valid && job_out.ready;
  assign req_fire = cbuf.req_valid && cbuf.req_ready;
  assign rsp_fire = cbuf.rsp_valid && cbuf.rsp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held        <= 1'b0;
      held_stored <= 1'b0;
      open        <= '0;
    end else begin
      if (out_fire && job_out.job.status.code == ST_DECODED && !job_out.job.desc.stored) begin
        held       <= 1'b1;
        held_store <= job_out.job.store;
      end else if (release_valid) begin
        held <= 1'b0;
      end
      if (out_fire && job_out.job.status.code == ST_DECODED && job_out.job.desc.stored) begin
        held_stored <= 1'b1;
      end else if (stored_done) begin
        held_stored <= 1'b0;
      end
      open <= open + 5'(req_fire) - 5'(rsp_fire);
    end
  end

  always_comb begin
    if (held || held_stored) begin
      assume (!job_out_ready);
    end
    if (req_valid) begin
      assume ((held && req_store == held_store || held_stored) && !release_valid && !stored_done);
    end
    if (release_valid) begin
      assume ((held && release_store == held_store || held_stored) && open == '0);
    end
    if (stored_done) begin
      assume (held_stored && open == '0);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic [1:0] written;
  logic [1:0] read;

  always_comb begin
    for (int store = 0; store < 2; store++) begin
      written[store] = u_dut.store_wr_valid && (u_dut.wr_en != '0) && (u_dut.store_q == 1'(store));
      read[store]    = u_dut.rd_valid && (u_dut.rd_store == 1'(store));
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int store = 0; store < 2; store++) begin
        if (written[store]) begin
          // no read of the store in the same cycle
          assert (!read[store]);
          // not while the load stage holds it or has a request open on it
          assert (!(held && held_store == 1'(store)));
          assert (open == '0 || held_stored || held_store != 1'(store));
        end
      end
      // reads only of the store that the load stage holds
      if (u_dut.rd_valid) begin
        assert (held && u_dut.rd_store == held_store);
      end
    end
  end

  // ===========================================================================
  // Invariants that close the induction
  // ===========================================================================
  // Every gather stage and queued response belongs to an open request on the
  // held store, and the ingest never writes the held store.
  logic ingest_active;
  logic gather_busy;
  job_t queued_job   [2];
  logic queued_stored[2];
  logic queued_stream[2];

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      logic in_queue;
      in_queue            = 2'(slot) < u_dut.u_out_fifo.count;
      queued_job[slot]    = u_dut.u_out_fifo.mem[1'(u_dut.u_out_fifo.rd_ptr + 1'(slot))];
      queued_stored[slot] = in_queue && queued_job[slot].desc.stored;
      queued_stream[slot] = in_queue && !queued_job[slot].desc.stored
                         && queued_job[slot].status.code == ST_DECODED;
    end
  end

  assign ingest_active = u_dut.raw_valid || u_dut.scaled_valid || u_dut.corner_busy || u_dut.store_wr_valid
                      || (u_dut.state != 3'd0);
  assign gather_busy = u_dut.u_gather.d1_valid || u_dut.u_gather.d2_valid
                    || u_dut.u_gather.seq_valid || u_dut.u_gather.op_valid
                    || u_dut.u_gather.g2_valid || u_dut.u_gather.g3_valid
                    || !u_dut.u_gather.rsp_empty;

  always_comb begin
    if (rst_n) begin
      assert (5'(u_dut.u_gather.in_flight) == open);
      if (open != '0) begin
        assert (held || held_stored);
      end
      if (gather_busy) begin
        assert (open != '0);
      end
      assert (open == 5'(u_dut.u_gather.d1_valid) + 5'(u_dut.u_gather.d2_valid)
              + 5'(u_dut.u_gather.seq_valid)
              + 5'(u_dut.u_gather.op_valid && u_dut.u_gather.op_last)
              + 5'(u_dut.u_gather.g2_valid && u_dut.u_gather.g2_last)
              + 5'(u_dut.u_gather.g3_valid && u_dut.u_gather.g3_last)
              + 5'(u_dut.u_gather.rsp_count[0]));
      assert (u_dut.u_gather.rsp_count[0] == u_dut.u_gather.rsp_count[1]);
      if (u_dut.u_gather.op_valid && !u_dut.u_gather.op_last) begin
        assert (u_dut.u_gather.seq_valid);
      end
      if (u_dut.u_gather.g2_valid && !u_dut.u_gather.g2_last) begin
        assert (u_dut.u_gather.op_valid);
      end
      if (u_dut.u_gather.g3_valid && !u_dut.u_gather.g3_last) begin
        assert (u_dut.u_gather.g2_valid);
      end
      if (u_dut.u_gather.d1_valid) begin
        assert (u_dut.u_gather.d1_zero == held_stored);
        assert (held_stored || u_dut.u_gather.d1_store == held_store);
      end
      if (u_dut.u_gather.d2_valid) begin
        assert (u_dut.u_gather.d2_zero == held_stored);
        assert (held_stored || u_dut.u_gather.d2_store == held_store);
      end
      if (u_dut.u_gather.seq_valid) begin
        assert (u_dut.u_gather.seq_zero == held_stored);
        assert (held_stored || u_dut.u_gather.seq_store == held_store);
      end
      if (u_dut.u_gather.op_valid) begin
        assert (u_dut.u_gather.op_zero == held_stored);
        assert (held_stored || u_dut.u_gather.op_store == held_store);
      end
      if (held) begin
        assert (u_dut.store_busy[held_store]);
        assert (!held_stored);
        assert (!u_dut.load_stored);
      end
      if (held_stored) begin
        assert (u_dut.load_stored);
      end
      if (ingest_active) begin
        assert (u_dut.store_busy[u_dut.store_q]);
        if (held) begin
          assert (u_dut.store_q != held_store);
        end
      end
      // a stream job is handed on only once its store is written
      if (u_dut.state == 3'd3) begin
        assert (u_dut.length_error);
      end
      if (u_dut.state == 3'd5 && !u_dut.length_error) begin
        assert (!u_dut.raw_valid && !u_dut.scaled_valid && !u_dut.corner_busy && !u_dut.store_wr_valid);
      end
      // tokens waiting for the load stage
      assert (u_dut.u_out_fifo.count <= 2'd2);
      assert (u_dut.u_out_fifo.wr_ptr == (u_dut.u_out_fifo.rd_ptr ^ u_dut.u_out_fifo.count[0]));
      assert (u_dut.out_stored == 2'(queued_stored[0]) + 2'(queued_stored[1]));
      if (queued_stream[0] && queued_stream[1]) begin
        assert (queued_job[0].store != queued_job[1].store);
      end
      for (int slot = 0; slot < 2; slot++) begin
        if (queued_stream[slot]) begin
          assert (u_dut.store_busy[queued_job[slot].store]);
          assert (!held || held_store != queued_job[slot].store);
          assert (!ingest_active || u_dut.store_q != queued_job[slot].store);
        end
      end
    end
  end

endmodule
