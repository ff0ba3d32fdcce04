// =============================================================================
// sk_rr_gather.sv : circular-buffer beat sums from the stores
// =============================================================================
module sk_rr_gather
  import sk_pkg::*;
  import sk_input_pkg::*;
#(
    parameter  int STORE_DEPTH  = E_MAX / LLR_PER_BEAT,
    parameter  int RSP_DEPTH    = 8,
    localparam int STORE_ADDR_W = $clog2(STORE_DEPTH),
    localparam int LANE_N       = LLR_PER_BEAT,
    localparam int BEAT_W       = POS_W - 5
) (
    input logic clk,
    input logic rst_n,

    // position map of each store
    input logic [  E_W-1:0] map_e      [2],
    input logic [POS_W-1:0] map_ncb    [2],
    input logic [POS_W-1:0] map_filler [2],
    input logic [POS_W-1:0] map_fill_lo[2],
    input logic [POS_W-1:0] map_fill_hi[2],
    input logic [POS_W-1:0] map_first  [2],
    input logic [POS_W-1:0] map_c0     [2],
    input logic [POS_W-1:0] map_length [2],

    // beat requests and responses
    input  logic              req_valid,
    output logic              req_ready,
    input  logic              req_store,
    input  logic              req_zero,
    input  logic [BEAT_W-1:0] req_beat,
    output logic              rsp_valid,
    input  logic              rsp_ready,
    output sum_t [LANE_N-1:0] rsp_sum,
    output logic [LANE_N-1:0] rsp_hit,

    // store read port
    output logic                                rd_valid,
    output logic                                rd_store,
    output logic [LANE_N-1:0][STORE_ADDR_W-1:0] rd_addr,
    input  ch_t  [LANE_N-1:0]                   rd_data [2]
);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  localparam int K_W = POS_W + 3;
  localparam int CLASSES = 4;
  localparam int CNT_W = $clog2(RSP_DEPTH + 1);

  typedef logic signed [K_W-1:0] kidx_t;

  // lanes below a signed count
  function automatic lanes_t first_lanes(input kidx_t count);
    lanes_t mask;
    if (count >= kidx_t'(LANE_N)) begin
      mask = '1;
    end else if (count <= 0) begin
      mask = '0;
    end else begin
      mask = (lanes_t'(1) << count[4:0]) - lanes_t'(1);
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Credits: every accepted request owns a response slot
  // ---------------------------------------------------------------------------
  logic [CNT_W-1:0] in_flight;
  logic             req_fire;
  logic             rsp_fire;
  logic             d1_ready;

  assign req_ready = rst_n && d1_ready && (in_flight < CNT_W'(RSP_DEPTH));
  assign req_fire  = req_valid && req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else if (req_fire && !rsp_fire) begin
      in_flight <= in_flight + CNT_W'(1);
    end else if (rsp_fire && !req_fire) begin
      in_flight <= in_flight - CNT_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Decode 1: lane classes and their offsets
  // ---------------------------------------------------------------------------
  logic             d1_valid;
  logic             d1_store;
  logic             d1_zero;
  lanes_t           d1_mask   [CLASSES];
  kidx_t            d1_offset [CLASSES];
  logic   [E_W-1:0] d1_e;
  kidx_t            d1_length;
  logic             d2_ready;

  assign d1_ready = !d1_valid || d2_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d1_valid <= 1'b0;
    end else if (d1_ready) begin
      d1_valid <= req_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (req_fire) begin
      lanes_t in_range;
      lanes_t region_a;
      lanes_t region_b;
      lanes_t low;
      kidx_t  base;
      in_range = below(req_beat, map_ncb[req_store]);
      region_a = below(req_beat, map_fill_lo[req_store]);
      region_b = ~below(req_beat, map_fill_hi[req_store]);
      low      = below(req_beat, map_first[req_store]);
      base     = kidx_t'({req_beat, 5'd0}) - kidx_t'(map_c0[req_store]);

      // a stored job's request gathers no lane
      if (req_zero) begin
        in_range = '0;
      end

      d1_mask[0]   <= in_range & region_a & ~low;
      d1_mask[1]   <= in_range & region_a & low;
      d1_mask[2]   <= in_range & region_b & ~low;
      d1_mask[3]   <= in_range & region_b & low;
      d1_offset[0] <= base;
      d1_offset[1] <= base + kidx_t'(map_length[req_store]);
      d1_offset[2] <= base - kidx_t'(map_filler[req_store]);
      d1_offset[3] <= base - kidx_t'(map_filler[req_store]) + kidx_t'(map_length[req_store]);
      d1_store     <= req_store;
      d1_zero      <= req_zero;
      d1_e         <= map_e[req_store];
      d1_length    <= kidx_t'(map_length[req_store]);
    end
  end

  // ---------------------------------------------------------------------------
  // Decode 2: pass limits and active classes
  // ---------------------------------------------------------------------------
  logic                 d2_valid;
  logic                 d2_store;
  logic                 d2_zero;
  lanes_t               d2_mask   [CLASSES];
  kidx_t                d2_offset [CLASSES];
  kidx_t                d2_limit  [CLASSES];
  logic   [CLASSES-1:0] d2_active;
  logic   [        1:0] d2_first;
  logic   [    E_W-1:0] d2_e;
  kidx_t                d2_length;
  logic                 seq_load;

  assign d2_ready = !d2_valid || seq_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d2_valid <= 1'b0;
    end else if (d2_ready) begin
      d2_valid <= d1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (d2_ready && d1_valid) begin
      logic [CLASSES-1:0] active;
      logic [        1:0] first;
      active = '0;
      first  = '0;
      for (int cls = CLASSES - 1; cls >= 0; cls--) begin
        kidx_t lowest;
        kidx_t limit;
        lowest = '0;
        for (int lane = LANE_N - 1; lane >= 0; lane--) begin
          if (d1_mask[cls][lane]) begin
            lowest = kidx_t'(lane);
          end
        end
        limit = kidx_t'(d1_e) - lowest;
        d2_limit[cls] <= limit;
        active[cls] = (d1_mask[cls] != '0) && (d1_offset[cls] < limit);
        if (active[cls]) begin
          first = 2'(cls);
        end
      end
      d2_active <= active;
      d2_first  <= first;
      d2_mask   <= d1_mask;
      d2_offset <= d1_offset;
      d2_store  <= d1_store;
      d2_zero   <= d1_zero;
      d2_e      <= d1_e;
      d2_length <= d1_length;
    end
  end

  // ---------------------------------------------------------------------------
  // Pass sequencer: one gather a cycle
  // ---------------------------------------------------------------------------
  logic                 seq_valid;
  logic                 seq_store;
  logic                 seq_zero;
  lanes_t               seq_mask   [CLASSES];
  kidx_t                seq_offset [CLASSES];
  kidx_t                seq_limit  [CLASSES];
  logic   [CLASSES-1:0] seq_rem;
  logic   [        1:0] seq_class;
  kidx_t                seq_kbase;
  logic                 seq_first;
  logic   [    E_W-1:0] seq_e;
  kidx_t                seq_length;

  kidx_t                next_kbase;
  logic                 class_done;
  logic   [CLASSES-1:0] rem_after;
  logic                 seq_last;
  logic   [        1:0] next_class;

  assign next_kbase = seq_kbase + seq_length;
  assign class_done = (seq_rem == '0) || (next_kbase >= seq_limit[seq_class]);
  assign rem_after  = class_done ? (seq_rem & ~(CLASSES'(1) << seq_class)) : seq_rem;
  assign seq_last   = (rem_after == '0);
  assign seq_load   = d2_valid && (!seq_valid || seq_last);

  always_comb begin
    next_class = seq_class;
    for (int cls = CLASSES - 1; cls >= 0; cls--) begin
      if (rem_after[cls]) begin
        next_class = 2'(cls);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_valid <= 1'b0;
      seq_first <= 1'b0;
      seq_rem   <= '0;
      seq_class <= '0;
    end else if (seq_load) begin
      seq_valid <= 1'b1;
      seq_first <= 1'b1;
      seq_rem   <= d2_active;
      seq_class <= d2_first;
    end else if (seq_valid) begin
      seq_valid <= !seq_last;
      seq_first <= 1'b0;
      seq_rem   <= rem_after;
      seq_class <= next_class;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_load) begin
      seq_store  <= d2_store;
      seq_zero   <= d2_zero;
      seq_mask   <= d2_mask;
      seq_offset <= d2_offset;
      seq_limit  <= d2_limit;
      seq_kbase  <= d2_offset[d2_first];
      seq_e      <= d2_e;
      seq_length <= d2_length;
    end else if (seq_valid) begin
      seq_kbase <= class_done ? seq_offset[next_class] : next_kbase;
    end
  end

  // ---------------------------------------------------------------------------
  // Gather 1: bank addresses
  // ---------------------------------------------------------------------------
  logic op_valid;
  logic op_store;
  logic op_zero;
  kidx_t op_kbase;
  lanes_t op_mask;
  logic op_first;
  logic op_last;
  logic [E_W-1:0] op_e;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
    end else begin
      op_valid <= seq_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_valid) begin
      op_store <= seq_store;
      op_zero  <= seq_zero;
      op_kbase <= seq_kbase;
      op_mask  <= (seq_rem == '0) ? '0 : seq_mask[seq_class];
      op_first <= seq_first;
      op_last  <= seq_last;
      op_e     <= seq_e;
    end
  end

  assign rd_valid = op_valid && !op_zero;
  assign rd_store = op_store;

  always_comb begin
    for (int bank = 0; bank < LANE_N; bank++) begin
      rd_addr[bank] = STORE_ADDR_W'(op_kbase >>> 5) + STORE_ADDR_W'(5'(bank) < op_kbase[4:0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Gather 2: rotate banks to lanes
  // ---------------------------------------------------------------------------
  logic         g2_valid;
  logic         g2_store;
  logic   [4:0] g2_rotate;
  lanes_t       g2_mask;
  logic         g2_first;
  logic         g2_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      g2_valid <= 1'b0;
    end else begin
      g2_valid <= op_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid) begin
      g2_store  <= op_store;
      g2_rotate <= op_kbase[4:0];
      g2_mask   <= op_mask & first_lanes(kidx_t'(op_e) - op_kbase);
      g2_first  <= op_first;
      g2_last   <= op_last;
    end
  end

  logic   g3_valid;
  ch_t    g3_value [LANE_N];
  lanes_t g3_mask;
  logic   g3_first;
  logic   g3_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      g3_valid <= 1'b0;
    end else begin
      g3_valid <= g2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (g2_valid) begin
      for (int lane = 0; lane < LANE_N; lane++) begin
        g3_value[lane] <= g2_mask[lane] ? rd_data[g2_store][5'(lane)+g2_rotate] : '0;
      end
      g3_mask  <= g2_mask;
      g3_first <= g2_first;
      g3_last  <= g2_last;
    end
  end

  // ---------------------------------------------------------------------------
  // Gather 3: accumulate passes
  // ---------------------------------------------------------------------------
  sum_t                acc_sum  [LANE_N];
  lanes_t              acc_hit;
  sum_t   [LANE_N-1:0] next_sum;
  lanes_t              next_hit;

  always_comb begin
    for (int lane = 0; lane < LANE_N; lane++) begin
      next_sum[lane] = (g3_first ? sum_t'(0) : acc_sum[lane]) + sum_t'(g3_value[lane]);
    end
    next_hit = (g3_first ? '0 : acc_hit) | g3_mask;
  end

  always_ff @(posedge clk) begin
    if (g3_valid) begin
      for (int lane = 0; lane < LANE_N; lane++) begin
        acc_sum[lane] <= next_sum[lane];
      end
      acc_hit <= next_hit;
    end
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  localparam int RSP_W = LANE_N * SUM_W + LANE_N;
  localparam int HALF_W = RSP_W / 2;

  // The response queue is split in two halves of equal width, each at most
  // 4,096 bits, so neither becomes a memory macro and the head stays a flop read.
  logic [RSP_W-1:0] rsp_push_data;
  logic [RSP_W-1:0] rsp_head;
  logic             rsp_empty;
  // full and count feed the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      1:0] rsp_empty_half;
  logic [      1:0] rsp_full;
  logic [CNT_W-1:0] rsp_count      [2];
  /* verilator lint_on UNUSEDSIGNAL */

  assign rsp_push_data = {next_sum, next_hit};

  for (genvar half = 0; half < 2; half++) begin : g_rsp_fifo
    sk_input_fifo #(
        .WIDTH(HALF_W),
        .DEPTH(RSP_DEPTH)
    ) u_rsp_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (1'b0),
        .push     (g3_valid && g3_last),
        .push_data(rsp_push_data[half*HALF_W+:HALF_W]),
        .pop      (rsp_fire),
        .head     (rsp_head[half*HALF_W+:HALF_W]),
        .empty    (rsp_empty_half[half]),
        .full     (rsp_full[half]),
        .count    (rsp_count[half])
    );
  end

  assign rsp_empty = rsp_empty_half[0];

  assign rsp_valid = !rsp_empty;
  assign rsp_fire = rsp_valid && rsp_ready;
  assign {rsp_sum, rsp_hit} = rsp_head;

endmodule
