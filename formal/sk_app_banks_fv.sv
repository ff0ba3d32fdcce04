// =============================================================================
// sk_app_banks_fv.sv : proof harness of APP half-bank ownership
// =============================================================================
module sk_app_banks_fv
  import sk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // loader side, free within the loader's rules
    input logic                    claim_valid,
    input claim_need_e             claim_need,
    input logic                    load_valid,
    input logic        [COL_W-1:0] load_col,
    input app_t        [LANES-1:0] load_data,
    input logic                    load_done,

    // decoder side, free within the decoder's rules
    input logic                    dec_acquire,
    input sides_t                  dec_sides,
    input bank_index_t             dec_index,
    input logic                    dec_release,
    input logic                    dec_rd_en,
    input logic        [COL_W-1:0] dec_rd_col,
    input sides_t                  dec_wr_next_en,
    input logic        [COL_W-1:0] dec_wr_next_col,
    input app_t        [LANES-1:0] dec_wr_data
);

  localparam int HALVES = SIDES * BANKS_PER_SIDE;
  localparam int INDEX_W = $clog2(BANKS_PER_SIDE);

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
  sk_app_load_if load ();

  app_t [LANES-1:0] dec_rd_data;

  assign load.claim_valid = claim_valid;
  assign load.claim_need  = claim_need;
  assign load.valid       = load_valid;
  assign load.col         = load_col;
  assign load.data        = load_data;
  assign load.done        = load_done;

  sk_app_banks u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .load           (load),
      .dec_acquire    (dec_acquire),
      .dec_sides      (dec_sides),
      .dec_index      (dec_index),
      .dec_release    (dec_release),
      .dec_rd_en      (dec_rd_en),
      .dec_rd_col     (dec_rd_col),
      .dec_rd_data    (dec_rd_data),
      .dec_wr_next_en (dec_wr_next_en),
      .dec_wr_next_col(dec_wr_next_col),
      .dec_wr_data    (dec_wr_data)
  );

  // ===========================================================================
  // Loader rules
  // ===========================================================================
  // The shadow tokens, the claim rule and the data copy are those of the
  // bound checker u_dut.u_chk, whose assertions this proof closes. The port
  // rules that it asserts of the loader and the decoder are assumed here.
  logic        claim_waiting;
  claim_need_e claim_need_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_waiting <= 1'b0;
    end else begin
      claim_waiting <= claim_valid && !load.claim_ready;
    end
    claim_need_held <= claim_need;
  end

  always_comb begin
    if (rst_n) begin

      // A claim is held with its need until it is granted.
      if (claim_waiting) begin
        assume (claim_valid && claim_need == claim_need_held);
      end
      if (claim_valid) begin
        assume (claim_need == NEED_NONE || claim_need == NEED_HALF || claim_need == NEED_FULL);
      end

      // Columns and done come only from the job that loads, the oldest
      // LOADING one. Done comes with or after its last column.
      if (load_valid) begin
        assume (u_dut.u_chk.active_loading != '0);
        assume (load_col < COL_W'(NCOL_MAX));
      end
      if (load_done) begin
        assume (u_dut.u_chk.active_loading != '0);
      end
    end
  end

  // ===========================================================================
  // Decoder rules
  // ===========================================================================
  always_comb begin
    if (rst_n) begin

      // A decode start takes LOADED halves only, one job or one pair, with a
      // full job's two halves together. A release frees every DECODING half,
      // so a start comes no earlier than the previous decode's release.
      if (dec_acquire) begin
        assume (dec_sides != SIDES_NONE);
        assume (u_dut.u_chk.is_decoding == '0 || dec_release);
        for (int half = 0; half < HALVES; half++) begin
          if (u_dut.u_chk.acquired[half]) begin
            assume (u_dut.u_chk.is_loaded[half]);
            if (u_dut.u_chk.token_full[half]) begin
              assume (dec_sides == SIDES_FULL);
              assume (dec_index[1-half/BANKS_PER_SIDE] == u_dut.u_chk.token_partner[half]);
            end
          end
        end
      end

      // A release comes only while a decode holds halves.
      if (dec_release) begin
        assume (u_dut.u_chk.is_decoding != '0);
      end

      // Reads and write requests come only from a decode that holds halves,
      // from the cycle after its acquire. A write request is never made in
      // the release cycle, because it lands one cycle later. A request for a
      // side that the decode does not hold is allowed and must write nothing.
      if (dec_rd_en) begin
        assume (u_dut.u_chk.is_decoding != '0);
        assume (dec_rd_col < COL_W'(NCOL_MAX));
      end
      if (dec_wr_next_en != SIDES_NONE) begin
        assume (u_dut.u_chk.is_decoding != '0 && !dec_release);
        assume (dec_wr_next_col < COL_W'(NCOL_MAX));
      end
    end
  end

  // ===========================================================================
  // Shadow consistency
  // ===========================================================================
  // Facts of the checker's tokens themselves, asserted so that the induction
  // starts only from token states that the rules can reach.
  logic [HALVES-1:0] is_waiting;
  logic [       2:0] active_count;
  logic [       2:0] waiting_count;

  function automatic int partner_of(input int half);
    return (1 - half / BANKS_PER_SIDE) * BANKS_PER_SIDE + int'(u_dut.u_chk.token_partner[half]);
  endfunction

  always_comb begin
    active_count  = '0;
    waiting_count = '0;
    for (int half = 0; half < HALVES; half++) begin
      is_waiting[half] = u_dut.u_chk.is_loading[half] && u_dut.u_chk.token_waiting[half];
      active_count += 3'(u_dut.u_chk.active_loading[half]);
      waiting_count += 3'(is_waiting[half]);
    end
  end

  always_comb begin
    if (rst_n && started) begin
      for (int side = 0; side < SIDES; side++) begin
        assert (!(u_dut.u_chk.is_decoding[side*BANKS_PER_SIDE]
                  && u_dut.u_chk.is_decoding[side*BANKS_PER_SIDE+1]));
      end
      assert (active_count <= 3'd2 && waiting_count <= 3'd2);
      if (waiting_count != '0) begin
        assert (active_count != '0);
      end
      for (int half = 0; half < HALVES; half++) begin
        if (!u_dut.u_chk.is_free[half] && u_dut.u_chk.token_full[half]) begin
          assert (u_dut.u_chk.token[partner_of(half)] == u_dut.u_chk.token[half]);
          assert (u_dut.u_chk.token_full[partner_of(half)]);
          assert (u_dut.u_chk.token_partner[partner_of(half)] == INDEX_W'(half % BANKS_PER_SIDE));
          assert (is_waiting[partner_of(half)] == is_waiting[half]);
        end
      end
    end
  end

  // ===========================================================================
  // Design view
  // ===========================================================================
  // The flags of each half in the design match its token, every RAM write is
  // a column of the loading job or a decoder write of the decode that holds
  // the half, and every word the checker's copy holds is in the RAM.
  logic [COL_W-1:0] due_col;

  always_ff @(posedge clk) begin
    due_col <= dec_wr_next_col;
  end

  for (genvar side = 0; side < SIDES; side++) begin : g_view_side
    for (genvar index = 0; index < BANKS_PER_SIDE; index++) begin : g_view_index
      localparam int HALF = side * BANKS_PER_SIDE + index;

      logic load_write;
      logic dec_write;

      assign load_write = load_valid && u_dut.u_chk.active_loading[HALF];

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          dec_write <= 1'b0;
        end else begin
          dec_write <= dec_wr_next_en[side] && u_dut.u_chk.is_decoding[HALF];
        end
      end

      always_comb begin
        if (rst_n && started) begin
          if (u_dut.u_chk.is_loading[HALF]) begin
            assert (u_dut.half_waiting[side][index] == u_dut.u_chk.token_waiting[HALF]);
          end
          if (!u_dut.u_chk.is_free[HALF]) begin
            assert (u_dut.half_full[side][index] == u_dut.u_chk.token_full[HALF]);
          end

          assert (u_dut.g_side[side].g_half[index].g_slice[0].u_ram.we == (load_write || dec_write));
          assert (!(load_write && dec_write));
          if (load_write) begin
            assert (u_dut.g_side[side].g_half[index].g_slice[0].u_ram.waddr == load_col);
            if (u_dut.u_chk.token_full[HALF] && side == SIDE_UPPER) begin
              assert (u_dut.g_side[side].g_half[index].g_slice[0].u_ram.wdata
                      == load_data[HALF_LANES+:HALF_LANES]);
            end else begin
              assert (u_dut.g_side[side].g_half[index].g_slice[0].u_ram.wdata
                      == load_data[0+:HALF_LANES]);
            end
          end
          if (dec_write) begin
            assert (u_dut.u_chk.is_decoding[HALF]);
            assert (u_dut.g_side[side].g_half[index].g_slice[0].u_ram.waddr == due_col);
            assert (u_dut.g_side[side].g_half[index].g_slice[0].u_ram.wdata
                    == dec_wr_data[side*HALF_LANES+:HALF_LANES]);
          end
          for (int col = 0; col < NCOL_MAX; col++) begin
            if (u_dut.u_chk.copy_valid[HALF][col]) begin
              assert (u_dut.g_side[side].g_half[index].g_slice[0].u_ram.g_flops.mem[col]
                      == u_dut.u_chk.copy[HALF][col]);
            end
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n && started) begin
      assert (u_dut.prev_half_valid == u_dut.u_chk.prev_half);
      if (u_dut.u_chk.prev_half) begin
        assert (u_dut.prev_side == u_dut.u_chk.prev_side
                && u_dut.prev_index == u_dut.u_chk.prev_index);
      end
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================
  // a full claim held back by two pending jobs
  logic full_blocked;

  always_ff @(posedge clk) begin
    if (!rst_n || u_dut.u_chk.grant) begin
      full_blocked <= 1'b0;
    end else if (claim_valid && claim_need == NEED_FULL && u_dut.u_chk.pending_jobs == 3'd2) begin
      full_blocked <= 1'b1;
    end
  end

  // a read of an upper half that belongs to a full job
  logic read_full_upper;

  always_ff @(posedge clk) begin
    read_full_upper <= (u_dut.u_chk.is_decoding & u_dut.u_chk.token_full) >> BANKS_PER_SIDE != '0;
  end

  always_comb begin
    if (rst_n && started) begin
      cover (u_dut.u_chk.grant_half && u_dut.u_chk.opposite_rule);
      cover (u_dut.u_chk.grant_half && !u_dut.u_chk.opposite_rule
             && u_dut.u_chk.grant_side == 1'(SIDE_UPPER));
      cover (u_dut.u_chk.grant_full && load_done);
      cover (u_dut.u_chk.grant_half && u_dut.u_chk.active_loading != '0 && !load_done);
      cover (dec_acquire && dec_release);
      cover (dec_acquire && dec_sides == SIDES_FULL
             && !u_dut.u_chk.token_full[int'(dec_index[SIDE_LOWER])]);
      cover (u_dut.u_chk.read_due && u_dut.u_chk.read_held[SIDE_UPPER]
             && u_dut.u_chk.read_expect_valid[SIDE_UPPER]);
      cover (u_dut.u_chk.read_due && u_dut.u_chk.read_held[SIDE_UPPER]
             && u_dut.u_chk.read_expect_valid[SIDE_UPPER] && read_full_upper);
      cover (claim_valid && claim_need != NEED_NONE && !load.claim_ready
             && u_dut.u_chk.pending_jobs == 3'd2);
      cover (claim_valid && claim_need == NEED_FULL && !load.claim_ready
             && u_dut.u_chk.pending_jobs < 3'd2);
      cover (dec_wr_next_en == SIDES_FULL && u_dut.u_chk.held_side != SIDES_FULL);
      cover (load_valid && load_done);
      cover (u_dut.u_chk.grant_full && full_blocked);
    end
  end

endmodule
