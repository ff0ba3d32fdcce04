// =============================================================================
// sk_fe_desc_reader.sv : descriptor ring prefetch over AXI
// =============================================================================
module sk_fe_desc_reader #(
    parameter  int QUEUE_DEPTH = 8,
    localparam int COUNT_W     = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // ring registers
    input  logic                      enable,
    input  logic                      fatal,
    input  logic                      clear,
    input  logic [sk_pkg::ADDR_W-1:0] dring_base,
    input  logic [sk_pkg::RING_W-1:0] dring_size,
    input  logic [sk_pkg::RING_W-1:0] dring_tail,
    output logic [sk_pkg::RING_W-1:0] dring_head,

    // queue entries: pushed descriptors and jobs leaving at completion
    input logic       queue_push,
    input logic [1:0] jobs_released,

    // raw descriptor to the checker
    output logic                      raw_valid,
    input  logic                      raw_ready,
    output logic [sk_pkg::DESC_W-1:0] raw_desc,

    output logic         desc_error,
    output logic         busy,
           sk_axi_if.mgr axi
);
  import sk_pkg::*;

  localparam int DESC_BEATS = DESC_BYTES / BEAT_BYTES;
  localparam int RING_MIN = 2;

  // ---------------------------------------------------------------------------
  // Ring pointers
  // ---------------------------------------------------------------------------
  logic [ RING_W-1:0] fetch_ptr;
  logic [ RING_W-1:0] fetch_next;
  logic [ RING_W-1:0] head_next;
  logic [COUNT_W-1:0] pending;
  logic [COUNT_W-1:0] entries;
  logic               halted;
  logic               ar_fire;
  logic               r_fire;
  logic               r_done;
  logic               ar_room;
  logic               fetch_go;

  assign fetch_next = (fetch_ptr == dring_size - 1'b1) ? '0 : fetch_ptr + 1'b1;
  assign head_next = (dring_head == dring_size - 1'b1) ? '0 : dring_head + 1'b1;

  // A queue entry is taken with the read address and given back when the
  // job's completion record has its response, so at most QUEUE_DEPTH jobs are
  // held between fetch and completion.
  assign ar_room = 32'(entries) < QUEUE_DEPTH;
  assign fetch_go = enable && !fatal && !halted && !clear && 32'(dring_size) >= RING_MIN
      && (fetch_ptr != dring_tail) && ar_room;

  // ---------------------------------------------------------------------------
  // Read address
  // ---------------------------------------------------------------------------
  logic ar_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_active  <= 1'b0;
      axi.araddr <= '0;
    end else if (ar_active) begin
      if (axi.arready) begin
        ar_active <= 1'b0;
      end
    end else if (fetch_go) begin
      ar_active  <= 1'b1;
      axi.araddr <= dring_base + (ADDR_W'(fetch_ptr) << 6);
    end
  end

  assign axi.arvalid = ar_active;
  assign axi.arid    = AXI_ID_DESC;
  assign axi.arlen   = AXI_LEN_W'(DESC_BEATS - 1);
  assign ar_fire     = axi.arvalid && axi.arready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_ptr <= '0;
    end else if (clear) begin
      fetch_ptr <= '0;
    end else if (fetch_go && !ar_active) begin
      fetch_ptr <= fetch_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data assembly
  // ---------------------------------------------------------------------------
  logic                  beat_index;
  logic                  beat_error;
  logic [AXI_DATA_W-1:0] low_half;
  logic                  r_bad;

  assign axi.rready = !raw_valid || halted;
  assign r_fire     = axi.rvalid && axi.rready;
  assign r_done     = r_fire && axi.rlast;
  assign r_bad      = axi.rresp != AXI_RESP_OKAY;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index <= 1'b0;
      beat_error <= 1'b0;
      raw_valid  <= 1'b0;
      halted     <= 1'b0;
    end else begin
      if (raw_valid && raw_ready) begin
        raw_valid <= 1'b0;
      end
      if (r_fire) begin
        beat_index <= r_done ? 1'b0 : 1'b1;
        beat_error <= r_done ? 1'b0 : (beat_error || r_bad);
        if (r_done && !halted && !(beat_error || r_bad) && beat_index) begin
          raw_valid <= 1'b1;
        end
        if (r_done && (beat_error || r_bad || !beat_index)) begin
          halted <= 1'b1;
        end
      end
      if (clear) begin
        halted <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire && !beat_index) begin
      low_half <= axi.rdata;
    end
    if (r_done && beat_index && !halted) begin
      raw_desc <= {axi.rdata, low_half};
    end
  end

  assign desc_error = r_done && !halted && (beat_error || r_bad || !beat_index);

  // ---------------------------------------------------------------------------
  // Pending count, queue entries and head
  // ---------------------------------------------------------------------------
  logic               dropped;
  logic [COUNT_W-1:0] pending_kept;
  logic [COUNT_W-1:0] entries_kept;

  assign dropped = r_done && (halted || beat_error || r_bad || !beat_index);

  // The read address handshake arrives late through the arbiter, so it only
  // picks between two counts formed without it.
  assign pending_kept = pending - COUNT_W'(queue_push) - COUNT_W'(dropped);
  assign entries_kept = entries - COUNT_W'(dropped) - COUNT_W'(jobs_released);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending    <= '0;
      entries    <= '0;
      dring_head <= '0;
    end else begin
      pending <= ar_fire ? pending_kept + 1'b1 : pending_kept;
      entries <= ar_fire ? entries_kept + 1'b1 : entries_kept;
      if (clear) begin
        dring_head <= '0;
      end else if (queue_push) begin
        dring_head <= head_next;
      end
    end
  end

  // a job holds the ring from its read address to its record's response
  assign busy = entries != '0 || ar_active;

  // ---------------------------------------------------------------------------
  // Unused write channels
  // ---------------------------------------------------------------------------
  assign axi.awvalid = 1'b0;
  assign axi.awid    = AXI_ID_DESC;
  assign axi.awaddr  = '0;
  assign axi.awlen   = '0;
  assign axi.wvalid  = 1'b0;
  assign axi.wdata   = '0;
  assign axi.wstrb   = '0;
  assign axi.wlast   = 1'b0;
  assign axi.bready  = 1'b1;

endmodule
