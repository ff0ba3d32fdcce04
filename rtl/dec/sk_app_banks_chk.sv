// =============================================================================
// sk_app_banks_chk.sv : APP half-bank ownership checks
// =============================================================================
// Checks follow the reset as the unit's registers saw it at each edge,
// because the registered reset changes on the edge itself. The proofs read
// these checks too and have no sampled values, but their reset is a free
// input that the unit sees in the same cycle.
`ifdef FORMAL
`define SK_CHECKED_RESET rst_n
`else
`define SK_CHECKED_RESET $sampled(rst_n)
`endif

module sk_app_banks_chk
  import sk_pkg::*;
#(
    // cycles a grantable claim may wait for its grant
    parameter int GRANT_WAIT = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    claim_valid,
    input claim_need_e             claim_need,
    input logic                    claim_ready,
    input sides_t                  claim_sides,
    input bank_index_t             claim_index,
    input logic                    load_valid,
    input logic        [COL_W-1:0] load_col,
    input app_t        [LANES-1:0] load_data,
    input logic                    load_done,
    input logic                    dec_acquire,
    input sides_t                  dec_sides,
    input bank_index_t             dec_index,
    input logic                    dec_release,
    input logic                    dec_rd_en,
    input logic        [COL_W-1:0] dec_rd_col,
    input app_t        [LANES-1:0] dec_rd_data,
    input sides_t                  dec_wr_next_en,
    input logic        [COL_W-1:0] dec_wr_next_col,
    input app_t        [LANES-1:0] dec_wr_data,
    input logic        [      7:0] half_state
);

  localparam int HALVES = SIDES * BANKS_PER_SIDE;
  localparam int INDEX_W = $clog2(BANKS_PER_SIDE);
  localparam int HALF_W = HALF_LANES * APP_W;

  typedef enum logic [1:0] {
    TOKEN_FREE,
    TOKEN_LOADING,
    TOKEN_LOADED,
    TOKEN_DECODING
  } token_e;

  // The checks wait for the first cycle after reset, because the simulator
  // may evaluate the reset cycle's values against a disable condition that
  // is already false. Every property is one expression without an
  // implication, so that the proof of sk_app_banks_fv reads the same checks.
  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  // ---------------------------------------------------------------------------
  // Half-bank tokens
  // ---------------------------------------------------------------------------
  // Half (side s, index i) is token s * BANKS_PER_SIDE + i, moved by the port
  // events alone. A half of a full job keeps the index of its partner on the
  // other side. A job granted while another still loads waits behind it and
  // takes no column until that job's done. The arrays are packed, because the
  // proof front end reads no unpacked array in a property.
  token_e [ HALVES-1:0]              token;
  logic   [ HALVES-1:0]              token_full;
  logic   [ HALVES-1:0]              token_waiting;
  logic   [ HALVES-1:0][INDEX_W-1:0] token_partner;
  logic                              prev_half;
  logic                              prev_side;
  logic   [INDEX_W-1:0]              prev_index;

  logic                              grant;
  logic                              grant_half;
  logic                              grant_full;
  logic                              grant_side;
  logic   [ HALVES-1:0]              granted;
  logic   [ HALVES-1:0]              acquired;

  logic   [ HALVES-1:0]              is_free;
  logic   [ HALVES-1:0]              is_loading;
  logic   [ HALVES-1:0]              active_loading;
  logic   [ HALVES-1:0]              is_loaded;
  logic   [ HALVES-1:0]              is_pending;
  logic   [ HALVES-1:0]              is_decoding;
  logic   [ HALVES-1:0]              load_target;

  assign grant      = claim_valid && claim_ready;
  assign grant_half = grant && claim_need == NEED_HALF;
  assign grant_full = grant && claim_need == NEED_FULL;
  assign grant_side = claim_sides[SIDE_UPPER];

  for (genvar side = 0; side < SIDES; side++) begin : g_name_side
    for (genvar index = 0; index < BANKS_PER_SIDE; index++) begin : g_name_index
      localparam int HALF = side * BANKS_PER_SIDE + index;

      assign granted[HALF] = (grant_half || grant_full) && claim_sides[side]
          && claim_index[side] == INDEX_W'(index);
      assign acquired[HALF] = dec_acquire && dec_sides[side] && dec_index[side] == INDEX_W'(index);
      assign load_target[HALF] = load_valid && active_loading[HALF];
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
          token_waiting[half] <= active_loading != '0 && !load_done;
          token_partner[half] <= claim_index[1-half/BANKS_PER_SIDE];
        end
        if (load_done && is_loading[half]) begin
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
        prev_index <= claim_index[grant_side];
      end
    end
  end

  // token summaries
  logic [SIDES-1:0] free_on_side;
  logic [SIDES-1:0] held_side;
  logic [      2:0] pending_halves;
  logic [      2:0] pending_full_halves;
  logic [      2:0] pending_jobs;
  logic             opposite_rule;
  logic             grantable;

  always_comb begin
    free_on_side        = '0;
    held_side           = '0;
    pending_halves      = '0;
    pending_full_halves = '0;
    for (int half = 0; half < HALVES; half++) begin
      is_free[half]        = token[half] == TOKEN_FREE;
      is_loading[half]     = token[half] == TOKEN_LOADING;
      active_loading[half] = is_loading[half] && !token_waiting[half];
      is_loaded[half]      = token[half] == TOKEN_LOADED;
      is_pending[half]     = is_loading[half] || is_loaded[half];
      is_decoding[half]    = token[half] == TOKEN_DECODING;
      free_on_side[half/BANKS_PER_SIDE] |= is_free[half];
      held_side[half/BANKS_PER_SIDE] |= is_decoding[half];
      if (is_pending[half] && token_full[half]) begin
        pending_full_halves += 3'd1;
      end else if (is_pending[half]) begin
        pending_halves += 3'd1;
      end
    end
    pending_jobs  = pending_halves + (pending_full_halves >> 1);
    opposite_rule = prev_half && is_pending[int'(prev_side)*BANKS_PER_SIDE+int'(prev_index)];

    grantable     = 1'b0;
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

  // ---------------------------------------------------------------------------
  // Loader rules
  // ---------------------------------------------------------------------------
  a_claim_held :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET) !(settled && $past(
      claim_valid && !claim_ready
  )) || claim_valid && claim_need == $past(
      claim_need
  ))
  else $error("app banks: claim withdrawn or changed before its grant");

  a_claim_need :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
                   !claim_valid || claim_need inside {NEED_NONE, NEED_HALF, NEED_FULL})
  else $error("app banks: claim with need %0d", claim_need);

  a_load_owned :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET) !(settled && load_valid) || load_target != '0)
  else $error("app banks: column write with no job loading");

  a_load_col :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET) !load_valid || load_col < COL_W'(NCOL_MAX))
  else $error("app banks: load column %0d out of range", load_col);

  a_done_owned :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
                   !(settled && load_done) || active_loading != '0)
  else $error("app banks: done with no job loading");

  // ---------------------------------------------------------------------------
  // Decoder rules
  // ---------------------------------------------------------------------------
  a_acquire_sides :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET) !dec_acquire || dec_sides != SIDES_NONE)
  else $error("app banks: acquire of no side");

  // a release frees every DECODING half, so decodes must not overlap
  a_acquire_single :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
                   !(settled && dec_acquire) || is_decoding == '0 || dec_release)
  else $error("app banks: acquire while a decode still holds halves");

  for (genvar half = 0; half < HALVES; half++) begin : g_acquire
    a_acquire_loaded :
    assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
                     !(settled && acquired[half]) || is_loaded[half])
    else $error("app banks: acquire of half %0d, which is not LOADED", half);

    a_acquire_whole :
    assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
                     !(settled && acquired[half] && token_full[half])
                     || dec_sides == SIDES_FULL
                         && dec_index[1-half/BANKS_PER_SIDE] == token_partner[half])
    else $error("app banks: acquire of one half of a full job (half %0d)", half);
  end

  a_release_owned :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET) !(settled && dec_release) || is_decoding != '0)
  else $error("app banks: release with no half decoding");

  a_read_owned :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET) !(settled && dec_rd_en) || is_decoding != '0)
  else $error("app banks: decoder read with no half decoding");

  a_read_col :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET) !dec_rd_en || dec_rd_col < COL_W'(NCOL_MAX))
  else $error("app banks: decoder read column out of range");

  // A request is for the next cycle, in which its half must still decode. A
  // request for a side the decode does not hold is allowed and writes nothing.
  a_write_owned :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
                   !(settled && dec_wr_next_en != SIDES_NONE) || is_decoding != '0 && !dec_release)
  else $error("app banks: decoder write request with no half decoding in the next cycle");

  a_write_col :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
                   dec_wr_next_en == SIDES_NONE || dec_wr_next_col < COL_W'(NCOL_MAX))
  else $error("app banks: decoder write column out of range");

  // ---------------------------------------------------------------------------
  // Claims
  // ---------------------------------------------------------------------------
  a_none_at_once :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
                   !(claim_valid && claim_need == NEED_NONE) || claim_ready && claim_sides == SIDES_NONE)
  else $error("app banks: NEED_NONE claim not granted at once with no sides");

  a_half_one_side :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
                   !grant_half || claim_sides inside {SIDES_LOWER, SIDES_UPPER})
  else $error("app banks: half claim granted sides %b", claim_sides);

  a_full_both_sides :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET) !grant_full || claim_sides == SIDES_FULL)
  else $error("app banks: full claim granted sides %b", claim_sides);

  a_grant_two_jobs :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
                   !(settled && (grant_half || grant_full)) || pending_jobs < 3'd2)
  else $error("app banks: claim granted while two jobs load or wait to decode");

  for (genvar half = 0; half < HALVES; half++) begin : g_grant
    a_grant_free :
    assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET) !(settled && granted[half]) || is_free[half])
    else $error("app banks: grant of half %0d, which is not FREE", half);
  end

  a_rule_opposite :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
                   !(settled && grant_half && opposite_rule) || grant_side != prev_side)
  else $error("app banks: half job after a pending half job granted the same side");

  a_rule_lower_first :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
                   !(settled && grant_half && !opposite_rule && free_on_side[SIDE_LOWER])
                   || grant_side == 1'(SIDE_LOWER))
  else $error("app banks: half job granted the upper side while a lower half is free");

  a_two_jobs :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET) !settled || pending_jobs <= 3'd2)
  else $error("app banks: more than two jobs load or wait to decode");

  // a claim that can be granted waits at most GRANT_WAIT cycles
  logic [3:0] grantable_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grantable_run <= '0;
    end else if (claim_valid && claim_need != NEED_NONE && grantable && !claim_ready) begin
      grantable_run <= grantable_run + 1'b1;
    end else begin
      grantable_run <= '0;
    end
  end

  a_grant_wait :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET) !settled || grantable_run < 4'(GRANT_WAIT))
  else $error("app banks: grantable claim waited %0d cycles", grantable_run);

  // ---------------------------------------------------------------------------
  // Data
  // ---------------------------------------------------------------------------
  // A copy of every half bank follows its owners through the ports. A write
  // that reaches another half, or a write that misses its own, shows as a
  // read that differs from the copy.
  logic   [HALF_W-1:0] copy       [HALVES][NCOL_MAX];
  logic                copy_valid [HALVES][NCOL_MAX];
  sides_t              write_due;
  logic   [ COL_W-1:0] write_col;
  logic   [HALVES-1:0] write_half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_due <= SIDES_NONE;
    end else begin
      write_due <= dec_wr_next_en;
    end
    write_col  <= dec_wr_next_col;
    write_half <= is_decoding;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int half = 0; half < HALVES; half++) begin
        for (int col = 0; col < NCOL_MAX; col++) begin
          copy_valid[half][col] <= 1'b0;
        end
      end
    end else begin
      for (int half = 0; half < HALVES; half++) begin
        if (granted[half]) begin
          for (int col = 0; col < NCOL_MAX; col++) begin
            copy_valid[half][col] <= 1'b0;
          end
        end else if (load_target[half] && load_col < COL_W'(NCOL_MAX)) begin
          copy_valid[half][load_col] <= 1'b1;
          if (token_full[half] && half >= BANKS_PER_SIDE) begin
            copy[half][load_col] <= load_data[HALF_LANES+:HALF_LANES];
          end else begin
            copy[half][load_col] <= load_data[0+:HALF_LANES];
          end
        end else if (write_due[half/BANKS_PER_SIDE] && write_half[half]
                     && write_col < COL_W'(NCOL_MAX)) begin
          copy_valid[half][write_col] <= 1'b1;
          copy[half][write_col] <= dec_wr_data[(half/BANKS_PER_SIDE)*HALF_LANES+:HALF_LANES];
        end
      end
    end
  end

  // the read of the last cycle, against the copy as it stood then
  logic                         read_due;
  logic [SIDES-1:0]             read_held;
  logic [SIDES-1:0][HALF_W-1:0] read_expect;
  logic [SIDES-1:0]             read_expect_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_due <= 1'b0;
    end else begin
      read_due <= dec_rd_en && dec_rd_col < COL_W'(NCOL_MAX);
    end
    read_held <= held_side;
    for (int side = 0; side < SIDES; side++) begin
      read_expect_valid[side] <= 1'b0;
      read_expect[side]       <= '0;
      for (int index = 0; index < BANKS_PER_SIDE; index++) begin
        if (is_decoding[side*BANKS_PER_SIDE+index] && dec_rd_col < COL_W'(NCOL_MAX)) begin
          read_expect_valid[side] <= copy_valid[side*BANKS_PER_SIDE+index][dec_rd_col];
          read_expect[side]       <= copy[side*BANKS_PER_SIDE+index][dec_rd_col];
        end
      end
    end
  end

  for (genvar side = 0; side < SIDES; side++) begin : g_read
    a_read_unheld_zero :
    assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
                     !(settled && read_due && !read_held[side])
                     || dec_rd_data[side*HALF_LANES+:HALF_LANES] == '0)
    else
      $error(
          "app banks: read lanes of side %0d, which the decode does not hold, are not zero", side
      );

    a_read_data :
    assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
                     !(settled && read_due && read_held[side] && read_expect_valid[side])
                     || dec_rd_data[side*HALF_LANES+:HALF_LANES] == read_expect[side])
    else $error("app banks: read of side %0d differs from the last word its owner wrote", side);
  end

  // ---------------------------------------------------------------------------
  // Half-bank state of the design
  // ---------------------------------------------------------------------------
  // Each half is in the state of its token, and moves only along FREE,
  // LOADING, LOADED, DECODING and back to FREE.
  function automatic logic step_allowed(input logic [1:0] last, input logic [1:0] now);
    case (token_e'(last))
      TOKEN_FREE:    return now == 2'(TOKEN_LOADING);
      TOKEN_LOADING: return now == 2'(TOKEN_LOADED);
      TOKEN_LOADED:  return now == 2'(TOKEN_DECODING);
      default:       return now == 2'(TOKEN_FREE);
    endcase
  endfunction

  for (genvar half = 0; half < HALVES; half++) begin : g_state
    a_state_token :
    assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
                     !settled || half_state[2*half+:2] == 2'(token[half]))
    else
      $error(
          "app banks: half %0d in state %0d, expected %0d", half, half_state[2*half+:2], token[half]
      );

    a_state_step :
    assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
                     !(settled && half_state[2*half+:2] != $past(
        half_state[2*half+:2]
    )) || step_allowed(
        $past(half_state[2*half+:2]), half_state[2*half+:2]
    ))
    else
      $error(
          "app banks: half %0d moved from state %0d to %0d",
          half,
          $past(
              half_state[2*half+:2]
          ),
          half_state[2*half+:2]
      );
  end

endmodule

`undef SK_CHECKED_RESET
