// =============================================================================
// sk_axi_arbiter_chk.sv : AXI handshake and W order assertions
// =============================================================================
module sk_axi_arbiter_chk
  import sk_pkg::*;
#(
    parameter  int ORDER_DEPTH = 8,
    localparam int ORDER_W     = $clog2(ORDER_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // manager side
    input logic                  arvalid,
    input logic                  arready,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [ AXI_LEN_W-1:0] arlen,
    input logic                  awvalid,
    input logic                  awready,
    input logic [  AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [ AXI_LEN_W-1:0] awlen,
    input logic                  wvalid,
    input logic                  wready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic                  wlast,
    input logic                  rvalid,
    input logic                  rready,
    input logic [  AXI_ID_W-1:0] rid,
    input logic [AXI_DATA_W-1:0] rdata,
    input logic [           1:0] rresp,
    input logic                  rlast,
    input logic                  bvalid,
    input logic                  bready,
    input logic [  AXI_ID_W-1:0] bid,
    input logic [           1:0] bresp,

    // requester side
    input logic [           3:0] req_arvalid,
    input logic [           3:0] req_arready,
    input logic [AXI_ADDR_W-1:0] req_araddr [4],
    input logic [ AXI_LEN_W-1:0] req_arlen  [4],
    input logic [           3:0] req_awvalid,
    input logic [           3:0] req_awready,
    input logic [AXI_ADDR_W-1:0] req_awaddr [4],
    input logic [ AXI_LEN_W-1:0] req_awlen  [4],
    input logic [           3:0] req_wvalid,
    input logic [           3:0] req_wready,
    input logic [AXI_DATA_W-1:0] req_wdata  [4],
    input logic [           3:0] req_wlast,
    input logic [           3:0] req_rvalid,
    input logic [           3:0] req_rready,
    input logic [  AXI_ID_W-1:0] req_rid    [4],
    input logic [AXI_DATA_W-1:0] req_rdata  [4],
    input logic [           1:0] req_rresp  [4],
    input logic [           3:0] req_rlast,
    input logic [           3:0] req_bvalid,
    input logic [           3:0] req_bready,
    input logic [  AXI_ID_W-1:0] req_bid    [4],
    input logic [           1:0] req_bresp  [4],
    input logic [           1:0] w_owner,
    input logic [           7:0] reads_open,
    input logic [           7:0] writes_open,

    // W order queue
    input logic               aw_locked,
    input logic [  ORDER_W:0] order_count,
    input logic [ORDER_W-1:0] order_rd,
    input logic [ORDER_W-1:0] order_wr,
    input logic [        1:0] order_mem  [ORDER_DEPTH],

    // response skids
    input logic r_skid_full,
    input logic b_skid_full
);

  default clocking cb @(posedge clk);
  endclocking

  // Checks follow the reset as the unit's registers saw it at each edge,
  // because the registered reset changes on the edge itself.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Manager side stability
  // ---------------------------------------------------------------------------
  a_ar_stable :
  assert property (arvalid && !arready |=> arvalid && $stable(
      arid
  ) && $stable(
      araddr
  ) && $stable(
      arlen
  ));

  a_aw_stable :
  assert property (awvalid && !awready |=> awvalid && $stable(
      awid
  ) && $stable(
      awaddr
  ) && $stable(
      awlen
  ));

  a_w_stable :
  assert property (wvalid && !wready |=> wvalid && $stable(wdata) && $stable(wlast));

  a_ar_id_is_source :
  assert property (arvalid && arready |-> req_arready[arid[1:0]] && arid[3:2] == '0);

  a_aw_id_is_source :
  assert property (awvalid && awready |-> req_awready[awid[1:0]] && awid[3:2] == '0);

  // ---------------------------------------------------------------------------
  // Requester side stability
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < 4; i++) begin : g_requester
    a_req_ar_held :
    assert property (req_arvalid[i] && !req_arready[i] |=> req_arvalid[i]);

    a_req_aw_held :
    assert property (req_awvalid[i] && !req_awready[i] |=> req_awvalid[i]);

    a_req_w_held :
    assert property (req_wvalid[i] && !req_wready[i] && wvalid && w_owner == i |=> req_wvalid[i]);

    a_one_ar_grant :
    assert property (req_arready[i] |-> (req_arready & ~(4'b1 << i)) == '0);
  end

  // ---------------------------------------------------------------------------
  // Address channels carry the granted requester
  // ---------------------------------------------------------------------------
  a_ar_request :
  assert property (arvalid |-> arid[3:2] == '0 && req_arvalid[arid[1:0]]
                   && araddr == req_araddr[arid[1:0]] && arlen == req_arlen[arid[1:0]])
  else $error("AR of ID %0d does not carry its requester's address and length", arid);

  a_aw_request :
  assert property (awvalid |-> awid[3:2] == '0 && req_awvalid[awid[1:0]]
                   && awaddr == req_awaddr[awid[1:0]] && awlen == req_awlen[awid[1:0]])
  else $error("AW of ID %0d does not carry its requester's address and length", awid);

  for (genvar i = 0; i < 4; i++) begin : g_handshake
    a_ar_handshake :
    assert property ((req_arvalid[i] && req_arready[i])
                     == (arvalid && arready && arid == AXI_ID_W'(i)))
    else $error("AR handshake of requester %0d without a manager AR of its ID", i);

    a_aw_handshake :
    assert property ((req_awvalid[i] && req_awready[i])
                     == (awvalid && awready && awid == AXI_ID_W'(i)))
    else $error("AW handshake of requester %0d without a manager AW of its ID", i);
  end

  // ---------------------------------------------------------------------------
  // Quiet in reset
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !arvalid && !awvalid && !wvalid && !rready
                   && !bready);

  // ---------------------------------------------------------------------------
  // Reference order of presented write addresses
  // ---------------------------------------------------------------------------
  localparam int MODEL_DEPTH = 16;
  localparam int MODEL_W = $clog2(MODEL_DEPTH);
  localparam int LONG_LEN = 2;

  logic [          1:0] model_id    [MODEL_DEPTH];
  logic [AXI_LEN_W-1:0] model_len   [MODEL_DEPTH];
  logic [  MODEL_W-1:0] model_rd;
  logic [  MODEL_W-1:0] model_wr;
  logic [    MODEL_W:0] model_count;
  logic [AXI_LEN_W-1:0] w_beat;
  logic                 aw_held;
  logic                 aw_new;
  logic                 w_fire;
  logic                 model_pop;
  logic [          1:0] head_id;
  logic [AXI_LEN_W-1:0] head_len;
  logic                 head_known;

  assign aw_new     = awvalid && !aw_held;
  assign w_fire     = wvalid && wready;
  assign head_known = model_count != '0;
  assign head_id    = model_id[model_rd];
  assign head_len   = model_len[model_rd];
  assign model_pop  = w_fire && wlast && head_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held     <= 1'b0;
      model_rd    <= '0;
      model_wr    <= '0;
      model_count <= '0;
      w_beat      <= '0;
    end else begin
      aw_held <= awvalid && !awready;
      if (aw_new) begin
        model_id[model_wr]  <= awid[1:0];
        model_len[model_wr] <= awlen;
        model_wr            <= model_wr + 1'b1;
      end
      if (model_pop) begin
        model_rd <= model_rd + 1'b1;
      end
      model_count <= model_count + (MODEL_W + 1)'(aw_new) - (MODEL_W + 1)'(model_pop);
      if (w_fire) begin
        w_beat <= wlast ? '0 : w_beat + 1'b1;
      end
    end
  end

  a_model_room :
  assert property (model_count < (MODEL_W + 1)'(MODEL_DEPTH));

  // ---------------------------------------------------------------------------
  // W data in write address order, each beat once
  // ---------------------------------------------------------------------------
  a_w_after_aw :
  assert property (w_fire |-> head_known)
  else $error("W beat without a presented write address");

  a_w_owner :
  assert property (w_fire && head_known |-> w_owner == head_id)
  else $error("W beat of requester %0d, expected %0d", w_owner, head_id);

  a_w_data :
  assert property (w_fire && head_known |-> wdata == req_wdata[head_id]
                   && wlast == req_wlast[head_id])
  else $error("W beat differs from requester %0d's beat", head_id);

  a_w_last :
  assert property (w_fire && head_known |-> wlast == (w_beat == head_len))
  else $error("WLAST at beat %0d of a burst with AWLEN %0d", w_beat, head_len);

  for (genvar i = 0; i < 4; i++) begin : g_w_handshake
    a_w_handshake :
    assert property ((req_wvalid[i] && req_wready[i]) == (w_fire && head_known && head_id == 2'(i)))
    else $error("W handshake of requester %0d does not match one manager W beat", i);
  end

  // ---------------------------------------------------------------------------
  // Order queue against the reference
  // ---------------------------------------------------------------------------
  // These invariants close the proof of the W order by induction.
  a_aw_held :
  assert property (aw_held == aw_locked)
  else $error("AW hold %0d, arbiter lock %0d", aw_held, aw_locked);

  a_order_count :
  assert property (model_count == (MODEL_W + 1)'(order_count))
  else $error("W order queue holds %0d entries, expected %0d", order_count, model_count);

  a_order_room :
  assert property (order_count <= (ORDER_W + 1)'(ORDER_DEPTH))
  else $error("W order queue count %0d past its depth", order_count);

  a_order_pointers :
  assert property (order_wr == ORDER_W'(order_rd + ORDER_W'(order_count)))
  else
    $error("W order queue pointers %0d and %0d with %0d entries", order_wr, order_rd, order_count);

  for (genvar e = 0; e < ORDER_DEPTH; e++) begin : g_order_entry
    a_order_entry :
    assert property (e < model_count |-> order_mem[ORDER_W'(order_rd + ORDER_W'(e))]
                     == model_id[MODEL_W'(model_rd + MODEL_W'(e))])
    else $error("W order queue entry %0d differs from the presented write addresses", e);
  end

  a_beat_range :
  assert property (head_known |-> w_beat <= head_len)
  else $error("W beat count %0d past AWLEN %0d", w_beat, head_len);

  // ---------------------------------------------------------------------------
  // Progress within a bound
  // ---------------------------------------------------------------------------
  // The bounds hold where the subordinate stalls a channel one cycle at most,
  // every requester that owes W beats offers them, and bursts are at most
  // three beats long. A waiting count is cleared on a cycle that breaks these
  // rules, and the AW count stays cleared until the order queue has emptied
  // under them, since a queue filled while the rules were broken drains
  // slower than the bound. An AW request also waits for room in the W order
  // queue, which only the W drain makes, so the AW count runs only while the
  // queue has room. A full queue of three-beat bursts, drained one beat every
  // other cycle, held a request for 23 cycles.
  localparam int WAIT_W = 5;
  localparam int AR_BOUND = 8;
  localparam int AW_BOUND = 12;

  logic              ar_stalled;
  logic              aw_stalled;
  logic              w_stalled;
  logic [       4:0] owed       [4];
  logic [ MODEL_W:0] long_count;
  logic              ar_rules;
  logic              aw_rules;
  logic              aw_settled;
  logic [WAIT_W-1:0] ar_wait    [4];
  logic [WAIT_W-1:0] aw_wait    [4];

  always_comb begin
    ar_rules = !(ar_stalled && arvalid && !arready);
    aw_rules = !(aw_stalled && awvalid && !awready) && !(w_stalled && wvalid && !wready)
               && long_count == '0;
    for (int i = 0; i < 4; i++) begin
      if (owed[i] != '0 && !req_wvalid[i]) begin
        aw_rules = 1'b0;
      end
      if (req_awvalid[i] && req_awlen[i] > AXI_LEN_W'(LONG_LEN)) begin
        aw_rules = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_stalled <= 1'b0;
      aw_stalled <= 1'b0;
      w_stalled  <= 1'b0;
      long_count <= '0;
      aw_settled <= 1'b0;
      for (int i = 0; i < 4; i++) begin
        owed[i]    <= '0;
        ar_wait[i] <= '0;
        aw_wait[i] <= '0;
      end
    end else begin
      ar_stalled <= arvalid && !arready;
      aw_stalled <= awvalid && !awready;
      w_stalled <= wvalid && !wready;
      long_count <= long_count + (MODEL_W + 1)'(aw_new && awlen > AXI_LEN_W'(LONG_LEN))
                    - (MODEL_W + 1)'(model_pop && head_len > AXI_LEN_W'(LONG_LEN));
      if (!aw_rules) begin
        aw_settled <= 1'b0;
      end else if (!head_known) begin
        aw_settled <= 1'b1;
      end
      for (int i = 0; i < 4; i++) begin
        owed[i] <= owed[i] + 5'(aw_new && awid == AXI_ID_W'(i))
                   - 5'(req_wvalid[i] && req_wready[i] && req_wlast[i]);
        ar_wait[i] <= (ar_rules && req_arvalid[i] && !req_arready[i]) ? ar_wait[i] + 1'b1 : '0;
        if (!(aw_rules && aw_settled && req_awvalid[i] && !req_awready[i])) begin
          aw_wait[i] <= '0;
        end else if (model_count < (MODEL_W + 1)'(ORDER_DEPTH)) begin
          aw_wait[i] <= aw_wait[i] + 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < 4; i++) begin : g_progress
    a_ar_progress :
    assert property (ar_wait[i] < WAIT_W'(AR_BOUND))
    else $error("AR request of requester %0d waits %0d cycles", i, ar_wait[i]);

    a_aw_progress :
    assert property (aw_wait[i] < WAIT_W'(AW_BOUND))
    else $error("AW request of requester %0d waits %0d cycles", i, aw_wait[i]);
  end

  // ---------------------------------------------------------------------------
  // Response skids
  // ---------------------------------------------------------------------------
  // Each channel is modelled as one beat in flight: a beat accepted at the
  // port is offered to the requester named by its ID in the same cycle, and
  // held until that requester takes it. Port readies must follow the skid
  // register alone, so no response input reaches them within a cycle.
  localparam int COUNT_W = 4;

  logic                  r_accept;
  logic                  r_offered;
  logic                  r_held;
  logic [  AXI_ID_W-1:0] r_held_id;
  logic [AXI_DATA_W-1:0] r_held_data;
  logic [           1:0] r_held_resp;
  logic                  r_held_last;
  logic [  AXI_ID_W-1:0] r_expect_id;
  logic [AXI_DATA_W-1:0] r_expect_data;
  logic [           1:0] r_expect_resp;
  logic                  r_expect_last;
  logic [           3:0] r_taken;
  logic [   COUNT_W-1:0] r_accepted    [4];
  logic [   COUNT_W-1:0] r_delivered   [4];

  logic                  b_accept;
  logic                  b_offered;
  logic                  b_held;
  logic [  AXI_ID_W-1:0] b_held_id;
  logic [           1:0] b_held_resp;
  logic [  AXI_ID_W-1:0] b_expect_id;
  logic [           1:0] b_expect_resp;
  logic [           3:0] b_taken;
  logic [   COUNT_W-1:0] b_accepted    [4];
  logic [   COUNT_W-1:0] b_delivered   [4];

  assign r_accept      = rvalid && rready;
  assign r_offered     = r_held || r_accept;
  assign r_expect_id   = r_held ? r_held_id : rid;
  assign r_expect_data = r_held ? r_held_data : rdata;
  assign r_expect_resp = r_held ? r_held_resp : rresp;
  assign r_expect_last = r_held ? r_held_last : rlast;
  assign r_taken       = req_rvalid & req_rready;

  assign b_accept      = bvalid && bready;
  assign b_offered     = b_held || b_accept;
  assign b_expect_id   = b_held ? b_held_id : bid;
  assign b_expect_resp = b_held ? b_held_resp : bresp;
  assign b_taken       = req_bvalid & req_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_held <= 1'b0;
      b_held <= 1'b0;
      for (int i = 0; i < 4; i++) begin
        r_accepted[i]  <= '0;
        r_delivered[i] <= '0;
        b_accepted[i]  <= '0;
        b_delivered[i] <= '0;
      end
    end else begin
      r_held <= r_offered && r_taken == '0;
      b_held <= b_offered && b_taken == '0;
      for (int i = 0; i < 4; i++) begin
        r_accepted[i]  <= r_accepted[i] + COUNT_W'(r_accept && rid[1:0] == 2'(i));
        r_delivered[i] <= r_delivered[i] + COUNT_W'(r_taken[i]);
        b_accepted[i]  <= b_accepted[i] + COUNT_W'(b_accept && bid[1:0] == 2'(i));
        b_delivered[i] <= b_delivered[i] + COUNT_W'(b_taken[i]);
      end
    end
    if (r_accept) begin
      r_held_id   <= rid;
      r_held_data <= rdata;
      r_held_resp <= rresp;
      r_held_last <= rlast;
    end
    if (b_accept) begin
      b_held_id   <= bid;
      b_held_resp <= bresp;
    end
  end

  // port ready from the skid register
  a_r_ready_registered :
  assert property (rready == !r_skid_full && r_skid_full == r_held)
  else $error("RREADY %0d with skid full %0d, expected held %0d", rready, r_skid_full, r_held);

  a_b_ready_registered :
  assert property (bready == !b_skid_full && b_skid_full == b_held)
  else $error("BREADY %0d with skid full %0d, expected held %0d", bready, b_skid_full, b_held);

  // full rate while the requester takes each beat
  a_r_full_rate :
  assert property (r_accept && req_rready[rid[1:0]] |=> rready);

  a_b_full_rate :
  assert property (b_accept && req_bready[bid[1:0]] |=> bready);

  for (genvar i = 0; i < 4; i++) begin : g_response
    logic [AXI_ID_W+AXI_DATA_W+2:0] r_payload;
    logic [           AXI_ID_W+1:0] b_payload;

    assign r_payload = {req_rid[i], req_rdata[i], req_rresp[i], req_rlast[i]};
    assign b_payload = {req_bid[i], req_bresp[i]};

    a_r_offer :
    assert property (req_rvalid[i] == (r_offered && r_expect_id[1:0] == 2'(i)))
    else $error("R valid of requester %0d does not follow the beat of ID %0d", i, r_expect_id);

    a_r_payload :
    assert property (req_rvalid[i] |-> req_rid[i] == r_expect_id && req_rdata[i] == r_expect_data
                     && req_rresp[i] == r_expect_resp && req_rlast[i] == r_expect_last)
    else $error("R beat offered to requester %0d differs from the beat accepted", i);

    a_r_stable :
    assert property (req_rvalid[i] && !req_rready[i] |=> req_rvalid[i] && $stable(r_payload));

    a_r_balance :
    assert property (COUNT_W'(r_accepted[i] - r_delivered[i])
                     == COUNT_W'(r_held && r_held_id[1:0] == 2'(i)))
    else $error("requester %0d took %0d of %0d R beats", i, r_delivered[i], r_accepted[i]);

    a_b_offer :
    assert property (req_bvalid[i] == (b_offered && b_expect_id[1:0] == 2'(i)))
    else $error("B valid of requester %0d does not follow the response of ID %0d", i, b_expect_id);

    a_b_payload :
    assert property (req_bvalid[i] |-> req_bid[i] == b_expect_id && req_bresp[i] == b_expect_resp)
    else $error("B response offered to requester %0d differs from the response accepted", i);

    a_b_stable :
    assert property (req_bvalid[i] && !req_bready[i] |=> req_bvalid[i] && $stable(b_payload));

    a_b_balance :
    assert property (COUNT_W'(b_accepted[i] - b_delivered[i])
                     == COUNT_W'(b_held && b_held_id[1:0] == 2'(i)))
    else $error("requester %0d took %0d of %0d B responses", i, b_delivered[i], b_accepted[i]);
  end

  // ---------------------------------------------------------------------------
  // Outstanding counts
  // ---------------------------------------------------------------------------
  a_read_response_expected :
  assert property (rvalid && rready && rlast |-> reads_open != '0);

  a_write_response_expected :
  assert property (bvalid && bready |-> writes_open != '0);

endmodule
