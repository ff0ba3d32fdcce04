// =============================================================================
// sk_axi_arbiter_chk.sv : AXI handshake and W order assertions
// =============================================================================
module sk_axi_arbiter_chk
  import sk_pkg::*;
(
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
    input logic                  rlast,
    input logic                  bvalid,
    input logic                  bready,

    // requester side
    input logic [3:0] req_arvalid,
    input logic [3:0] req_arready,
    input logic [3:0] req_awvalid,
    input logic [3:0] req_awready,
    input logic [3:0] req_wvalid,
    input logic [3:0] req_wready,
    input logic [1:0] w_owner,
    input logic [7:0] reads_open,
    input logic [7:0] writes_open
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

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
  // W data in address order
  // ---------------------------------------------------------------------------
  // Model queue of presented write addresses with their lengths.
  logic [1:0] order_id [$];
  int         order_len[$];
  int         w_beats;
  logic       aw_new;

  assign aw_new = awvalid && !($past(awvalid) && !$past(awready));

  always @(posedge clk) begin
    if (!rst_n) begin
      order_id.delete();
      order_len.delete();
      w_beats = 0;
    end else begin
      if (aw_new) begin
        order_id.push_back(awid[1:0]);
        order_len.push_back(int'(awlen) + 1);
      end
      if (wvalid && wready) begin
        a_w_after_aw :
        assert (order_id.size() != 0)
        else $error("W beat without a presented write address");
        if (order_id.size() != 0) begin
          a_w_owner :
          assert (w_owner == order_id[0])
          else $error("W beat of requester %0d, expected %0d", w_owner, order_id[0]);
          w_beats++;
          a_w_last :
          assert (wlast == (w_beats == order_len[0]))
          else $error("WLAST at beat %0d of %0d", w_beats, order_len[0]);
          if (wlast) begin
            void'(order_id.pop_front());
            void'(order_len.pop_front());
            w_beats = 0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outstanding counts
  // ---------------------------------------------------------------------------
  a_read_response_expected :
  assert property (rvalid && rready && rlast |-> reads_open != '0);

  a_write_response_expected :
  assert property (bvalid && bready |-> writes_open != '0);

endmodule
