// =============================================================================
// sk_axi_arbiter.sv : four AXI requesters onto one manager port
// =============================================================================
module sk_axi_arbiter #(
    parameter int W_ORDER_DEPTH = 8
) (
    input  logic         clk,
    input  logic         rst_n,
           sk_axi_if.sub desc_axi,
           sk_axi_if.sub ofs_axi,
           sk_axi_if.sub soft_axi,
           sk_axi_if.sub cpl_axi,
           sk_axi_if.mgr mem_axi,
    output logic         outstanding
);
  import sk_pkg::*;

  localparam int REQS = 4;
  localparam int SEL_W = 2;
  localparam int ORDER_W = $clog2(W_ORDER_DEPTH);
  localparam int COUNT_W = 8;

  typedef logic [SEL_W-1:0] sel_t;

  // ---------------------------------------------------------------------------
  // Requester channels as arrays, index = AXI ID
  // ---------------------------------------------------------------------------
  logic [      REQS-1:0] ar_valid;
  logic [      REQS-1:0] ar_ready;
  logic [AXI_ADDR_W-1:0] ar_addr  [REQS];
  logic [ AXI_LEN_W-1:0] ar_len   [REQS];

  logic [      REQS-1:0] aw_valid;
  logic [      REQS-1:0] aw_ready;
  logic [AXI_ADDR_W-1:0] aw_addr  [REQS];
  logic [ AXI_LEN_W-1:0] aw_len   [REQS];

  logic [      REQS-1:0] w_valid;
  logic [      REQS-1:0] w_ready;
  logic [AXI_DATA_W-1:0] w_data   [REQS];
  logic [AXI_STRB_W-1:0] w_strb   [REQS];
  logic [      REQS-1:0] w_last;

  logic [      REQS-1:0] b_ready;
  logic [      REQS-1:0] r_ready;

  assign ar_valid = {cpl_axi.arvalid, soft_axi.arvalid, ofs_axi.arvalid, desc_axi.arvalid};
  assign aw_valid = {cpl_axi.awvalid, soft_axi.awvalid, ofs_axi.awvalid, desc_axi.awvalid};
  assign w_valid = {cpl_axi.wvalid, soft_axi.wvalid, ofs_axi.wvalid, desc_axi.wvalid};
  assign w_last = {cpl_axi.wlast, soft_axi.wlast, ofs_axi.wlast, desc_axi.wlast};
  assign b_ready = {cpl_axi.bready, soft_axi.bready, ofs_axi.bready, desc_axi.bready};
  assign r_ready = {cpl_axi.rready, soft_axi.rready, ofs_axi.rready, desc_axi.rready};

  assign ar_addr[0] = desc_axi.araddr;
  assign ar_addr[1] = ofs_axi.araddr;
  assign ar_addr[2] = soft_axi.araddr;
  assign ar_addr[3] = cpl_axi.araddr;
  assign ar_len[0] = desc_axi.arlen;
  assign ar_len[1] = ofs_axi.arlen;
  assign ar_len[2] = soft_axi.arlen;
  assign ar_len[3] = cpl_axi.arlen;

  assign aw_addr[0] = desc_axi.awaddr;
  assign aw_addr[1] = ofs_axi.awaddr;
  assign aw_addr[2] = soft_axi.awaddr;
  assign aw_addr[3] = cpl_axi.awaddr;
  assign aw_len[0] = desc_axi.awlen;
  assign aw_len[1] = ofs_axi.awlen;
  assign aw_len[2] = soft_axi.awlen;
  assign aw_len[3] = cpl_axi.awlen;

  assign w_data[0] = desc_axi.wdata;
  assign w_data[1] = ofs_axi.wdata;
  assign w_data[2] = soft_axi.wdata;
  assign w_data[3] = cpl_axi.wdata;
  assign w_strb[0] = desc_axi.wstrb;
  assign w_strb[1] = ofs_axi.wstrb;
  assign w_strb[2] = soft_axi.wstrb;
  assign w_strb[3] = cpl_axi.wstrb;

  // ---------------------------------------------------------------------------
  // Round-robin pick, starting after the last grant
  // ---------------------------------------------------------------------------
  function automatic sel_t rr_pick(input logic [REQS-1:0] valid, input sel_t last);
    sel_t pick;
    sel_t candidate;
    pick = last;
    for (int step = REQS; step >= 1; step--) begin
      candidate = sel_t'(last + sel_t'(step));
      if (valid[candidate]) begin
        pick = candidate;
      end
    end
    return pick;
  endfunction

  // ---------------------------------------------------------------------------
  // Read address
  // ---------------------------------------------------------------------------
  logic ar_locked;
  sel_t ar_sel;
  sel_t ar_last_grant;
  sel_t ar_cur;
  logic ar_fire;

  assign ar_cur          = ar_locked ? ar_sel : rr_pick(ar_valid, ar_last_grant);
  assign mem_axi.arvalid = rst_n && (ar_locked || (|ar_valid));
  assign mem_axi.arid    = AXI_ID_W'(ar_cur);
  assign mem_axi.araddr  = ar_addr[ar_cur];
  assign mem_axi.arlen   = ar_len[ar_cur];
  assign ar_fire         = mem_axi.arvalid && mem_axi.arready;

  always_comb begin
    ar_ready = '0;
    ar_ready[ar_cur] = ar_fire;
  end

  // Once presented, the choice is held until accepted so the manager side
  // keeps its payload stable.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_locked     <= 1'b0;
      ar_sel        <= '0;
      ar_last_grant <= sel_t'(REQS - 1);
    end else if (ar_fire) begin
      ar_locked     <= 1'b0;
      ar_last_grant <= ar_cur;
    end else if (mem_axi.arvalid) begin
      ar_locked <= 1'b1;
      ar_sel    <= ar_cur;
    end
  end

  // ---------------------------------------------------------------------------
  // Write address and W order queue
  // ---------------------------------------------------------------------------
  logic               aw_locked;
  sel_t               aw_sel;
  sel_t               aw_last_grant;
  sel_t               aw_cur;
  logic               aw_fire;
  logic               aw_new;

  sel_t               order_mem     [W_ORDER_DEPTH];
  logic [ORDER_W-1:0] order_wr;
  logic [ORDER_W-1:0] order_rd;
  logic [  ORDER_W:0] order_count;
  logic               order_full;
  logic               order_empty;
  logic               order_push;
  logic               order_pop;
  sel_t               w_cur;
  logic               w_fire;

  assign order_full      = order_count == (ORDER_W + 1)'(W_ORDER_DEPTH);
  assign order_empty     = order_count == '0;

  assign aw_cur          = aw_locked ? aw_sel : rr_pick(aw_valid, aw_last_grant);
  assign aw_new          = !aw_locked && (|aw_valid) && !order_full;
  assign mem_axi.awvalid = rst_n && (aw_locked || aw_new);
  assign mem_axi.awid    = AXI_ID_W'(aw_cur);
  assign mem_axi.awaddr  = aw_addr[aw_cur];
  assign mem_axi.awlen   = aw_len[aw_cur];
  assign aw_fire         = mem_axi.awvalid && mem_axi.awready;

  always_comb begin
    aw_ready = '0;
    aw_ready[aw_cur] = aw_fire;
  end

  // The W owner is queued when the address is first presented, not when it
  // is accepted, so a subordinate that waits for WVALID before AWREADY still
  // sees the data.
  assign order_push = mem_axi.awvalid && !aw_locked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_locked     <= 1'b0;
      aw_sel        <= '0;
      aw_last_grant <= sel_t'(REQS - 1);
    end else if (aw_fire) begin
      aw_locked     <= 1'b0;
      aw_last_grant <= aw_cur;
    end else if (mem_axi.awvalid) begin
      aw_locked <= 1'b1;
      aw_sel    <= aw_cur;
    end
  end

  // ---------------------------------------------------------------------------
  // Write data in address order
  // ---------------------------------------------------------------------------
  assign w_cur          = order_mem[order_rd];
  assign mem_axi.wvalid = rst_n && !order_empty && w_valid[w_cur];
  assign mem_axi.wdata  = w_data[w_cur];
  assign mem_axi.wstrb  = w_strb[w_cur];
  // WLAST is held low without valid, because the order queue's head entry is
  // unknown while the queue is empty and the port must show known controls.
  assign mem_axi.wlast  = mem_axi.wvalid && w_last[w_cur];
  assign w_fire         = mem_axi.wvalid && mem_axi.wready;
  assign order_pop      = w_fire && mem_axi.wlast;

  always_comb begin
    w_ready = '0;
    w_ready[w_cur] = mem_axi.wready && !order_empty && rst_n;
  end

  always_ff @(posedge clk) begin
    if (order_push) begin
      order_mem[order_wr] <= aw_cur;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_wr    <= '0;
      order_rd    <= '0;
      order_count <= '0;
    end else begin
      if (order_push) begin
        order_wr <= order_wr + 1'b1;
      end
      if (order_pop) begin
        order_rd <= order_rd + 1'b1;
      end
      order_count <= order_count + (ORDER_W + 1)'(order_push) - (ORDER_W + 1)'(order_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Response skid buffers
  // ---------------------------------------------------------------------------
  // RREADY and BREADY come from the skid registers alone, so no response
  // input reaches them in the same cycle. A beat passes straight to its
  // requester while the skid is empty. A beat its requester does not take is
  // held and offered from the skid, and the port stays closed until it is taken.
  logic                  r_skid_full;
  logic [  AXI_ID_W-1:0] r_skid_id;
  logic [AXI_DATA_W-1:0] r_skid_data;
  logic [           1:0] r_skid_resp;
  logic                  r_skid_last;

  logic                  r_valid;
  logic [  AXI_ID_W-1:0] r_id;
  logic [AXI_DATA_W-1:0] r_data;
  logic [           1:0] r_resp;
  logic                  r_last;
  sel_t                  r_route;
  logic                  r_taken;
  logic                  r_fire;

  assign mem_axi.rready = rst_n && !r_skid_full;
  assign r_fire         = mem_axi.rvalid && mem_axi.rready;

  assign r_valid        = r_skid_full || r_fire;
  assign r_id           = r_skid_full ? r_skid_id : mem_axi.rid;
  assign r_data         = r_skid_full ? r_skid_data : mem_axi.rdata;
  assign r_resp         = r_skid_full ? r_skid_resp : mem_axi.rresp;
  assign r_last         = r_skid_full ? r_skid_last : mem_axi.rlast;
  assign r_route        = r_id[SEL_W-1:0];
  assign r_taken        = r_valid && r_ready[r_route];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_skid_full <= 1'b0;
    end else begin
      r_skid_full <= r_valid && !r_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) begin
      r_skid_id   <= mem_axi.rid;
      r_skid_data <= mem_axi.rdata;
      r_skid_resp <= mem_axi.rresp;
      r_skid_last <= mem_axi.rlast;
    end
  end

  logic                b_skid_full;
  logic [AXI_ID_W-1:0] b_skid_id;
  logic [         1:0] b_skid_resp;

  logic                b_valid;
  logic [AXI_ID_W-1:0] b_id;
  logic [         1:0] b_resp;
  sel_t                b_route;
  logic                b_taken;
  logic                b_fire;

  assign mem_axi.bready = rst_n && !b_skid_full;
  assign b_fire         = mem_axi.bvalid && mem_axi.bready;

  assign b_valid        = b_skid_full || b_fire;
  assign b_id           = b_skid_full ? b_skid_id : mem_axi.bid;
  assign b_resp         = b_skid_full ? b_skid_resp : mem_axi.bresp;
  assign b_route        = b_id[SEL_W-1:0];
  assign b_taken        = b_valid && b_ready[b_route];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_skid_full <= 1'b0;
    end else begin
      b_skid_full <= b_valid && !b_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (b_fire) begin
      b_skid_id   <= mem_axi.bid;
      b_skid_resp <= mem_axi.bresp;
    end
  end

  // ---------------------------------------------------------------------------
  // Requester side
  // ---------------------------------------------------------------------------
  assign desc_axi.arready = ar_ready[0];
  assign ofs_axi.arready  = ar_ready[1];
  assign soft_axi.arready = ar_ready[2];
  assign cpl_axi.arready  = ar_ready[3];

  assign desc_axi.awready = aw_ready[0];
  assign ofs_axi.awready  = aw_ready[1];
  assign soft_axi.awready = aw_ready[2];
  assign cpl_axi.awready  = aw_ready[3];

  assign desc_axi.wready  = w_ready[0];
  assign ofs_axi.wready   = w_ready[1];
  assign soft_axi.wready  = w_ready[2];
  assign cpl_axi.wready   = w_ready[3];

  assign desc_axi.rvalid  = r_valid && (r_route == 2'd0);
  assign ofs_axi.rvalid   = r_valid && (r_route == 2'd1);
  assign soft_axi.rvalid  = r_valid && (r_route == 2'd2);
  assign cpl_axi.rvalid   = r_valid && (r_route == 2'd3);

  assign desc_axi.bvalid  = b_valid && (b_route == 2'd0);
  assign ofs_axi.bvalid   = b_valid && (b_route == 2'd1);
  assign soft_axi.bvalid  = b_valid && (b_route == 2'd2);
  assign cpl_axi.bvalid   = b_valid && (b_route == 2'd3);

  assign desc_axi.rid     = r_id;
  assign desc_axi.rdata   = r_data;
  assign desc_axi.rresp   = r_resp;
  assign desc_axi.rlast   = r_last;
  assign ofs_axi.rid      = r_id;
  assign ofs_axi.rdata    = r_data;
  assign ofs_axi.rresp    = r_resp;
  assign ofs_axi.rlast    = r_last;
  assign soft_axi.rid     = r_id;
  assign soft_axi.rdata   = r_data;
  assign soft_axi.rresp   = r_resp;
  assign soft_axi.rlast   = r_last;
  assign cpl_axi.rid      = r_id;
  assign cpl_axi.rdata    = r_data;
  assign cpl_axi.rresp    = r_resp;
  assign cpl_axi.rlast    = r_last;

  assign desc_axi.bid     = b_id;
  assign desc_axi.bresp   = b_resp;
  assign ofs_axi.bid      = b_id;
  assign ofs_axi.bresp    = b_resp;
  assign soft_axi.bid     = b_id;
  assign soft_axi.bresp   = b_resp;
  assign cpl_axi.bid      = b_id;
  assign cpl_axi.bresp    = b_resp;

  // ---------------------------------------------------------------------------
  // Outstanding transactions
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] reads_open;
  logic [COUNT_W-1:0] writes_open;
  logic               r_done;
  logic               b_done;

  assign r_done = mem_axi.rvalid && mem_axi.rready && mem_axi.rlast;
  assign b_done = mem_axi.bvalid && mem_axi.bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open  <= '0;
      writes_open <= '0;
    end else begin
      reads_open  <= reads_open + COUNT_W'(ar_fire) - COUNT_W'(r_done);
      writes_open <= writes_open + COUNT_W'(aw_fire) - COUNT_W'(b_done);
    end
  end

  assign outstanding = (reads_open != '0) || (writes_open != '0) || !order_empty
      || mem_axi.arvalid || mem_axi.awvalid || r_skid_full || b_skid_full;

endmodule
