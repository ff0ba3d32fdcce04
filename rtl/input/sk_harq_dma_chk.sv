// =============================================================================
// sk_harq_dma_chk.sv : soft-buffer DMA AXI and ordering checks
// =============================================================================
module sk_harq_dma_chk
  import sk_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  arvalid,
    input logic                  arready,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [ AXI_LEN_W-1:0] arlen,
    input logic                  awvalid,
    input logic                  awready,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [ AXI_LEN_W-1:0] awlen,
    input logic                  wvalid,
    input logic                  wready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic                  wlast,
    input logic                  rvalid,
    input logic                  rready,
    input logic                  rlast,
    input logic                  bvalid,
    input logic                  bready,
    input logic                  out_valid,
    input logic                  out_ready,
    input job_t                  out_job,
    input logic                  in_ready,
    input logic                  release_valid,
    input logic                  claim,
    input logic                  col_valid,
    input logic [AXI_ADDR_W-1:0] buffer_base,
    input logic [          15:0] buffer_beats
);

  localparam int READS_MAX = 8;
  localparam int OPEN_W = 8;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Handshake stability
  // ---------------------------------------------------------------------------
  a_ar_stable :
  assert property (arvalid && !arready |=> arvalid && $stable(araddr) && $stable(arlen));

  a_aw_stable :
  assert property (awvalid && !awready |=> awvalid && $stable(awaddr) && $stable(awlen));

  a_w_stable :
  assert property (wvalid && !wready |=> wvalid && $stable(wdata) && $stable(wlast));

  a_out_stable :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_job));

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !arvalid && !awvalid && !wvalid && !in_ready
                   && !out_valid && !col_valid && !claim);

  // ---------------------------------------------------------------------------
  // Outstanding reads
  // ---------------------------------------------------------------------------
  logic [OPEN_W-1:0] reads_open;
  logic              ar_fire;
  logic              r_done;

  assign ar_fire = arvalid && arready;
  assign r_done  = rvalid && rready && rlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open <= '0;
    end else begin
      reads_open <= reads_open + OPEN_W'(ar_fire) - OPEN_W'(r_done);
    end
  end

  a_reads_max :
  assert property (reads_open <= OPEN_W'(READS_MAX));

  a_read_burst_max :
  assert property (arvalid |-> arlen < AXI_LEN_W'(BURST_MAX));

  a_read_aligned :
  assert property (arvalid |-> 14'(araddr[8:0]) + 14'({arlen, 5'd0}) < 14'h200);

  // ---------------------------------------------------------------------------
  // Writes: beat count per burst, and reads never overtake them
  // ---------------------------------------------------------------------------
  localparam int LEN_SLOTS = 16;

  logic [AXI_LEN_W-1:0] len_queue   [LEN_SLOTS];
  logic [          3:0] len_head;
  logic [          3:0] len_tail;
  logic [AXI_LEN_W-1:0] w_beat;
  logic [   OPEN_W-1:0] writes_open;
  logic                 aw_fire;
  logic                 w_fire;
  logic                 b_fire;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_head    <= '0;
      len_tail    <= '0;
      w_beat      <= '0;
      writes_open <= '0;
    end else begin
      if (aw_fire) begin
        len_queue[len_tail] <= awlen;
        len_tail            <= len_tail + 4'd1;
      end
      if (w_fire) begin
        w_beat <= wlast ? '0 : w_beat + AXI_LEN_W'(1);
        if (wlast) begin
          len_head <= len_head + 4'd1;
        end
      end
      writes_open <= writes_open + OPEN_W'(aw_fire) - OPEN_W'(b_fire);
    end
  end

  a_w_after_aw :
  assert property (wvalid |-> len_head != len_tail);

  a_wlast_matches_awlen :
  assert property (w_fire |-> wlast == (w_beat == len_queue[len_head]));

  a_write_burst_max :
  assert property (awvalid |-> awlen < AXI_LEN_W'(BURST_MAX));

  a_write_aligned :
  assert property (awvalid |-> 14'(awaddr[8:0]) + 14'({awlen, 5'd0}) < 14'h200);

  // A job ends only after its last write response, and within a job the walk
  // writes a beat only after reading it, so every read lies above every open write.
  logic [AXI_ADDR_W-1:0] write_high;
  logic [AXI_ADDR_W-1:0] aw_end;

  assign aw_end = awaddr + AXI_ADDR_W'({awlen, 5'd0});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_high <= '0;
    end else if (aw_fire && (writes_open == '0 || aw_end > write_high)) begin
      write_high <= aw_end;
    end
  end

  a_read_after_writes :
  assert property (ar_fire |-> writes_open == '0 || araddr > write_high);

  // no read past the last beat of the job's buffer
  a_read_in_buffer :
  assert property (arvalid |-> araddr + AXI_ADDR_W'({arlen, 5'd0})
                               < buffer_base + AXI_ADDR_W'({buffer_beats, 5'd0}));

  a_release_once :
  assert property (release_valid |=> !release_valid);

endmodule

bind sk_harq_dma sk_harq_dma_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .arvalid      (axi.arvalid),
    .arready      (axi.arready),
    .araddr       (axi.araddr),
    .arlen        (axi.arlen),
    .awvalid      (axi.awvalid),
    .awready      (axi.awready),
    .awaddr       (axi.awaddr),
    .awlen        (axi.awlen),
    .wvalid       (axi.wvalid),
    .wready       (axi.wready),
    .wdata        (axi.wdata),
    .wlast        (axi.wlast),
    .rvalid       (axi.rvalid),
    .rready       (axi.rready),
    .rlast        (axi.rlast),
    .bvalid       (axi.bvalid),
    .bready       (axi.bready),
    .out_valid    (job_out.valid),
    .out_ready    (job_out.ready),
    .out_job      (job_out.job),
    .in_ready     (job_in.ready),
    .release_valid(cbuf.release_valid),
    .claim        (app.claim),
    .col_valid    (app.valid),
    .buffer_base  (job_q.desc.sb_addr),
    .buffer_beats (16'(buffer_beats))
);
