// =============================================================================
// sk_fe_cpl_writer.sv : completion ring writer over AXI
// =============================================================================
module sk_fe_cpl_writer (
    input logic clk,
    input logic rst_n,

    input  logic                      clear,
    input  logic [sk_pkg::ADDR_W-1:0] cring_base,
    input  logic [sk_pkg::RING_W-1:0] cring_size,
    input  logic [sk_pkg::RING_W-1:0] cring_head,
    output logic [sk_pkg::RING_W-1:0] cring_tail,

    sk_job_if.dst done_in,

    output logic               record_written,
    output logic         [1:0] jobs_released,
    output logic               cpl_error,
    output logic               busy,
           sk_axi_if.mgr       axi
);
  import sk_pkg::*;

  localparam int OPEN_MAX = 4;
  localparam int OPEN_W = 3;
  localparam int RING_MIN = 2;

  // ---------------------------------------------------------------------------
  // Ring slots
  // ---------------------------------------------------------------------------
  logic [RING_W-1:0] write_ptr;
  logic [RING_W-1:0] write_next;
  logic [RING_W-1:0] tail_next;
  logic [OPEN_W-1:0] open_writes;
  logic              halted;
  logic              ring_full;
  logic              aw_pending;
  logic              w_pending;
  logic              take;
  logic              discard;
  logic              b_fire;
  logic              b_bad;

  assign write_next = (write_ptr == cring_size - 1'b1) ? '0 : write_ptr + 1'b1;
  assign tail_next = (cring_tail == cring_size - 1'b1) ? '0 : cring_tail + 1'b1;

  // Full is judged on the issue pointer, so slots with writes in flight count.
  // A ring below the minimum size counts as full.
  assign ring_full = write_next == cring_head || 32'(cring_size) < RING_MIN;

  // After a write error the pipeline still drains, and its records are dropped.
  assign take    = done_in.valid && !halted && !clear && !ring_full && !aw_pending && !w_pending
      && 32'(open_writes) < OPEN_MAX;
  assign discard = done_in.valid && halted;

  assign done_in.ready = rst_n && (take || discard);

  // ---------------------------------------------------------------------------
  // Address and data
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (take) begin
      axi.awaddr <= cring_base + (ADDR_W'(write_ptr) << 5);
      axi.wdata  <= AXI_DATA_W'(cpl_pack(done_in.job));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending <= 1'b0;
      w_pending  <= 1'b0;
    end else begin
      if (take) begin
        aw_pending <= 1'b1;
        w_pending  <= 1'b1;
      end else begin
        if (axi.awready) begin
          aw_pending <= 1'b0;
        end
        if (axi.wready) begin
          w_pending <= 1'b0;
        end
      end
    end
  end

  assign axi.awvalid = aw_pending;
  assign axi.awid    = AXI_ID_CPL;
  assign axi.awlen   = '0;
  assign axi.wvalid  = w_pending;
  assign axi.wstrb   = '1;
  assign axi.wlast   = 1'b1;
  assign axi.bready  = 1'b1;

  // ---------------------------------------------------------------------------
  // Responses, tail and errors
  // ---------------------------------------------------------------------------
  assign b_fire = axi.bvalid && axi.bready;
  assign b_bad  = axi.bresp != AXI_RESP_OKAY;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr   <= '0;
      cring_tail  <= '0;
      open_writes <= '0;
      halted      <= 1'b0;
    end else begin
      open_writes <= open_writes + OPEN_W'(take) - OPEN_W'(b_fire);
      if (clear) begin
        write_ptr  <= '0;
        cring_tail <= '0;
        halted     <= 1'b0;
      end else begin
        if (take) begin
          write_ptr <= write_next;
        end
        if (b_fire && !halted) begin
          if (b_bad) begin
            halted <= 1'b1;
          end else begin
            cring_tail <= tail_next;
          end
        end
      end
    end
  end

  assign record_written = b_fire && !halted && !b_bad;
  assign cpl_error      = b_fire && !halted && b_bad;
  assign jobs_released  = 2'(b_fire) + 2'(discard && done_in.ready);
  assign busy           = open_writes != '0 || aw_pending || w_pending || done_in.valid;

  // ---------------------------------------------------------------------------
  // Unused read channels
  // ---------------------------------------------------------------------------
  assign axi.arvalid    = 1'b0;
  assign axi.arid       = AXI_ID_CPL;
  assign axi.araddr     = '0;
  assign axi.arlen      = '0;
  assign axi.rready     = 1'b1;

endmodule
