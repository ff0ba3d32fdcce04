// =============================================================================
// sk_cnu_array.sv : check-node lanes, V2C store and row flags
// =============================================================================
module sk_cnu_array
  import sk_pkg::*;
#(
    localparam int V2C_SLOTS  = 64,
    localparam int V2C_SLOT_W = $clog2(V2C_SLOTS),
    localparam int COUNT_W    = $clog2(HALF_LANES + 1)
) (
    input logic clk,
    input logic rst_n,

    // old C2V rebuild (cycle r - 1)
    input logic                  pre_valid,
    input logic      [IDX_W-1:0] pre_pos,
    input c2v_word_t [LANES-1:0] pre_c2v_word,
    input coef_t                 pre_coef_old,
    input logic                  pre_first_iter,

    // read stream (cycle r)
    input logic                  rd_valid,
    input logic                  rd_first,
    input logic                  rd_last,
    input logic [     IDX_W-1:0] rd_pos,
    input logic [V2C_SLOT_W-1:0] rd_seq,
    input app_t [     LANES-1:0] rd_app,

    // write stream (cycle w - 3)
    input logic                   wr_valid,
    input logic                   wr_first,
    input logic                   wr_last,
    input logic  [     IDX_W-1:0] wr_pos,
    input logic  [V2C_SLOT_W-1:0] wr_seq,
    input coef_t                  wr_coef,

    // own lanes of the decode
    input logic [LANES-1:0] lane_mask,

    // APP write (cycle w)
    output logic               app_valid,
    output app_t   [LANES-1:0] app_new,
    output logic               app_sign_flip_any,
    output logic               row_done,
    output sides_t             row_parity_ok,
    output sides_t             row_no_flip,

    // own-lane counts of the APP write in cycle w (cycle w + 2)
    output logic [SIDES-1:0][COUNT_W-1:0] flip_count,
    output logic [SIDES-1:0][COUNT_W-1:0] parity_count,

    // compressed C2V of a finished row (cycle r_last + 2)
    output logic                  c2v_wr_valid,
    output c2v_word_t [LANES-1:0] c2v_wr_word
);

  localparam int SLOT_W = V2C_W + 1;

  // ---------------------------------------------------------------------------
  // Position decode
  // ---------------------------------------------------------------------------
  logic [DEG_MAX-1:0] pre_sel;
  logic [DEG_MAX-1:0] rd_sel;
  logic [DEG_MAX-1:0] wr_sel;

  always_comb begin
    for (int pos = 0; pos < DEG_MAX; pos++) begin
      pre_sel[pos] = pre_pos == IDX_W'(pos);
      rd_sel[pos]  = rd_pos == IDX_W'(pos);
      wr_sel[pos]  = wr_pos == IDX_W'(pos);
    end
  end

  // ---------------------------------------------------------------------------
  // Update stage control (cycle r + 1)
  // ---------------------------------------------------------------------------
  logic                  upd_valid;
  logic                  upd_first;
  logic                  upd_last;
  logic [     IDX_W-1:0] upd_pos;
  logic [   DEG_MAX-1:0] upd_sel;
  logic [V2C_SLOT_W-1:0] upd_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upd_valid <= 1'b0;
    end else begin
      upd_valid <= rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    upd_first <= rd_first;
    upd_last  <= rd_last;
    upd_pos   <= rd_pos;
    upd_sel   <= rd_sel;
    upd_seq   <= rd_seq;
  end

  // ---------------------------------------------------------------------------
  // Write side control (cycles w - 2 and w - 1)
  // ---------------------------------------------------------------------------
  logic sum_valid;
  logic sum_first;
  logic sum_last;
  logic out_valid;
  logic out_first;
  logic out_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      sum_valid <= wr_valid;
      out_valid <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    sum_first <= wr_first;
    sum_last  <= wr_last;
    out_first <= sum_first;
    out_last  <= sum_last;
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  v2c_t [LANES-1:0]             lane_v2c;
  logic [LANES-1:0]             lane_app_sign;
  logic [LANES-1:0][SLOT_W-1:0] store_wdata;
  logic [LANES-1:0][SLOT_W-1:0] store_rdata;
  logic [LANES-1:0]             lane_flip;
  logic [LANES-1:0]             lane_parity;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign store_wdata[lane] = {lane_app_sign[lane], lane_v2c[lane]};

    sk_cnu_lane u_lane (
        .clk           (clk),
        .pre_c2v_word  (pre_c2v_word[lane]),
        .pre_pos       (pre_pos),
        .pre_sel       (pre_sel),
        .pre_coef_old  (pre_coef_old),
        .pre_first_iter(pre_first_iter),
        .rd_app        (rd_app[lane]),
        .v2c           (lane_v2c[lane]),
        .app_sign      (lane_app_sign[lane]),
        .upd_valid     (upd_valid),
        .upd_first     (upd_first),
        .upd_last      (upd_last),
        .upd_pos       (upd_pos),
        .upd_sel       (upd_sel),
        .row_word      (c2v_wr_word[lane]),
        .wr_pos        (wr_pos),
        .wr_sel        (wr_sel),
        .wr_coef       (wr_coef),
        .sum_v2c       (store_rdata[lane][V2C_W-1:0]),
        .sum_app_sign  (store_rdata[lane][V2C_W]),
        .out_valid     (out_valid),
        .out_first     (out_first),
        .flip          (lane_flip[lane]),
        .parity_next   (lane_parity[lane]),
        .app_new       (app_new[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // V2C store
  // ---------------------------------------------------------------------------
  // Written one cycle after the read and read at the write side's first stage,
  // so a slot is read no earlier than one cycle after it was written.
  sk_ram_1r1w #(
      .DEPTH(V2C_SLOTS),
      .WIDTH(LANES * SLOT_W)
  ) u_v2c_store (
      .clk  (clk),
      .re   (wr_valid),
      .raddr(wr_seq),
      .rdata(store_rdata),
      .we   (upd_valid),
      .waddr(upd_seq),
      .wdata(store_wdata)
  );

  // ---------------------------------------------------------------------------
  // Compressed C2V output
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c2v_wr_valid <= 1'b0;
    end else begin
      c2v_wr_valid <= upd_valid && upd_last;
    end
  end

  // ---------------------------------------------------------------------------
  // Row flags
  // ---------------------------------------------------------------------------
  // Each side reduces over its own lanes, so the two jobs of a pair terminate
  // on their own. A full job takes both sides.
  logic   flip_any;
  sides_t side_flip;
  sides_t side_parity_odd;
  sides_t row_flip;
  sides_t row_flip_next;

  assign flip_any = |lane_flip;

  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      side_flip[side]       = |lane_flip[side*HALF_LANES+:HALF_LANES];
      side_parity_odd[side] = |lane_parity[side*HALF_LANES+:HALF_LANES];
      row_flip_next[side]   = (out_first ? 1'b0 : row_flip[side]) | side_flip[side];
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid) begin
      row_flip <= row_flip_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      app_valid <= 1'b0;
      row_done  <= 1'b0;
    end else begin
      app_valid <= out_valid;
      row_done  <= out_valid && out_last;
    end
  end

  always_ff @(posedge clk) begin
    app_sign_flip_any <= flip_any;
    row_parity_ok     <= ~side_parity_odd;
    row_no_flip       <= ~row_flip_next;
  end

  // ---------------------------------------------------------------------------
  // Own-lane counts
  // ---------------------------------------------------------------------------
  // A flip tree and a parity tree per side, beside the decode loop: popcounts
  // of 16 lanes in cycle w - 1, sums of four popcounts in cycle w and the side
  // totals in cycle w + 1. A lane's parity is its row's only on the row's last
  // write, so the parity trees count that write alone.
  localparam int GROUP = 16;
  localparam int GROUPS = (HALF_LANES + GROUP - 1) / GROUP;
  localparam int GROUP_W = $clog2(GROUP + 1);
  localparam int FAN = 4;
  localparam int PARTS = (GROUPS + FAN - 1) / FAN;
  localparam int PART_W = $clog2(FAN * GROUP + 1);
  localparam int PAD_W = GROUPS * GROUP;

  function automatic logic [GROUP_W-1:0] popcount(input logic [GROUP-1:0] bits);
    logic [GROUP_W-1:0] total;
    total = '0;
    for (int index = 0; index < GROUP; index++) begin
      total = total + GROUP_W'(bits[index]);
    end
    return total;
  endfunction

  logic [SIDES-1:0][  PAD_W-1:0]              flip_bits;
  logic [SIDES-1:0][  PAD_W-1:0]              parity_bits;
  logic [SIDES-1:0][ GROUPS-1:0][GROUP_W-1:0] flip_group_next;
  logic [SIDES-1:0][ GROUPS-1:0][GROUP_W-1:0] parity_group_next;
  logic [SIDES-1:0][ GROUPS-1:0][GROUP_W-1:0] flip_group;
  logic [SIDES-1:0][ GROUPS-1:0][GROUP_W-1:0] parity_group;
  logic [SIDES-1:0][  PARTS-1:0][ PART_W-1:0] flip_part_next;
  logic [SIDES-1:0][  PARTS-1:0][ PART_W-1:0] parity_part_next;
  logic [SIDES-1:0][  PARTS-1:0][ PART_W-1:0] flip_part;
  logic [SIDES-1:0][  PARTS-1:0][ PART_W-1:0] parity_part;
  logic [SIDES-1:0][COUNT_W-1:0]              flip_count_next;
  logic [SIDES-1:0][COUNT_W-1:0]              parity_count_next;

  // group popcounts (cycle w - 1)
  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      flip_bits[side]   = PAD_W'(lane_flip[side*HALF_LANES+:HALF_LANES]
                                 & lane_mask[side*HALF_LANES+:HALF_LANES]);
      parity_bits[side] = PAD_W'(lane_parity[side*HALF_LANES+:HALF_LANES]
                                 & lane_mask[side*HALF_LANES+:HALF_LANES]);
      for (int group = 0; group < GROUPS; group++) begin
        flip_group_next[side][group]   = '0;
        parity_group_next[side][group] = '0;
        if (out_valid) begin
          flip_group_next[side][group] = popcount(flip_bits[side][group*GROUP+:GROUP]);
        end
        if (out_valid && out_last) begin
          parity_group_next[side][group] = popcount(parity_bits[side][group*GROUP+:GROUP]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    flip_group   <= flip_group_next;
    parity_group <= parity_group_next;
  end

  // partial sums (cycle w)
  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      for (int part = 0; part < PARTS; part++) begin
        flip_part_next[side][part]   = '0;
        parity_part_next[side][part] = '0;
        for (int group = part * FAN; group < (part + 1) * FAN && group < GROUPS; group++) begin
          flip_part_next[side][part] = flip_part_next[side][part]
                                       + PART_W'(flip_group[side][group]);
          parity_part_next[side][part] = parity_part_next[side][part]
                                         + PART_W'(parity_group[side][group]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    flip_part   <= flip_part_next;
    parity_part <= parity_part_next;
  end

  // side totals (cycle w + 1)
  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      flip_count_next[side]   = '0;
      parity_count_next[side] = '0;
      for (int part = 0; part < PARTS; part++) begin
        flip_count_next[side]   = flip_count_next[side] + COUNT_W'(flip_part[side][part]);
        parity_count_next[side] = parity_count_next[side] + COUNT_W'(parity_part[side][part]);
      end
    end
  end

  always_ff @(posedge clk) begin
    flip_count   <= flip_count_next;
    parity_count <= parity_count_next;
  end

endmodule
