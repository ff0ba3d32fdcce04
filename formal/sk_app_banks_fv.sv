// =============================================================================
// sk_app_banks_fv.sv : proof harness of APP half-bank ownership
// =============================================================================
module sk_app_banks_fv
  import sk_pkg::*;
#(
    // cycles a claim may wait while it could be granted, 1 for a grant in
    // the first such cycle
    parameter int GRANT_WAIT = 1
) (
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
    input app_t        [LANES-1:0] dec_wr_data,

    // the watched word
    input logic             watch_side,
    input logic             watch_index,
    input logic [COL_W-1:0] watch_col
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
  sk_app_load_if load (
      .clk  (clk),
      .rst_n(rst_n)
  );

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
  // Half-bank tokens
  // ===========================================================================
  // Half (side s, index i) is token s * BANKS_PER_SIDE + i. Each token follows
  // the port events alone: a grant claims it, done fills it, an acquire and a
  // release pass it through the decoder. A half of a full job keeps the index
  // of its partner on the other side. A job granted while another
  // still loads waits behind it: it takes no column until that job's done.
  typedef enum logic [1:0] {
    TOKEN_FREE,
    TOKEN_LOADING,
    TOKEN_LOADED,
    TOKEN_DECODING
  } token_e;

  token_e               token        [HALVES];
  logic                 token_full   [HALVES];
  logic                 token_waiting[HALVES];
  logic   [INDEX_W-1:0] token_partner[HALVES];

  logic                 grant;
  logic                 grant_half;
  logic                 grant_full;
  logic                 grant_side;
  logic                 prev_half;
  logic                 prev_side;
  logic   [INDEX_W-1:0] prev_index;

  assign grant      = claim_valid && load.claim_ready;
  assign grant_half = grant && claim_need == NEED_HALF;
  assign grant_full = grant && claim_need == NEED_FULL;
  assign grant_side = load.claim_sides[SIDE_UPPER];

  function automatic int half_of(input int side, input int index);
    return side * BANKS_PER_SIDE + index;
  endfunction

  function automatic int partner_of(input int half);
    return half_of(1 - half / BANKS_PER_SIDE, int'(token_partner[half]));
  endfunction

  logic [HALVES-1:0] is_free;
  logic [HALVES-1:0] is_loading;
  logic [HALVES-1:0] active_loading;
  logic [HALVES-1:0] is_pending;
  logic [HALVES-1:0] is_decoding;

  // the halves a grant or an acquire names
  logic [HALVES-1:0] granted;
  logic [HALVES-1:0] acquired;

  always_comb begin
    granted  = '0;
    acquired = '0;
    for (int side = 0; side < SIDES; side++) begin
      for (int index = 0; index < BANKS_PER_SIDE; index++) begin
        if ((grant_half || grant_full) && load.claim_sides[side]
            && load.claim_index[side] == INDEX_W'(index)) begin
          granted[half_of(side, index)] = 1'b1;
        end
        if (dec_acquire && dec_sides[side] && dec_index[side] == INDEX_W'(index)) begin
          acquired[half_of(side, index)] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int half = 0; half < HALVES; half++) begin
        token[half] <= TOKEN_FREE;
      end
      prev_half  <= 1'b0;
      prev_side  <= 1'b0;
      prev_index <= '0;
    end else begin
      for (int half = 0; half < HALVES; half++) begin
        if (granted[half]) begin
          token[half]         <= TOKEN_LOADING;
          token_full[half]    <= grant_full;
          token_partner[half] <= load.claim_index[1-half/BANKS_PER_SIDE];
          token_waiting[half] <= active_loading != '0 && !load_done;
        end
        if (load_done && token[half] == TOKEN_LOADING) begin
          if (token_waiting[half]) begin
            token_waiting[half] <= 1'b0;
          end else begin
            token[half] <= TOKEN_LOADED;
          end
        end
        if (acquired[half]) begin
          token[half] <= TOKEN_DECODING;
        end
        if (dec_release && token[half] == TOKEN_DECODING) begin
          token[half] <= TOKEN_FREE;
        end
      end
      if (grant) begin
        prev_half  <= grant_half;
        prev_side  <= grant_side;
        prev_index <= load.claim_index[grant_side];
      end
    end
  end

  // ===========================================================================
  // Token summaries
  // ===========================================================================
  logic [SIDES-1:0] free_on_side;
  logic [SIDES-1:0] held_side;
  logic [      2:0] pending_halves;
  logic [      2:0] pending_full_halves;
  logic [      2:0] pending_jobs;
  logic             prev_pending;
  logic             opposite_rule;

  always_comb begin
    free_on_side        = '0;
    held_side           = '0;
    pending_halves      = '0;
    pending_full_halves = '0;
    for (int side = 0; side < SIDES; side++) begin
      for (int index = 0; index < BANKS_PER_SIDE; index++) begin
        is_free[half_of(side, index)] = token[half_of(side, index)] == TOKEN_FREE;
        is_loading[half_of(side, index)] = token[half_of(side, index)] == TOKEN_LOADING;
        active_loading[half_of(side, index)] = is_loading[half_of(side, index)] &&
            !token_waiting[half_of(side, index)];
        is_decoding[half_of(side, index)] = token[half_of(side, index)] == TOKEN_DECODING;
        is_pending[half_of(side, index)] = token[half_of(side, index)] == TOKEN_LOADING ||
            token[half_of(side, index)] == TOKEN_LOADED;
        free_on_side[side] |= is_free[half_of(side, index)];
        held_side[side] |= is_decoding[half_of(side, index)];
        if (is_pending[half_of(side, index)]) begin
          if (token_full[half_of(side, index)]) begin
            pending_full_halves += 3'd1;
          end else begin
            pending_halves += 3'd1;
          end
        end
      end
    end
    pending_jobs  = pending_halves + (pending_full_halves >> 1);
    prev_pending  = is_pending[half_of(int'(prev_side), int'(prev_index))];
    opposite_rule = prev_half && prev_pending;
  end

  // a claim of the need now presented could be granted now
  logic grantable;

  always_comb begin
    grantable = 1'b0;
    if (pending_jobs < 3'd2) begin
      if (claim_need == NEED_FULL) begin
        grantable = free_on_side == 2'b11;
      end else if (opposite_rule) begin
        grantable = free_on_side[!prev_side];
      end else begin
        grantable = free_on_side != 2'b00;
      end
    end
  end

  // ===========================================================================
  // Loader rules
  // ===========================================================================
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
        assume (active_loading != '0);
        assume (load_col < COL_W'(NCOL_MAX));
      end
      if (load_done) begin
        assume (active_loading != '0);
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
        assume (is_decoding == '0 || dec_release);
        for (int half = 0; half < HALVES; half++) begin
          if (acquired[half]) begin
            assume (token[half] == TOKEN_LOADED);
            if (token_full[half]) begin
              assume (dec_sides == SIDES_FULL);
              assume (dec_index[1-half/BANKS_PER_SIDE] == token_partner[half]);
            end
          end
        end
      end

      // A release comes only while a decode holds halves.
      if (dec_release) begin
        assume (is_decoding != '0);
      end

      // Reads and write requests come only from a decode that holds halves,
      // from the cycle after its acquire. A write request is never made in
      // the release cycle, because it lands one cycle later. A request for a
      // side that the decode does not hold is allowed and must write nothing.
      if (dec_rd_en) begin
        assume (is_decoding != '0);
        assume (dec_rd_col < COL_W'(NCOL_MAX));
      end
      if (dec_wr_next_en != SIDES_NONE) begin
        assume (is_decoding != '0 && !dec_release);
        assume (dec_wr_next_col < COL_W'(NCOL_MAX));
      end
    end
  end

  // ===========================================================================
  // Data of one chosen word
  // ===========================================================================
  // The word of half (watch_side, watch_index) at column watch_col follows its
  // writers through the ports. A write that reaches another half, or a load
  // or decode write that misses it, shows as a read that differs. The watched
  // half and column are any, held for the whole run.
  logic               watch_side_last;
  logic [INDEX_W-1:0] watch_index_last;
  logic [  COL_W-1:0] watch_col_last;

  always_ff @(posedge clk) begin
    watch_side_last  <= watch_side;
    watch_index_last <= watch_index;
    watch_col_last   <= watch_col;
  end

  always_comb begin
    assume (watch_col < COL_W'(NCOL_MAX));
    if (started) begin
      assume (watch_side == watch_side_last && watch_index == watch_index_last
              && watch_col == watch_col_last);
    end
  end

  int   watch;
  logic watch_valid;
  app_t watch_word;
  logic dec_write_due;

  assign watch = half_of(int'(watch_side), int'(watch_index));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_write_due <= 1'b0;
    end else begin
      dec_write_due <= dec_wr_next_en[watch_side] && dec_wr_next_col == watch_col
          && is_decoding[watch];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_valid <= 1'b0;
    end else if (granted[watch]) begin
      watch_valid <= 1'b0;
    end else if (load_valid && load_col == watch_col && active_loading[watch]) begin
      watch_valid <= 1'b1;
      watch_word  <= (token_full[watch] && watch_side) ? load_data[HALF_LANES] : load_data[0];
    end else if (dec_write_due) begin
      watch_valid <= 1'b1;
      watch_word  <= watch_side ? dec_wr_data[HALF_LANES] : dec_wr_data[0];
    end
  end

  // the read of the last cycle, with the state it was made in
  logic             read_due;
  logic [SIDES-1:0] read_held;
  logic             read_watch;
  logic             read_expect_valid;
  app_t             read_expect;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_due <= 1'b0;
    end else begin
      read_due <= dec_rd_en;
    end
    read_held         <= held_side;
    read_watch        <= is_decoding[watch] && dec_rd_col == watch_col;
    read_expect_valid <= watch_valid;
    read_expect       <= watch_word;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (rst_n) begin

      // a NEED_NONE claim is granted at once and names no half
      if (claim_valid && claim_need == NEED_NONE) begin
        assert (load.claim_ready);
      end
      if (grant && claim_need == NEED_NONE) begin
        assert (load.claim_sides == SIDES_NONE);
      end

      // a half claim gets one half, a full claim one of each side
      if (grant_half) begin
        assert (load.claim_sides == SIDES_LOWER || load.claim_sides == SIDES_UPPER);
      end
      if (grant_full) begin
        assert (load.claim_sides == SIDES_FULL);
      end

      // only FREE halves are granted, and only while fewer than two jobs load
      // or wait to decode
      if (grant_half || grant_full) begin
        assert (pending_jobs < 3'd2);
        for (int half = 0; half < HALVES; half++) begin
          if (granted[half]) begin
            assert (token[half] == TOKEN_FREE);
          end
        end
      end

      // claim rule: opposite side after a pending half job, else lower first
      if (grant_half && opposite_rule) begin
        assert (grant_side != prev_side);
      end
      if (grant_half && !opposite_rule && free_on_side[SIDE_LOWER]) begin
        assert (grant_side == 1'(SIDE_LOWER));
      end

      // at most two jobs are loading or loaded
      assert (pending_jobs <= 3'd2);

      // a decoder read returns the last word written by the owner of the
      // half, and zero in the lanes of a side the decode does not hold
      if (read_due) begin
        for (int side = 0; side < SIDES; side++) begin
          if (!read_held[side]) begin
            assert (dec_rd_data[side*HALF_LANES+:HALF_LANES] == '0);
          end
        end
      end
      if (read_due && read_watch && read_expect_valid) begin
        assert (dec_rd_data[int'(watch_side)*HALF_LANES] == read_expect);
      end
    end
  end

  // a claim that could be granted waits at most GRANT_WAIT cycles
  logic [3:0] grantable_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grantable_run <= '0;
    end else if (claim_valid && claim_need != NEED_NONE && grantable && !load.claim_ready) begin
      grantable_run <= grantable_run + 1'b1;
    end else begin
      grantable_run <= '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (grantable_run < 4'(GRANT_WAIT));
    end
  end


  // ===========================================================================
  // Shadow consistency
  // ===========================================================================
  // Facts of the tokens themselves, asserted so that the induction starts
  // only from token states that the rules can reach.
  logic [HALVES-1:0] is_waiting;
  logic [       2:0] active_count;
  logic [       2:0] waiting_count;

  always_comb begin
    active_count  = '0;
    waiting_count = '0;
    for (int half = 0; half < HALVES; half++) begin
      is_waiting[half] = is_loading[half] && token_waiting[half];
      active_count += 3'(active_loading[half]);
      waiting_count += 3'(is_waiting[half]);
    end
  end

  always_comb begin
    if (rst_n && started) begin
      for (int side = 0; side < SIDES; side++) begin
        assert (!(is_decoding[half_of(side, 0)] && is_decoding[half_of(side, 1)]));
      end
      assert (active_count <= 3'd2 && waiting_count <= 3'd2);
      if (waiting_count != '0) begin
        assert (active_count != '0);
      end
      for (int half = 0; half < HALVES; half++) begin
        if (!is_free[half] && token_full[half]) begin
          assert (token[partner_of(half)] == token[half]);
          assert (token_full[partner_of(half)]);
          assert (token_partner[partner_of(half)] == INDEX_W'(half % BANKS_PER_SIDE));
          assert (is_waiting[partner_of(half)] == is_waiting[half]);
        end
      end
    end
  end

  // ===========================================================================
  // Design view
  // ===========================================================================
  // The half-bank state of the design, read by name, is the token state: it
  // changes only by the event of its token, and a release frees exactly the
  // DECODING halves.
  logic   [1:0] dut_state     [HALVES];
  logic   [1:0] dut_state_last[HALVES];
  token_e       token_last    [HALVES];

  for (genvar side = 0; side < SIDES; side++) begin : g_view_side
    for (genvar index = 0; index < BANKS_PER_SIDE; index++) begin : g_view_index
      localparam int HALF = side * BANKS_PER_SIDE + index;

      assign dut_state[HALF] = 2'(u_dut.state[side][index]);

      always_comb begin
        if (rst_n && started) begin
          assert (dut_state[HALF] == 2'(token[HALF]));
          if (is_loading[HALF]) begin
            assert (u_dut.half_waiting[side][index] == token_waiting[HALF]);
          end
          if (!is_free[HALF]) begin
            assert (u_dut.half_full[side][index] == token_full[HALF]);
          end
        end
      end

      // every RAM write is a column of the loading job or a decoder write of
      // the decode that holds the half, and carries that column's word
      logic load_write;
      logic dec_write;

      assign load_write = load_valid && active_loading[HALF];

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          dec_write <= 1'b0;
        end else begin
          dec_write <= dec_wr_next_en[side] && is_decoding[HALF];
        end
      end

      always_comb begin
        if (rst_n && started) begin
          assert (u_dut.g_side[side].g_half[index].g_slice[0].u_ram.we == (load_write || dec_write));
          assert (!(load_write && dec_write));
          if (load_write) begin
            assert (is_loading[HALF] && !token_waiting[HALF]);
            assert (u_dut.g_side[side].g_half[index].g_slice[0].u_ram.waddr == load_col);
            if (token_full[HALF] && side == SIDE_UPPER) begin
              assert (u_dut.g_side[side].g_half[index].g_slice[0].u_ram.wdata
                      == load_data[HALF_LANES+:HALF_LANES]);
            end else begin
              assert (u_dut.g_side[side].g_half[index].g_slice[0].u_ram.wdata
                      == load_data[0+:HALF_LANES]);
            end
          end
          if (dec_write) begin
            assert (is_decoding[HALF]);
            assert (u_dut.g_side[side].g_half[index].g_slice[0].u_ram.waddr == due_col);
            assert (u_dut.g_side[side].g_half[index].g_slice[0].u_ram.wdata
                    == dec_wr_data[side*HALF_LANES+:HALF_LANES]);
          end
          if (watch == HALF && watch_valid) begin
            assert (u_dut.g_side[side].g_half[index].g_slice[0].u_ram.g_flops.mem[watch_col]
                    == watch_word);
          end
        end
      end
    end
  end

  logic [COL_W-1:0] due_col;

  always_ff @(posedge clk) begin
    due_col <= dec_wr_next_col;
    for (int half = 0; half < HALVES; half++) begin
      dut_state_last[half] <= dut_state[half];
      token_last[half]     <= token[half];
    end
  end

  // transitions of the design state, one step after reset
  logic stepped;

  always_ff @(posedge clk) begin
    stepped <= rst_n && started;
  end

  always_comb begin
    if (rst_n && stepped) begin
      for (int half = 0; half < HALVES; half++) begin
        if (dut_state[half] != dut_state_last[half]) begin
          assert (dut_state_last[half] == 2'(TOKEN_FREE) && dut_state[half] == 2'(TOKEN_LOADING)
                  || dut_state_last[half] == 2'(TOKEN_LOADING) && dut_state[half] == 2'(TOKEN_LOADED)
                  || dut_state_last[half] == 2'(TOKEN_LOADED) && dut_state[half] == 2'(TOKEN_DECODING)
                  || dut_state_last[half] == 2'(TOKEN_DECODING) && dut_state[half] == 2'(TOKEN_FREE));
        end
      end
      assert (u_dut.prev_half_valid == prev_half);
      if (prev_half) begin
        assert (u_dut.prev_side == prev_side && u_dut.prev_index == prev_index);
      end
    end
  end


  // ===========================================================================
  // Reach
  // ===========================================================================
  // a full claim held back by two pending jobs
  logic full_blocked;

  always_ff @(posedge clk) begin
    if (!rst_n || grant) begin
      full_blocked <= 1'b0;
    end else if (claim_valid && claim_need == NEED_FULL && pending_jobs == 3'd2) begin
      full_blocked <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && started) begin
      cover (grant_half && opposite_rule);
      cover (grant_half && !opposite_rule && grant_side == 1'(SIDE_UPPER));
      cover (grant_full && load_done);
      cover (grant_half && active_loading != '0 && !load_done);
      cover (dec_acquire && dec_release);
      cover (dec_acquire && dec_sides == SIDES_FULL && !token_full[half_of(
          SIDE_LOWER, int'(dec_index[SIDE_LOWER])
      )]);
      cover (read_due && read_watch && read_expect_valid && watch_side);
      cover (read_due && read_watch && read_expect_valid && watch_side && token_full[watch]);
      cover (claim_valid && claim_need != NEED_NONE && !load.claim_ready && pending_jobs == 3'd2);
      cover (claim_valid && claim_need == NEED_FULL && !load.claim_ready && pending_jobs < 3'd2);
      cover (dec_wr_next_en == SIDES_FULL && held_side != SIDES_FULL);
      cover (load_valid && load_done);
      cover (grant_full && full_blocked);
    end
  end

endmodule
