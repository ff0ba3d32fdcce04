// =============================================================================
// sk_app_banks.sv : APP half banks with claims, loads and decode ports
// =============================================================================
module sk_app_banks
  import sk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // loader
    sk_app_load_if.banks load,

    // decoder ownership
    input logic        dec_acquire,
    input sides_t      dec_sides,
    input bank_index_t dec_index,
    input logic        dec_release,

    // decoder reads, from the cycle after acquire
    input  logic             dec_rd_en,
    input  logic [COL_W-1:0] dec_rd_col,
    output app_t [LANES-1:0] dec_rd_data,

    // decoder writes per side, requested one cycle ahead of their data
    input sides_t             dec_wr_next_en,
    input logic   [COL_W-1:0] dec_wr_next_col,
    input app_t   [LANES-1:0] dec_wr_data
);

  localparam int SLICE_LANES_MAX = 32;
  localparam int SLICE_LANES = (HALF_LANES < SLICE_LANES_MAX) ? HALF_LANES : SLICE_LANES_MAX;
  localparam int SLICES = HALF_LANES / SLICE_LANES;
  localparam int SLICE_W = SLICE_LANES * APP_W;
  localparam int JOBS_WAITING_MAX = 2;
  localparam int JOB_COUNT_W = 3;

  typedef enum logic [1:0] {
    HALF_FREE,
    HALF_LOADING,
    HALF_LOADED,
    HALF_DECODING
  } half_state_e;

  // ---------------------------------------------------------------------------
  // Half bank flags
  // ---------------------------------------------------------------------------
  half_state_e state       [SIDES][BANKS_PER_SIDE];
  half_state_e state_next  [SIDES][BANKS_PER_SIDE];
  logic        half_free   [SIDES][BANKS_PER_SIDE];
  logic        half_held   [SIDES][BANKS_PER_SIDE];
  logic        half_full   [SIDES][BANKS_PER_SIDE];
  logic        half_waiting[SIDES][BANKS_PER_SIDE];
  logic        grant       [SIDES][BANKS_PER_SIDE];
  logic        acquire_hit [SIDES][BANKS_PER_SIDE];

  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      for (int index = 0; index < BANKS_PER_SIDE; index++) begin
        half_free[side][index] = state[side][index] == HALF_FREE;
        half_held[side][index] = (state[side][index] == HALF_LOADING)
            || (state[side][index] == HALF_LOADED);
        acquire_hit[side][index] = dec_acquire && dec_sides[side] && (dec_index[side] == 1'(index));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Claim rule
  // ---------------------------------------------------------------------------
  logic                          prev_half_valid;
  logic                          prev_side;
  logic                          prev_index;
  logic                          prev_held;
  logic        [JOB_COUNT_W-1:0] jobs_waiting;
  logic                          job_room;
  logic        [      SIDES-1:0] side_free;
  bank_index_t                   side_pick;
  logic                          claim_fits;
  sides_t                        claim_sides;
  logic                          claim_take;
  logic                          loading_busy;

  // A full job holds one half on each side, so its upper half is not counted.
  always_comb begin
    jobs_waiting = '0;
    loading_busy = 1'b0;
    for (int index = 0; index < BANKS_PER_SIDE; index++) begin
      jobs_waiting += JOB_COUNT_W'(half_held[SIDE_LOWER][index]);
      jobs_waiting += JOB_COUNT_W'(half_held[SIDE_UPPER][index] && !half_full[SIDE_UPPER][index]);
      for (int side = 0; side < SIDES; side++) begin
        loading_busy |= (state[side][index] == HALF_LOADING) && !half_waiting[side][index];
      end
    end
  end

  assign job_room = jobs_waiting < JOB_COUNT_W'(JOBS_WAITING_MAX);

  // lowest free index of each side
  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      side_free[side] = half_free[side][0] || half_free[side][1];
      side_pick[side] = !half_free[side][0];
    end
  end

  assign prev_held = prev_half_valid && half_held[prev_side][prev_index];

  always_comb begin
    claim_sides = SIDES_NONE;
    claim_fits  = 1'b1;
    case (load.claim_need)
      NEED_FULL: begin
        claim_sides = SIDES_FULL;
        claim_fits  = job_room && side_free[SIDE_LOWER] && side_free[SIDE_UPPER];
      end
      NEED_HALF: begin
        if (prev_held) begin
          claim_sides = prev_side ? SIDES_LOWER : SIDES_UPPER;
          claim_fits  = job_room && side_free[!prev_side];
        end else if (side_free[SIDE_LOWER]) begin
          claim_sides = SIDES_LOWER;
          claim_fits  = job_room;
        end else begin
          claim_sides = SIDES_UPPER;
          claim_fits  = job_room && side_free[SIDE_UPPER];
        end
      end
      default: begin
        claim_sides = SIDES_NONE;
        claim_fits  = 1'b1;
      end
    endcase
  end

  assign load.claim_ready = rst_n && load.claim_valid && claim_fits;
  assign load.claim_sides = claim_sides;
  assign load.claim_index = side_pick & claim_sides;
  assign claim_take       = load.claim_valid && load.claim_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_half_valid <= 1'b0;
      prev_side       <= 1'b0;
      prev_index      <= 1'b0;
    end else if (claim_take) begin
      prev_half_valid <= load.claim_need == NEED_HALF;
      prev_side       <= claim_sides[SIDE_UPPER];
      prev_index      <= side_pick[claim_sides[SIDE_UPPER]];
    end
  end

  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      for (int index = 0; index < BANKS_PER_SIDE; index++) begin
        grant[side][index] = claim_take && claim_sides[side] && (side_pick[side] == 1'(index));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Half bank states
  // ---------------------------------------------------------------------------
  // The second job to load waits behind the first one's done, and takes the
  // loader columns from the cycle after it.
  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      for (int index = 0; index < BANKS_PER_SIDE; index++) begin
        state_next[side][index] = state[side][index];
        case (state[side][index])
          HALF_FREE: begin
            if (grant[side][index]) begin
              state_next[side][index] = HALF_LOADING;
            end
          end
          HALF_LOADING: begin
            if (load.done && !half_waiting[side][index]) begin
              state_next[side][index] = HALF_LOADED;
            end
          end
          HALF_LOADED: begin
            if (acquire_hit[side][index]) begin
              state_next[side][index] = HALF_DECODING;
            end
          end
          HALF_DECODING: begin
            if (dec_release) begin
              state_next[side][index] = HALF_FREE;
            end
          end
          default: begin
            state_next[side][index] = HALF_FREE;
          end
        endcase
      end
    end
  end

  // half flags
  logic full_next   [SIDES][BANKS_PER_SIDE];
  logic waiting_next[SIDES][BANKS_PER_SIDE];

  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      for (int index = 0; index < BANKS_PER_SIDE; index++) begin
        full_next[side][index]    = half_full[side][index];
        waiting_next[side][index] = half_waiting[side][index] && !load.done;
        if (half_free[side][index] && grant[side][index]) begin
          full_next[side][index]    = load.claim_need == NEED_FULL;
          waiting_next[side][index] = loading_busy && !load.done;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) begin
      for (int index = 0; index < BANKS_PER_SIDE; index++) begin
        if (!rst_n) begin
          state[side][index]        <= HALF_FREE;
          half_full[side][index]    <= 1'b0;
          half_waiting[side][index] <= 1'b0;
        end else begin
          state[side][index]        <= state_next[side][index];
          half_full[side][index]    <= full_next[side][index];
          half_waiting[side][index] <= waiting_next[side][index];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write port registers
  // ---------------------------------------------------------------------------
  // The tiles' write pins are the widest nets of the design, so each slice
  // takes its port select, enables, column and data select from registers of
  // its own, and no decision of the current cycle reaches them. The decoder
  // therefore does not access its halves in the acquire cycle, and requests a
  // write one cycle ahead of its data. A loader column in the grant cycle of
  // its job is not taken. The copies are equal and marked kept, because
  // synthesis would otherwise join them into one register that drives every
  // tile again.
  (* keep *)logic [SIDES-1:0][BANKS_PER_SIDE-1:0][SLICES-1:0]            slice_owned;
  (* keep *)logic [SIDES-1:0][BANKS_PER_SIDE-1:0][SLICES-1:0]            slice_dec_we;
  (* keep *)logic [SIDES-1:0][BANKS_PER_SIDE-1:0][SLICES-1:0][COL_W-1:0] slice_dec_col;
  (* keep *)logic [SIDES-1:0][BANKS_PER_SIDE-1:0][SLICES-1:0]            slice_load_take;
  (* keep *)logic [SIDES-1:0][BANKS_PER_SIDE-1:0][SLICES-1:0]            slice_load_upper;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slice_owned      <= '0;
      slice_dec_we     <= '0;
      slice_load_take  <= '0;
      slice_load_upper <= '0;
    end else begin
      for (int side = 0; side < SIDES; side++) begin
        for (int index = 0; index < BANKS_PER_SIDE; index++) begin
          for (int slice = 0; slice < SLICES; slice++) begin
            slice_owned[side][index][slice] <= state_next[side][index] == HALF_DECODING;
            slice_dec_we[side][index][slice] <= dec_wr_next_en[side];
            slice_load_take[side][index][slice] <= (state_next[side][index] == HALF_LOADING)
                && !waiting_next[side][index];
            slice_load_upper[side][index][slice] <= (side == SIDE_UPPER) && full_next[side][index];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) begin
      for (int index = 0; index < BANKS_PER_SIDE; index++) begin
        for (int slice = 0; slice < SLICES; slice++) begin
          slice_dec_col[side][index][slice] <= dec_wr_next_col;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Half banks
  // ---------------------------------------------------------------------------
  logic [SIDES-1:0][BANKS_PER_SIDE-1:0][SLICES-1:0]              ram_re;
  logic [SIDES-1:0][BANKS_PER_SIDE-1:0][SLICES-1:0]              ram_we;
  logic [SIDES-1:0][BANKS_PER_SIDE-1:0][SLICES-1:0][  COL_W-1:0] ram_waddr;
  logic [SIDES-1:0][BANKS_PER_SIDE-1:0][SLICES-1:0][SLICE_W-1:0] ram_wdata;
  logic [SIDES-1:0][BANKS_PER_SIDE-1:0][SLICES-1:0][SLICE_W-1:0] ram_rdata;

  for (genvar side = 0; side < SIDES; side++) begin : g_side
    for (genvar index = 0; index < BANKS_PER_SIDE; index++) begin : g_half
      for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
        localparam int LANE_LOW = slice * SLICE_LANES;
        localparam int LANE_SIDE = side * HALF_LANES + LANE_LOW;

        assign ram_re[side][index][slice] = dec_rd_en && (state[side][index] == HALF_DECODING);

        always_comb begin
          if (slice_owned[side][index][slice]) begin
            ram_we[side][index][slice]    = slice_dec_we[side][index][slice];
            ram_waddr[side][index][slice] = slice_dec_col[side][index][slice];
            ram_wdata[side][index][slice] = dec_wr_data[LANE_SIDE+:SLICE_LANES];
          end else begin
            ram_we[side][index][slice]    = load.valid && slice_load_take[side][index][slice];
            ram_waddr[side][index][slice] = load.col;
            if (slice_load_upper[side][index][slice]) begin
              ram_wdata[side][index][slice] = load.data[HALF_LANES+LANE_LOW+:SLICE_LANES];
            end else begin
              ram_wdata[side][index][slice] = load.data[LANE_LOW+:SLICE_LANES];
            end
          end
        end

        sk_ram_1r1w #(
            .DEPTH(NCOL_MAX),
            .WIDTH(SLICE_W)
        ) u_ram (
            .clk  (clk),
            .re   (ram_re[side][index][slice]),
            .raddr(dec_rd_col),
            .rdata(ram_rdata[side][index][slice]),
            .we   (ram_we[side][index][slice]),
            .waddr(ram_waddr[side][index][slice]),
            .wdata(ram_wdata[side][index][slice])
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data select
  // ---------------------------------------------------------------------------
  logic        [SIDES-1:0] read_held;
  bank_index_t             read_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_held  <= '0;
      read_index <= '0;
    end else if (dec_rd_en) begin
      for (int side = 0; side < SIDES; side++) begin
        read_held[side]  <= (state[side][0] == HALF_DECODING) || (state[side][1] == HALF_DECODING);
        read_index[side] <= state[side][1] == HALF_DECODING;
      end
    end
  end

  for (genvar side = 0; side < SIDES; side++) begin : g_read
    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      localparam int LANE_SIDE = side * HALF_LANES + slice * SLICE_LANES;

      assign dec_rd_data[LANE_SIDE+:SLICE_LANES] = read_held[side] ?
          ram_rdata[side][read_index[side]][slice] : '0;
    end
  end

endmodule
