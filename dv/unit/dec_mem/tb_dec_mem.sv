// =============================================================================
// tb_dec_mem.sv : APP half banks, C2V store and offset side store
// =============================================================================
module tb_dec_mem;
  import sk_pkg::*;

  localparam int CYCLE_LIMIT = 400_000;
  localparam int JOBS = 400;
  localparam int RESET_JOB = 200;
  localparam int C2V_OPS = 20_000;
  localparam int OFS_OPS = 20_000;
  localparam int HALF_W = HALF_LANES * APP_W;
  localparam int COL_BITS = LANES * APP_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic bank_rst_n = 1'b0;

  always #5 clk = ~clk;

  int errors = 0;
  int checks = 0;
  int cycle = 0;

  // ---------------------------------------------------------------------------
  // APP half banks
  // ---------------------------------------------------------------------------
  sk_app_load_if load ();

  logic                    dec_acquire;
  sides_t                  dec_sides;
  bank_index_t             dec_index;
  logic                    dec_release;
  logic                    dec_rd_en;
  logic        [COL_W-1:0] dec_rd_col;
  app_t        [LANES-1:0] dec_rd_data;
  sides_t                  dec_wr_next_en;
  logic        [COL_W-1:0] dec_wr_next_col;
  app_t        [LANES-1:0] dec_wr_data;

  sk_app_banks u_banks (
      .clk            (clk),
      .rst_n          (bank_rst_n),
      .load           (load.banks),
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

  // ---------------------------------------------------------------------------
  // C2V store
  // ---------------------------------------------------------------------------
  logic                  c2v_rd_en;
  logic      [ROW_W-1:0] c2v_rd_row;
  c2v_word_t [LANES-1:0] c2v_rd_word;
  logic                  c2v_wr_en;
  logic      [ROW_W-1:0] c2v_wr_row;
  c2v_word_t [LANES-1:0] c2v_wr_word;

  sk_c2v_store u_c2v (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (c2v_rd_en),
      .rd_row (c2v_rd_row),
      .rd_word(c2v_rd_word),
      .wr_en  (c2v_wr_en),
      .wr_row (c2v_wr_row),
      .wr_word(c2v_wr_word)
  );

  // ---------------------------------------------------------------------------
  // Offset side store
  // ---------------------------------------------------------------------------
  logic  [EDGE_W-1:0] ofs_rd_edge;
  coef_t              ofs_rd_coef;
  logic               ofs_wr_en;
  logic  [EDGE_W-1:0] ofs_wr_edge;
  coef_t              ofs_wr_coef;

  sk_ofs_side_store u_ofs (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_edge(ofs_rd_edge),
      .rd_coef(ofs_rd_coef),
      .wr_en  (ofs_wr_en),
      .wr_edge(ofs_wr_edge),
      .wr_coef(ofs_wr_coef)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [COL_BITS-1:0] random_column();
    logic [COL_BITS-1:0] value;
    for (int i = 0; i < COL_BITS; i += 32) value[i+:32] = $urandom;
    return value;
  endfunction

  function automatic c2v_word_t [LANES-1:0] random_words();
    c2v_word_t [LANES-1:0] value;
    for (int lane = 0; lane < LANES; lane++) value[lane] = c2v_word_t'({$urandom, $urandom});
    return value;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors < 20) $error("cycle %0d: %s", cycle, what);
  endtask

  // ---------------------------------------------------------------------------
  // APP half bank reference
  // ---------------------------------------------------------------------------
  // Jobs are claimed in order, loaded one at a time and decoded alone or two
  // half jobs together, with random gaps on every side. The reference holds
  // the state of each half bank and its words.
  typedef enum int {
    REF_FREE,
    REF_LOADING,
    REF_LOADED,
    REF_DECODING
  } ref_state_e;

  typedef enum int {
    JOB_NONE,
    JOB_HALF,
    JOB_FULL
  } job_kind_e;

  job_kind_e                  job_kind               [ JOBS];
  sides_t                     job_sides              [ JOBS];
  bank_index_t                job_index              [ JOBS];
  int                         job_grant_cycle        [ JOBS];

  ref_state_e                 ref_state              [SIDES] [BANKS_PER_SIDE];
  bit                         ref_full               [SIDES] [BANKS_PER_SIDE];
  bit                         ref_waiting            [SIDES] [BANKS_PER_SIDE];
  logic        [  HALF_W-1:0] ref_mem                [SIDES] [BANKS_PER_SIDE] [NCOL_MAX];
  bit                         ref_prev_half;
  int                         ref_prev_side;
  int                         ref_prev_index;

  // driver state
  int                         claim_job;
  bit                         claim_active;
  bit                         claim_at_done;
  int                         claim_delay;
  int                         load_q                 [    $];
  int                         load_col;
  int                         done_wait;
  int                         load_earliest;
  int                         ready_q                [    $];
  bit                         dec_busy;
  int                         dec_left;
  bit                         dec_drop;
  sides_t                     dec_held;
  bank_index_t                dec_held_index;
  bit                         pend_valid;
  sides_t                     pend_sides;
  int                         pend_col;
  bit                         exp_read_valid;
  logic        [COL_BITS-1:0] exp_read;
  int                         reset_left;
  bit                         reset_done;

  // cover counts
  int                         cov_full;
  int                         cov_half_opposite;
  int                         cov_half_lower;
  int                         cov_half_upper;
  int                         cov_none_break;
  int                         cov_room_wait;
  int                         cov_full_wait;
  int                         cov_load_behind;
  int                         cov_grant_at_done;
  int                         cov_pair;
  int                         cov_upper_alone;
  int                         cov_acquire_at_release;
  int                         cov_drop;
  int                         cov_unheld_write;
  int                         cov_done_with_last;
  int                         cov_reset_claim;

  function automatic bit ref_held(int side, int index);
    return ref_state[side][index] == REF_LOADING || ref_state[side][index] == REF_LOADED;
  endfunction

  function automatic int ref_jobs_held();
    int count = 0;
    for (int index = 0; index < BANKS_PER_SIDE; index++) begin
      if (ref_held(SIDE_LOWER, index)) count++;
      if (ref_held(SIDE_UPPER, index) && !ref_full[SIDE_UPPER][index]) count++;
    end
    return count;
  endfunction

  function automatic bit ref_side_free(int side);
    return ref_state[side][0] == REF_FREE || ref_state[side][1] == REF_FREE;
  endfunction

  // the claim rule: whether the claim can be granted now, and its sides
  function automatic void ref_claim(input job_kind_e kind, output bit fits, output sides_t sides);
    bit room;
    room  = ref_jobs_held() < 2;
    fits  = 1'b1;
    sides = SIDES_NONE;
    if (kind == JOB_FULL) begin
      sides = SIDES_FULL;
      fits  = room && ref_side_free(SIDE_LOWER) && ref_side_free(SIDE_UPPER);
    end else if (kind == JOB_HALF) begin
      int side;
      if (ref_prev_half && ref_held(ref_prev_side, ref_prev_index)) side = 1 - ref_prev_side;
      else if (ref_side_free(SIDE_LOWER)) side = SIDE_LOWER;
      else side = SIDE_UPPER;
      sides = sides_t'(1 << side);
      fits  = room && ref_side_free(side);
    end
  endfunction

  function automatic claim_need_e need_of(job_kind_e kind);
    case (kind)
      JOB_HALF: return NEED_HALF;
      JOB_FULL: return NEED_FULL;
      default:  return NEED_NONE;
    endcase
  endfunction

  function automatic bit ref_all_free();
    for (int side = 0; side < SIDES; side++) begin
      for (int index = 0; index < BANKS_PER_SIDE; index++) begin
        if (ref_state[side][index] != REF_FREE) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic ref_reset();
    for (int side = 0; side < SIDES; side++) begin
      for (int index = 0; index < BANKS_PER_SIDE; index++) begin
        ref_state[side][index]   = REF_FREE;
        ref_full[side][index]    = 1'b0;
        ref_waiting[side][index] = 1'b0;
      end
    end
    ref_prev_half  = 1'b0;
    ref_prev_side  = 0;
    ref_prev_index = 0;
    claim_active   = 1'b0;
    claim_at_done  = 1'b0;
    claim_delay    = 0;
    load_q.delete();
    ready_q.delete();
    load_col       = 0;
    done_wait      = -1;
    dec_busy       = 1'b0;
    pend_valid     = 1'b0;
    exp_read_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // APP half bank cycle
  // ---------------------------------------------------------------------------
  task automatic bank_step();
    bit          release_now;
    bit          acquire_now;
    bit          load_now;
    sides_t      acquire_sides;
    bank_index_t acquire_index;
    bit          fits;
    sides_t      expect_sides;
    bit          granted;
    bit          loading_busy;
    ref_state_e  pre_state     [SIDES][BANKS_PER_SIDE];
    int          jobs_before;
    int          head;
    int          acquire_odds;

    @(negedge clk);
    cycle++;

    // read data of the last edge
    if (exp_read_valid) begin
      checks++;
      for (int side = 0; side < SIDES; side++) begin
        if (dec_rd_data[side*HALF_LANES+:HALF_LANES] !== exp_read[side*HALF_W+:HALF_W]) begin
          fail($sformatf(
               "app banks: read data of side %0d is %h, expected %h",
               side,
               dec_rd_data[side*HALF_LANES+:HALF_LANES],
               exp_read[side*HALF_W+:HALF_W]
               ));
        end
      end
    end
    exp_read_valid = 1'b0;

    // reset
    if (reset_left > 0) begin
      bank_rst_n = 1'b0;
      reset_left--;
    end else begin
      bank_rst_n = 1'b1;
    end

    // idle values
    load.claim_valid = 1'b0;
    load.claim_need  = claim_need_e'($urandom_range(0, 2));
    load.valid       = 1'b0;
    load.col         = COL_W'($urandom_range(0, NCOL_MAX - 1));
    load.data        = random_column();
    load.done        = 1'b0;
    dec_acquire      = 1'b0;
    dec_sides        = sides_t'($urandom);
    dec_index        = bank_index_t'($urandom);
    dec_release      = 1'b0;
    dec_rd_en        = 1'b0;
    dec_rd_col       = COL_W'($urandom_range(0, NCOL_MAX - 1));
    dec_wr_next_en   = SIDES_NONE;
    dec_wr_next_col  = COL_W'($urandom_range(0, NCOL_MAX - 1));
    dec_wr_data      = random_column();
    release_now      = 1'b0;
    acquire_now      = 1'b0;
    load_now         = 1'b0;
    acquire_sides    = SIDES_NONE;
    acquire_index    = '0;

    // decoder first, so that a job loaded in this cycle is acquired in the next
    if (bank_rst_n && dec_busy) begin
      if (dec_left == 0) begin
        dec_release = 1'b1;
        release_now = 1'b1;
      end else begin
        dec_left--;
        if (!dec_drop && $urandom_range(0, 1) != 0) begin
          dec_rd_en = 1'b1;
          exp_read_valid = 1'b1;
          for (int side = 0; side < SIDES; side++) begin
            exp_read[side*HALF_W+:HALF_W] = '0;
            for (int index = 0; index < BANKS_PER_SIDE; index++) begin
              if (ref_state[side][index] == REF_DECODING) begin
                exp_read[side*HALF_W+:HALF_W] = ref_mem[side][index][dec_rd_col];
              end
            end
          end
        end
        if (!dec_drop && $urandom_range(0, 1) != 0) begin
          dec_wr_next_en = dec_held & sides_t'($urandom);
          if ($urandom_range(0, 7) == 0 && dec_held != SIDES_FULL) begin
            dec_wr_next_en |= ~dec_held;
            cov_unheld_write++;
          end
        end
      end
    end
    // a lone half job is often left waiting, so that pairs form
    if (ready_q.size() == 1 && job_kind[ready_q[0]] == JOB_HALF) acquire_odds = 40;
    else acquire_odds = 2;
    if (bank_rst_n && (!dec_busy || release_now) && ready_q.size() > 0 && $urandom_range(
            1, acquire_odds
        ) == 1) begin
      int first;
      first         = ready_q.pop_front();
      acquire_now   = 1'b1;
      acquire_sides = job_sides[first];
      acquire_index = job_index[first];
      if (ready_q.size() > 0 && job_kind[first] == JOB_HALF && job_kind[ready_q[0]] == JOB_HALF
          && job_sides[ready_q[0]] != job_sides[first] && $urandom_range(
              0, 3
          ) != 0) begin
        int second;
        second = ready_q.pop_front();
        acquire_sides |= job_sides[second];
        acquire_index |= job_index[second];
        cov_pair++;
      end else if (acquire_sides == SIDES_UPPER) begin
        cov_upper_alone++;
      end
      if (release_now) cov_acquire_at_release++;
      dec_acquire    = 1'b1;
      dec_sides      = acquire_sides;
      dec_index      = acquire_index;
      dec_held       = acquire_sides;
      dec_held_index = acquire_index;
      dec_drop       = $urandom_range(0, 9) == 0;
      dec_left       = dec_drop ? 0 : $urandom_range(5, 160);
      if (dec_drop) cov_drop++;
      for (int side = 0; side < SIDES; side++) begin
        if (acquire_sides[side]) begin
          automatic ref_state_e held = ref_state[side][acquire_index[side]];
          if (held != REF_LOADED) begin
            fail($sformatf(
                 "testbench: acquire of side %0d half %0d in state %s",
                 side,
                 acquire_index[side],
                 held.name()
                 ));
          end
        end
      end
    end
    if (release_now && !acquire_now) dec_busy = 1'b0;
    if (acquire_now) dec_busy = 1'b1;

    // columns of the oldest granted job, then its done
    if (bank_rst_n && load_q.size() > 0) begin
      head = load_q[0];
      if (load_col < NCOL_MAX && cycle >= load_earliest && cycle > job_grant_cycle[head]) begin
        if ($urandom_range(0, 3) != 0) begin
          load.valid = 1'b1;
          load.col   = COL_W'(load_col);
          load_col++;
          load_now = 1'b1;
          if (load_col == NCOL_MAX) begin
            done_wait = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 3);
            if (done_wait == 0) cov_done_with_last++;
          end
        end
      end else if (load_col == NCOL_MAX) begin
        done_wait--;
      end
      if (load_col == NCOL_MAX && done_wait == 0) begin
        load.done = 1'b1;
        void'(load_q.pop_front());
        ready_q.push_back(head);
        load_col      = 0;
        done_wait     = -1;
        load_earliest = cycle + 1;
      end
    end

    // claims, held until ready, and always raised during reset; some wait
    // for a done so that the grant meets it
    if (!bank_rst_n) begin
      load.claim_valid = 1'b1;
    end else if (!claim_active && claim_job < JOBS) begin
      if (claim_delay > 0) begin
        claim_delay--;
      end else if (claim_at_done && load_q.size() > 0 && !load.done) begin
        claim_active = 1'b0;
      end else begin
        claim_active = 1'b1;
      end
    end
    if (claim_active) begin
      load.claim_valid = 1'b1;
      load.claim_need  = need_of(job_kind[claim_job]);
    end

    // claim outputs settle before the edge
    #1;
    granted = 1'b0;
    if (load.claim_valid) begin
      ref_claim(bank_rst_n ? job_kind[claim_job] : JOB_FULL, fits, expect_sides);
      fits = fits && bank_rst_n;
      checks++;
      if (load.claim_ready !== fits) begin
        fail($sformatf(
             "app banks: claim_ready %b for %s, expected %b",
             load.claim_ready,
             load.claim_need.name(),
             fits
             ));
      end
      granted = bank_rst_n && fits;
      if (granted && load.claim_sides !== expect_sides) begin
        fail($sformatf("app banks: claim_sides %b, expected %b", load.claim_sides, expect_sides));
      end
      if (granted) begin
        for (int side = 0; side < SIDES; side++) begin
          if (expect_sides[side] && ref_state[side][load.claim_index[side]] != REF_FREE) begin
            fail($sformatf(
                 "app banks: claim_index %b names a half that is not free", load.claim_index));
          end
        end
      end
      if (!fits && bank_rst_n) begin
        if (ref_jobs_held() >= 2) cov_room_wait++;
        else if (job_kind[claim_job] == JOB_FULL) cov_full_wait++;
      end
    end

    // reference update: words first, from the state before the edge
    pre_state    = ref_state;
    loading_busy = 1'b0;
    for (int side = 0; side < SIDES; side++) begin
      for (int index = 0; index < BANKS_PER_SIDE; index++) begin
        if (pre_state[side][index] == REF_LOADING && !ref_waiting[side][index]) begin
          loading_busy = 1'b1;
        end
      end
    end
    if (!bank_rst_n) begin
      if (load.claim_valid) cov_reset_claim++;
      ref_reset();
      return;
    end
    if (pend_valid) begin
      for (int side = 0; side < SIDES; side++) begin
        for (int index = 0; index < BANKS_PER_SIDE; index++) begin
          if (pend_sides[side] && pre_state[side][index] == REF_DECODING) begin
            ref_mem[side][index][pend_col] = dec_wr_data[side*HALF_LANES+:HALF_LANES];
          end
        end
      end
    end
    pend_valid = dec_wr_next_en != SIDES_NONE;
    pend_sides = dec_wr_next_en;
    pend_col   = dec_wr_next_col;
    if (load_now) begin
      sides_t taken;
      taken = SIDES_NONE;
      for (int side = 0; side < SIDES; side++) begin
        for (int index = 0; index < BANKS_PER_SIDE; index++) begin
          if (pre_state[side][index] == REF_LOADING && !ref_waiting[side][index]) begin
            ref_mem[side][index][load.col] = (side == SIDE_UPPER && ref_full[side][index]) ?
                load.data[HALF_LANES+:HALF_LANES] : load.data[0+:HALF_LANES];
            taken[side] = 1'b1;
            if (job_index[head][side] != 1'(index)) fail("testbench: column for another job");
          end
        end
      end
      if (taken != job_sides[head]) fail("testbench: column sides differ from the loading job");
    end

    // state changes
    for (int side = 0; side < SIDES; side++) begin
      for (int index = 0; index < BANKS_PER_SIDE; index++) begin
        case (pre_state[side][index])
          REF_LOADING: begin
            if (load.done) begin
              if (ref_waiting[side][index]) ref_waiting[side][index] = 1'b0;
              else ref_state[side][index] = REF_LOADED;
            end
          end
          REF_LOADED: begin
            if (dec_acquire && dec_sides[side] && dec_index[side] == 1'(index)) begin
              ref_state[side][index] = REF_DECODING;
            end
          end
          REF_DECODING: begin
            if (dec_release) ref_state[side][index] = REF_FREE;
          end
          default: ;
        endcase
      end
    end

    if (granted) begin
      job_kind_e kind;
      kind        = job_kind[claim_job];
      jobs_before = ref_jobs_held();
      if (kind == JOB_FULL) cov_full++;
      if (kind == JOB_HALF) begin
        if (ref_prev_half && ref_held(ref_prev_side, ref_prev_index)) cov_half_opposite++;
        else if (expect_sides == SIDES_LOWER) cov_half_lower++;
        else cov_half_upper++;
        if (claim_job >= 2 && job_kind[claim_job-1] == JOB_NONE
            && job_kind[claim_job-2] == JOB_HALF) begin
          automatic int earlier = claim_job - 2;
          automatic int side = job_sides[earlier][SIDE_UPPER];
          if (ref_held(side, job_index[earlier][side])) cov_none_break++;
        end
      end
      if (kind != JOB_NONE) begin
        for (int side = 0; side < SIDES; side++) begin
          if (expect_sides[side]) begin
            automatic int index = load.claim_index[side];
            ref_state[side][index]   = REF_LOADING;
            ref_full[side][index]    = kind == JOB_FULL;
            ref_waiting[side][index] = loading_busy && !load.done;
          end
        end
        if (loading_busy && !load.done) cov_load_behind++;
        if (loading_busy && load.done) cov_grant_at_done++;
        job_sides[claim_job]       = expect_sides;
        job_index[claim_job]       = load.claim_index & expect_sides;
        job_grant_cycle[claim_job] = cycle;
        load_q.push_back(claim_job);
      end
      ref_prev_half  = kind == JOB_HALF;
      ref_prev_side  = expect_sides[SIDE_UPPER];
      ref_prev_index = load.claim_index[expect_sides[SIDE_UPPER]];
      claim_job++;
      claim_active  = 1'b0;
      claim_delay   = ($urandom_range(0, 1) != 0) ? 0 : $urandom_range(1, 40);
      claim_at_done = $urandom_range(0, 3) == 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // APP half bank sequence
  // ---------------------------------------------------------------------------
  task automatic run_banks();
    int kind_draw;
    for (int job = 0; job < JOBS; job++) begin
      kind_draw = $urandom_range(0, 99);
      if (kind_draw < 15) job_kind[job] = JOB_NONE;
      else if (kind_draw < 70) job_kind[job] = JOB_HALF;
      else job_kind[job] = JOB_FULL;
      job_grant_cycle[job] = 0;
    end
    ref_reset();
    claim_job     = 0;
    load_earliest = 0;
    reset_done    = 1'b0;
    reset_left    = 4;

    while (claim_job < JOBS || load_q.size() > 0 || ready_q.size() > 0 || dec_busy || claim_active)
    begin
      // reset in mid-traffic, with a claim raised in the first cycle after it
      if (!reset_done && claim_job >= RESET_JOB && dec_busy && load_q.size() > 0) begin
        reset_done = 1'b1;
        reset_left = 3;
      end
      bank_step();
    end
    repeat (3) bank_step();

    if (!ref_all_free()) fail("testbench: half banks still held at the end");

    $display("tb_dec_mem: claims full %0d, half opposite %0d, half lower %0d, half upper %0d",
             cov_full, cov_half_opposite, cov_half_lower, cov_half_upper);
    $display("tb_dec_mem: half after none %0d, wait for room %0d, full waits for halves %0d",
             cov_none_break, cov_room_wait, cov_full_wait);
    $display("tb_dec_mem: load behind load %0d, grant at done %0d, done with last column %0d",
             cov_load_behind, cov_grant_at_done, cov_done_with_last);
    $display("tb_dec_mem: pairs %0d, upper alone %0d, acquire at release %0d, dropped %0d",
             cov_pair, cov_upper_alone, cov_acquire_at_release, cov_drop);
    $display("tb_dec_mem: unheld side writes %0d, claims in reset %0d", cov_unheld_write,
             cov_reset_claim);
    if (cov_full == 0 || cov_half_opposite == 0 || cov_half_lower == 0 || cov_half_upper == 0
        || cov_none_break == 0 || cov_room_wait == 0 || cov_full_wait == 0 || cov_load_behind == 0
        || cov_grant_at_done == 0 || cov_done_with_last == 0 || cov_pair == 0
        || cov_upper_alone == 0 || cov_acquire_at_release == 0 || cov_drop == 0
        || cov_unheld_write == 0 || cov_reset_claim == 0) begin
      fail("testbench: a half bank case was not reached");
    end
  endtask

  // ---------------------------------------------------------------------------
  // C2V store sequence
  // ---------------------------------------------------------------------------
  // A write that meets a read fills the buffer, which drains in the next cycle
  // without a read; the next write waits for that.
  c2v_word_t [LANES-1:0] ref_c2v          [NROW_MAX];
  bit                    ref_c2v_written  [NROW_MAX];
  bit                    c2v_expect_known;
  c2v_word_t [LANES-1:0] c2v_expect;
  bit                    c2v_expect_valid;
  bit                    c2v_buffer_full;
  logic      [ROW_W-1:0] last_c2v_row;

  task automatic run_c2v();
    for (int row = 0; row < NROW_MAX; row++) ref_c2v_written[row] = 1'b0;
    c2v_expect_valid = 1'b0;
    c2v_buffer_full  = 1'b0;
    last_c2v_row     = '0;
    for (int op = 0; op < C2V_OPS; op++) begin
      @(negedge clk);
      if (c2v_expect_valid && c2v_expect_known) begin
        checks++;
        if (c2v_rd_word !== c2v_expect) fail("c2v store: read word differs");
      end
      c2v_rd_en   = $urandom_range(0, 2) == 0;
      c2v_rd_row  = ROW_W'($urandom_range(0, NROW_MAX - 1));
      c2v_wr_en   = !c2v_buffer_full && $urandom_range(0, 2) == 0;
      c2v_wr_row  = ROW_W'($urandom_range(0, NROW_MAX - 1));
      c2v_wr_word = random_words();
      // reads often target a recent write, to hit the buffer
      if (c2v_rd_en && $urandom_range(0, 1) != 0) c2v_rd_row = last_c2v_row;
      if (c2v_rd_en) begin
        c2v_expect       = ref_c2v[c2v_rd_row];
        c2v_expect_known = ref_c2v_written[c2v_rd_row];
        c2v_expect_valid = 1'b1;
      end
      if (c2v_wr_en) begin
        ref_c2v[c2v_wr_row]         = c2v_wr_word;
        ref_c2v_written[c2v_wr_row] = 1'b1;
        last_c2v_row                = c2v_wr_row;
      end
      c2v_buffer_full = c2v_wr_en && c2v_rd_en || c2v_buffer_full && c2v_rd_en;
    end
    @(negedge clk);
    c2v_rd_en = 1'b0;
    c2v_wr_en = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Offset side store sequence
  // ---------------------------------------------------------------------------
  coef_t ref_coef[EDGES_BG1];
  bit ref_coef_written[EDGES_BG1];

  // A quarter of the reads take the edge written in the cycle before, as the
  // scheduler's read of an edge can follow its previous visit's write.
  task automatic run_ofs();
    coef_t              expect_coef;
    bit                 expect_coef_valid;
    bit                 expect_coef_known;
    logic  [EDGE_W-1:0] last_wr_edge;
    bit                 last_wr_en;
    expect_coef_valid = 1'b0;
    last_wr_en        = 1'b0;
    last_wr_edge      = '0;
    for (int edge_id = 0; edge_id < EDGES_BG1; edge_id++) ref_coef_written[edge_id] = 1'b0;
    for (int op = 0; op < OFS_OPS; op++) begin
      @(negedge clk);
      if (expect_coef_valid && expect_coef_known) begin
        checks++;
        if (ofs_rd_coef !== expect_coef) fail("offset side store: read entry differs");
      end
      ofs_rd_edge = (last_wr_en && $urandom_range(0, 3) == 0) ? last_wr_edge :
          EDGE_W'($urandom_range(0, EDGES_BG1 - 1));
      ofs_wr_en = 1'($urandom_range(0, 1));
      ofs_wr_edge = $urandom_range(0, 3) == 0 ? ofs_rd_edge :
          EDGE_W'($urandom_range(0, EDGES_BG1 - 1));
      ofs_wr_coef = coef_t'($urandom);
      expect_coef = ref_coef[ofs_rd_edge];
      expect_coef_known = ref_coef_written[ofs_rd_edge];
      expect_coef_valid = 1'b1;
      if (ofs_wr_en) begin
        ref_coef[ofs_wr_edge]         = ofs_wr_coef;
        ref_coef_written[ofs_wr_edge] = 1'b1;
      end
      last_wr_en   = ofs_wr_en;
      last_wr_edge = ofs_wr_edge;
    end
    @(negedge clk);
    ofs_wr_en = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    c2v_rd_en   = 1'b0;
    c2v_wr_en   = 1'b0;
    ofs_wr_en   = 1'b0;
    ofs_rd_edge = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    fork
      run_banks();
      run_c2v();
      run_ofs();
    join
    $display("tb_dec_mem: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $error("tb_dec_mem: watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
