// =============================================================================
// sk_axi_arbiter_fv.sv : proof harness of the AXI arbiter
// =============================================================================
module sk_axi_arbiter_fv
  import sk_pkg::*;
#(
    parameter bit PROGRESS = 1'b1
) (
    input logic                  clk,
    input logic                  rst_n,

    // requester side, free
    input logic [           3:0] req_arvalid,
    input logic [AXI_ADDR_W-1:0] req_araddr  [4],
    input logic [ AXI_LEN_W-1:0] req_arlen   [4],
    input logic [           3:0] req_awvalid,
    input logic [AXI_ADDR_W-1:0] req_awaddr  [4],
    input logic [           3:0] req_wvalid,
    input logic [           3:0] req_bready,
    input logic [           3:0] req_rready,

    // subordinate side, free
    input logic                  arready,
    input logic                  awready,
    input logic                  wready,
    input logic                  bvalid,
    input logic [  AXI_ID_W-1:0] bid,
    input logic [           1:0] bresp,
    input logic                  rvalid,
    input logic [  AXI_ID_W-1:0] rid,
    input logic [AXI_DATA_W-1:0] rdata,
    input logic [           1:0] rresp,
    input logic                  rlast
);

  localparam int REQS       = 4;
  localparam int QUEUE_DEPTH = 16;
  localparam int SEQ_W      = 4;
  localparam int WAIT_W     = 5;
  localparam int AR_BOUND   = 8;
  localparam int AW_BOUND   = 12;
  localparam int ORDER_ROOM = 8;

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
  // Design
  // ===========================================================================
  sk_axi_if desc_axi ();
  sk_axi_if ofs_axi ();
  sk_axi_if soft_axi ();
  sk_axi_if cpl_axi ();
  sk_axi_if mem_axi ();

  logic outstanding;

  sk_axi_arbiter u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .desc_axi   (desc_axi),
      .ofs_axi    (ofs_axi),
      .soft_axi   (soft_axi),
      .cpl_axi    (cpl_axi),
      .mem_axi    (mem_axi),
      .outstanding(outstanding)
  );

  // ===========================================================================
  // Requester model
  // ===========================================================================
  // Every requester has a fixed burst length of one to three beats. Its W
  // data carries its own index and a running beat number, so a lost,
  // repeated or misrouted beat shows at the manager port.
  logic [      1:0] burst_len   [REQS];
  logic [SEQ_W-1:0] sent_beats  [REQS];
  logic [      1:0] burst_beat  [REQS];
  logic [      3:0] req_arready;
  logic [      3:0] req_awready;
  logic [      3:0] req_wready;
  logic [      3:0] req_wlast;
  logic [      3:0] req_rvalid;
  logic [      3:0] req_bvalid;

  always_ff @(posedge clk) begin
    for (int i = 0; i < REQS; i++) begin
      burst_len[i] <= burst_len[i];
    end
  end

  always_comb begin
    for (int i = 0; i < REQS; i++) begin
      assume (burst_len[i] != 2'd3);
      req_wlast[i] = burst_beat[i] == burst_len[i];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < REQS; i++) begin
      if (!rst_n) begin
        sent_beats[i] <= '0;
        burst_beat[i] <= '0;
      end else if (req_wvalid[i] && req_wready[i]) begin
        sent_beats[i] <= sent_beats[i] + 1'b1;
        burst_beat[i] <= req_wlast[i] ? 2'd0 : burst_beat[i] + 2'd1;
      end
    end
  end

  // requester channels
  function automatic logic [AXI_DATA_W-1:0] beat_data(input int index,
                                                      input logic [SEQ_W-1:0] seq);
    return AXI_DATA_W'({index[1:0], seq});
  endfunction

  assign desc_axi.arvalid = req_arvalid[0];
  assign ofs_axi.arvalid  = req_arvalid[1];
  assign soft_axi.arvalid = req_arvalid[2];
  assign cpl_axi.arvalid  = req_arvalid[3];
  assign desc_axi.araddr  = req_araddr[0];
  assign ofs_axi.araddr   = req_araddr[1];
  assign soft_axi.araddr  = req_araddr[2];
  assign cpl_axi.araddr   = req_araddr[3];
  assign desc_axi.arlen   = req_arlen[0];
  assign ofs_axi.arlen    = req_arlen[1];
  assign soft_axi.arlen   = req_arlen[2];
  assign cpl_axi.arlen    = req_arlen[3];
  assign desc_axi.arid    = AXI_ID_DESC;
  assign ofs_axi.arid     = AXI_ID_OFS;
  assign soft_axi.arid    = AXI_ID_SOFT;
  assign cpl_axi.arid     = AXI_ID_CPL;

  assign desc_axi.awvalid = req_awvalid[0];
  assign ofs_axi.awvalid  = req_awvalid[1];
  assign soft_axi.awvalid = req_awvalid[2];
  assign cpl_axi.awvalid  = req_awvalid[3];
  assign desc_axi.awaddr  = req_awaddr[0];
  assign ofs_axi.awaddr   = req_awaddr[1];
  assign soft_axi.awaddr  = req_awaddr[2];
  assign cpl_axi.awaddr   = req_awaddr[3];
  assign desc_axi.awlen   = AXI_LEN_W'(burst_len[0]);
  assign ofs_axi.awlen    = AXI_LEN_W'(burst_len[1]);
  assign soft_axi.awlen   = AXI_LEN_W'(burst_len[2]);
  assign cpl_axi.awlen    = AXI_LEN_W'(burst_len[3]);
  assign desc_axi.awid    = AXI_ID_DESC;
  assign ofs_axi.awid     = AXI_ID_OFS;
  assign soft_axi.awid    = AXI_ID_SOFT;
  assign cpl_axi.awid     = AXI_ID_CPL;

  assign desc_axi.wvalid  = req_wvalid[0];
  assign ofs_axi.wvalid   = req_wvalid[1];
  assign soft_axi.wvalid  = req_wvalid[2];
  assign cpl_axi.wvalid   = req_wvalid[3];
  assign desc_axi.wdata   = beat_data(0, sent_beats[0]);
  assign ofs_axi.wdata    = beat_data(1, sent_beats[1]);
  assign soft_axi.wdata   = beat_data(2, sent_beats[2]);
  assign cpl_axi.wdata    = beat_data(3, sent_beats[3]);
  assign desc_axi.wstrb   = '1;
  assign ofs_axi.wstrb    = '1;
  assign soft_axi.wstrb   = '1;
  assign cpl_axi.wstrb    = '1;
  assign desc_axi.wlast   = req_wlast[0];
  assign ofs_axi.wlast    = req_wlast[1];
  assign soft_axi.wlast   = req_wlast[2];
  assign cpl_axi.wlast    = req_wlast[3];

  assign desc_axi.bready  = req_bready[0];
  assign ofs_axi.bready   = req_bready[1];
  assign soft_axi.bready  = req_bready[2];
  assign cpl_axi.bready   = req_bready[3];
  assign desc_axi.rready  = req_rready[0];
  assign ofs_axi.rready   = req_rready[1];
  assign soft_axi.rready  = req_rready[2];
  assign cpl_axi.rready   = req_rready[3];

  assign req_arready = {cpl_axi.arready, soft_axi.arready, ofs_axi.arready, desc_axi.arready};
  assign req_awready = {cpl_axi.awready, soft_axi.awready, ofs_axi.awready, desc_axi.awready};
  assign req_wready  = {cpl_axi.wready, soft_axi.wready, ofs_axi.wready, desc_axi.wready};
  assign req_rvalid  = {cpl_axi.rvalid, soft_axi.rvalid, ofs_axi.rvalid, desc_axi.rvalid};
  assign req_bvalid  = {cpl_axi.bvalid, soft_axi.bvalid, ofs_axi.bvalid, desc_axi.bvalid};

  // subordinate channels
  assign mem_axi.arready = arready;
  assign mem_axi.awready = awready;
  assign mem_axi.wready  = wready;
  assign mem_axi.bvalid  = bvalid;
  assign mem_axi.bid     = bid;
  assign mem_axi.bresp   = bresp;
  assign mem_axi.rvalid  = rvalid;
  assign mem_axi.rid     = rid;
  assign mem_axi.rdata   = rdata;
  assign mem_axi.rresp   = rresp;
  assign mem_axi.rlast   = rlast;

  // ===========================================================================
  // Requester rules
  // ===========================================================================
  // A request stays up with a stable address until it is taken, and the
  // subordinate answers only the four requester IDs.
  logic [           3:0] held_ar;
  logic [           3:0] held_aw;
  logic [           3:0] held_w;
  logic [AXI_ADDR_W-1:0] held_araddr [REQS];
  logic [ AXI_LEN_W-1:0] held_arlen  [REQS];
  logic [AXI_ADDR_W-1:0] held_awaddr [REQS];

  always_ff @(posedge clk) begin
    for (int i = 0; i < REQS; i++) begin
      held_ar[i]     <= rst_n && req_arvalid[i] && !req_arready[i];
      held_aw[i]     <= rst_n && req_awvalid[i] && !req_awready[i];
      held_w[i]      <= rst_n && req_wvalid[i] && !req_wready[i];
      held_araddr[i] <= req_araddr[i];
      held_arlen[i]  <= req_arlen[i];
      held_awaddr[i] <= req_awaddr[i];
    end
  end

  always_comb begin
    for (int i = 0; i < REQS; i++) begin
      if (rst_n && held_ar[i]) begin
        assume (req_arvalid[i] && req_araddr[i] == held_araddr[i] && req_arlen[i] == held_arlen[i]);
      end
      if (rst_n && held_aw[i]) begin
        assume (req_awvalid[i] && req_awaddr[i] == held_awaddr[i]);
      end
      if (rst_n && held_w[i]) begin
        assume (req_wvalid[i]);
      end
    end
    assume (rid[AXI_ID_W-1:2] == '0);
    assume (bid[AXI_ID_W-1:2] == '0);
  end

  // ===========================================================================
  // Reference order of presented write addresses
  // ===========================================================================
  logic [                1:0] queue       [QUEUE_DEPTH];
  logic [$clog2(QUEUE_DEPTH):0] queue_count;
  logic [                1:0] queue_head;
  logic                       aw_held_m;
  logic                       aw_new;
  logic                       w_fire;
  logic [                1:0] w_tag;
  logic [          SEQ_W-1:0] w_seq;
  logic [          SEQ_W-1:0] seen_beats  [REQS];
  logic [                1:0] head_beat;

  assign aw_new     = mem_axi.awvalid && !aw_held_m;
  assign w_fire     = mem_axi.wvalid && mem_axi.wready;
  assign w_tag      = mem_axi.wdata[SEQ_W+:2];
  assign w_seq      = mem_axi.wdata[SEQ_W-1:0];
  assign queue_head = queue[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held_m   <= 1'b0;
      queue_count <= '0;
      head_beat   <= '0;
      for (int i = 0; i < REQS; i++) begin
        seen_beats[i] <= '0;
      end
    end else begin
      aw_held_m <= mem_axi.awvalid && !mem_axi.awready;
      if (w_fire) begin
        seen_beats[w_tag] <= seen_beats[w_tag] + 1'b1;
        head_beat         <= mem_axi.wlast ? 2'd0 : head_beat + 2'd1;
      end

      // pop at WLAST, push at a new address, both in one step
      if (w_fire && mem_axi.wlast) begin
        for (int e = 0; e < QUEUE_DEPTH - 1; e++) begin
          queue[e] <= queue[e+1];
        end
        if (aw_new) begin
          queue[queue_count-1] <= mem_axi.awid[1:0];
        end else begin
          queue_count <= queue_count - 1'b1;
        end
      end else if (aw_new) begin
        queue[queue_count] <= mem_axi.awid[1:0];
        queue_count        <= queue_count + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Reference of the response skids
  // ===========================================================================
  // One beat at most is in flight on each response channel: a beat accepted
  // at the port goes to the requester of its ID in the same cycle, or is held
  // until that requester takes it, and the port is closed while it is held.
  logic                  r_held;
  logic [  AXI_ID_W-1:0] r_held_id;
  logic [AXI_DATA_W-1:0] r_held_data;
  logic [           1:0] r_held_resp;
  logic                  r_held_last;
  logic                  r_offered;
  logic [  AXI_ID_W-1:0] r_expect_id;
  logic                  b_held;
  logic [  AXI_ID_W-1:0] b_held_id;
  logic [           1:0] b_held_resp;
  logic                  b_offered;
  logic [  AXI_ID_W-1:0] b_expect_id;

  assign r_offered   = r_held || (rvalid && mem_axi.rready);
  assign r_expect_id = r_held ? r_held_id : rid;
  assign b_offered   = b_held || (bvalid && mem_axi.bready);
  assign b_expect_id = b_held ? b_held_id : bid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_held <= 1'b0;
      b_held <= 1'b0;
    end else begin
      r_held <= r_offered && (req_rvalid & req_rready) == '0;
      b_held <= b_offered && (req_bvalid & req_bready) == '0;
    end
    if (rvalid && mem_axi.rready) begin
      r_held_id   <= rid;
      r_held_data <= rdata;
      r_held_resp <= rresp;
      r_held_last <= rlast;
    end
    if (bvalid && mem_axi.bready) begin
      b_held_id   <= bid;
      b_held_resp <= bresp;
    end
  end

  // ===========================================================================
  // Waiting times
  // ===========================================================================
  // The subordinate stalls a request for one cycle at most, and a requester
  // offers W beats from the cycle its write address is presented until its
  // burst is complete. These rules hold only where the progress bounds are
  // checked, so the other properties are proved for every subordinate and
  // every W timing.
  logic [WAIT_W-1:0] ar_wait [REQS];
  logic [WAIT_W-1:0] aw_wait [REQS];
  logic              ar_stalled;
  logic              aw_stalled;
  logic              w_stalled;
  logic [       4:0] owed    [REQS];

  always_ff @(posedge clk) begin
    ar_stalled <= rst_n && mem_axi.arvalid && !arready;
    aw_stalled <= rst_n && mem_axi.awvalid && !awready;
    w_stalled  <= rst_n && mem_axi.wvalid && !wready;
    for (int i = 0; i < REQS; i++) begin
      if (!rst_n) begin
        ar_wait[i] <= '0;
        aw_wait[i] <= '0;
        owed[i]    <= '0;
      end else begin
        ar_wait[i] <= (req_arvalid[i] && !req_arready[i]) ? ar_wait[i] + 1'b1 : '0;
        if (!(req_awvalid[i] && !req_awready[i])) begin
          aw_wait[i] <= '0;
        end else if (queue_count < ($clog2(QUEUE_DEPTH) + 1)'(ORDER_ROOM)) begin
          aw_wait[i] <= aw_wait[i] + 1'b1;
        end
        owed[i]    <= owed[i] + 5'(aw_new && mem_axi.awid == AXI_ID_W'(i))
                      - 5'(req_wvalid[i] && req_wready[i] && req_wlast[i]);
      end
    end
  end

  always_comb begin
    if (PROGRESS && rst_n) begin
      if (ar_stalled) begin
        assume (!mem_axi.arvalid || arready);
      end
      if (aw_stalled) begin
        assume (!mem_axi.awvalid || awready);
      end
      if (w_stalled) begin
        assume (!mem_axi.wvalid || wready);
      end
      for (int i = 0; i < REQS; i++) begin
        if (owed[i] != '0) begin
          assume (req_wvalid[i]);
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (rst_n) begin

      // W data in write address order, each beat once
      if (w_fire) begin
        assert (queue_count != '0);
        assert (w_tag == queue_head);
        assert (w_seq == seen_beats[w_tag]);
        assert (mem_axi.wlast == (head_beat == burst_len[queue_head]));
      end
      for (int i = 0; i < REQS; i++) begin
        assert ((req_wvalid[i] && req_wready[i]) == (w_fire && w_tag == 2'(i)));
      end

      // address channels carry the granted requester
      for (int i = 0; i < REQS; i++) begin
        assert ((req_arvalid[i] && req_arready[i])
                == (mem_axi.arvalid && arready && mem_axi.arid == AXI_ID_W'(i)));
        assert ((req_awvalid[i] && req_awready[i])
                == (mem_axi.awvalid && awready && mem_axi.awid == AXI_ID_W'(i)));
      end
      if (mem_axi.arvalid) begin
        assert (mem_axi.arid[AXI_ID_W-1:2] == '0);
        assert (mem_axi.araddr == req_araddr[mem_axi.arid[1:0]]);
        assert (mem_axi.arlen == req_arlen[mem_axi.arid[1:0]]);
        assert (req_arvalid[mem_axi.arid[1:0]]);
      end
      if (mem_axi.awvalid) begin
        assert (mem_axi.awid[AXI_ID_W-1:2] == '0);
        assert (mem_axi.awaddr == req_awaddr[mem_axi.awid[1:0]]);
        assert (mem_axi.awlen == AXI_LEN_W'(burst_len[mem_axi.awid[1:0]]));
        assert (req_awvalid[mem_axi.awid[1:0]]);
      end

      // responses to the requester named by their ID, through the skids
      for (int i = 0; i < REQS; i++) begin
        assert (req_rvalid[i] == (r_offered && r_expect_id[1:0] == 2'(i)));
        assert (req_bvalid[i] == (b_offered && b_expect_id[1:0] == 2'(i)));
      end
      assert (mem_axi.rready == !r_held);
      assert (mem_axi.bready == !b_held);
      if (r_held) begin
        assert (desc_axi.rid == r_held_id && soft_axi.rid == r_held_id);
        assert (desc_axi.rdata == r_held_data && cpl_axi.rdata == r_held_data);
        assert (ofs_axi.rresp == r_held_resp && soft_axi.rresp == r_held_resp);
        assert (desc_axi.rlast == r_held_last && cpl_axi.rlast == r_held_last);
      end else begin
        assert (desc_axi.rid == rid && soft_axi.rid == rid);
        assert (desc_axi.rdata == rdata && cpl_axi.rdata == rdata);
        assert (ofs_axi.rresp == rresp && soft_axi.rresp == rresp);
        assert (desc_axi.rlast == rlast && cpl_axi.rlast == rlast);
      end
      if (b_held) begin
        assert (cpl_axi.bid == b_held_id && soft_axi.bid == b_held_id);
        assert (cpl_axi.bresp == b_held_resp && desc_axi.bresp == b_held_resp);
      end else begin
        assert (cpl_axi.bid == bid && soft_axi.bid == bid);
        assert (cpl_axi.bresp == bresp && desc_axi.bresp == bresp);
      end

      // progress within a bound
      if (PROGRESS) begin
        for (int i = 0; i < REQS; i++) begin
          assert (ar_wait[i] < WAIT_W'(AR_BOUND));
          assert (aw_wait[i] < WAIT_W'(AW_BOUND));
        end
      end
    end else begin
      assert (!mem_axi.arvalid && !mem_axi.awvalid && !mem_axi.wvalid);
      assert (!mem_axi.rready && !mem_axi.bready);
    end
  end

  // Invariants that close the induction: the reference order matches the
  // arbiter's own queue, and every requester stands at the beat seen.
  logic [4:0] queued [REQS];

  always_comb begin
    for (int i = 0; i < REQS; i++) begin
      queued[i] = '0;
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        if (e < int'(queue_count) && queue[e] == 2'(i)) begin
          queued[i] = queued[i] + 5'd1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (aw_held_m == u_dut.aw_locked);
      assert (r_held == u_dut.r_skid_full && b_held == u_dut.b_skid_full);
      if (r_held) begin
        assert (r_held_id == u_dut.r_skid_id && r_held_data == u_dut.r_skid_data);
        assert (r_held_resp == u_dut.r_skid_resp && r_held_last == u_dut.r_skid_last);
      end
      if (b_held) begin
        assert (b_held_id == u_dut.b_skid_id && b_held_resp == u_dut.b_skid_resp);
      end
      assert (queue_count == u_dut.order_count);
      assert (queue_count <= 8);
      assert (u_dut.order_wr == 3'(u_dut.order_rd + 3'(u_dut.order_count)));
      for (int e = 0; e < 8; e++) begin
        if (e < int'(queue_count)) begin
          assert (queue[e] == u_dut.order_mem[3'(u_dut.order_rd + 3'(e))]);
        end
      end
      if (queue_count == '0) begin
        assert (head_beat == 2'd0);
      end
      for (int i = 0; i < REQS; i++) begin
        assert (burst_beat[i] <= burst_len[i]);
        assert (seen_beats[i] == sent_beats[i]);
        assert (owed[i] == queued[i]);
        if (queue_count != '0 && queue_head == 2'(i)) begin
          assert (burst_beat[i] == head_beat);
        end else begin
          assert (burst_beat[i] == 2'd0);
        end
      end
    end
  end

endmodule
