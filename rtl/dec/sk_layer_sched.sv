// =============================================================================
// sk_layer_sched.sv : layer schedule, scoreboard and write sequencing
// =============================================================================
module sk_layer_sched
  import sk_pkg::*;
#(
    localparam int SEQ_W = 6,
    localparam int REL_W = 16,
    localparam int POW_W = 4,
    localparam int ODD_W = 4
) (
    input logic clk,
    input logic rst_n,

    // decode control
    input  logic              start,
    input  logic              stop,
    input  logic              stop_next,
    input  logic              job_bg,
    input  logic [ SET_W-1:0] job_set,
    input  logic [  ZC_W-1:0] job_zc,
    input  logic [ ROW_W-1:0] job_rows,
    input  logic [ITER_W-1:0] job_cap,
    input  logic [ REL_W-1:0] job_period,
    output logic              busy_out,

    // APP bank
    output logic             app_rd_en,
    output logic [COL_W-1:0] app_rd_col,

    // forward rotation (cycle t + 1)
    output logic            rot_valid,
    output logic [ZC_W-1:0] rot_shift,

    // old C2V rebuild of the next read (cycle t + 2)
    output logic             pre_valid,
    output logic [IDX_W-1:0] pre_pos,
    output logic             pre_first_iter,

    // check-node read stream (cycle t + 3)
    output logic             rd_valid,
    output logic             rd_first,
    output logic             rd_last,
    output logic [IDX_W-1:0] rd_pos,
    output logic [SEQ_W-1:0] rd_seq,

    // compressed C2V store, read at cycle t + 1
    output logic             c2v_rd_en,
    output logic [ROW_W-1:0] c2v_rd_row,
    input  logic             cnu_c2v_wr_valid,
    output logic             c2v_wr_en,
    output logic [ROW_W-1:0] c2v_wr_row,

    // offset side store, read every cycle at t + 1
    output logic  [EDGE_W-1:0] side_rd_edge,
    output logic               side_wr_en,
    output logic  [EDGE_W-1:0] side_wr_edge,
    output coef_t              side_wr_coef,

    // offset bank, two-cycle read
    output logic               ofs_rd_en,
    output logic  [ITER_W-1:0] ofs_rd_iter,
    output logic  [EDGE_W-1:0] ofs_rd_edge,
    input  coef_t              ofs_rd_data,

    // check-node write stream (cycle w - 3)
    output logic              wr_valid,
    output logic              wr_first,
    output logic              wr_last,
    output logic  [IDX_W-1:0] wr_pos,
    output logic  [SEQ_W-1:0] wr_seq,
    output coef_t             wr_coef,

    // APP bank write request (cycle w - 1)
    output logic             commit_next_valid,
    output logic [COL_W-1:0] commit_next_col,

    // write commit (cycle w)
    output logic              commit_valid,
    output logic [ COL_W-1:0] commit_col,
    output logic [  ZC_W-1:0] commit_shift,
    output logic [ ROW_W-1:0] commit_row,
    output logic [ITER_W-1:0] commit_iter
);
  import sk_sched_pkg::*;

  localparam int Q_W = ROW_W;

  // ===========================================================================
  // Schedule tables
  // ===========================================================================
  // Each lookup reads a copy of its table padded with zero entries to the full
  // range of the index, so no index can read past the end of a table.
  localparam int ROW_ENTRIES = 2 ** Q_W;
  localparam int SLOT_ENTRIES = 2 ** SLOT_W;

  typedef logic [ROW_ENTRIES-1:0][ROW_W-1:0] row_rows_t;
  typedef logic [ROW_ENTRIES-1:0][DEG_W-1:0] row_degrees_t;
  typedef logic [ROW_ENTRIES-1:0][SLOT_W-1:0] row_slots_t;
  typedef logic [SLOT_ENTRIES-1:0][COL_W-1:0] slot_columns_t;
  typedef logic [SLOT_ENTRIES-1:0][EDGE_W-1:0] slot_edges_t;
  typedef logic [SLOT_ENTRIES-1:0][IDX_W-1:0] slot_positions_t;
  typedef logic [SLOT_ENTRIES-1:0][ZC_W-1:0] edge_shifts_t;

  function automatic logic [ROW_W-1:0] order_row(input logic graph, input logic [Q_W-1:0] q);
    row_rows_t rows;
    rows = row_rows_t'(ROW_ORDER[graph]);
    return rows[q];
  endfunction

  function automatic logic [DEG_W-1:0] order_deg(input logic graph, input logic [Q_W-1:0] q);
    row_degrees_t degrees;
    degrees = row_degrees_t'(ROW_DEG[graph]);
    return degrees[order_row(graph, q)];
  endfunction

  function automatic logic [SLOT_W-1:0] order_base(input logic graph, input logic [Q_W-1:0] q);
    row_slots_t slots;
    slots = row_slots_t'(ROW_SLOT[graph]);
    return slots[order_row(graph, q)];
  endfunction

  function automatic logic [COL_W-1:0] slot_col(input logic graph, input logic [SLOT_W-1:0] slot);
    slot_columns_t columns;
    columns = slot_columns_t'(SLOT_COL[graph]);
    return columns[slot];
  endfunction

  function automatic logic [EDGE_W-1:0] slot_edge(input logic graph, input logic [SLOT_W-1:0] slot);
    slot_edges_t edges;
    edges = slot_edges_t'(SLOT_EDGE[graph]);
    return edges[slot];
  endfunction

  function automatic logic [IDX_W-1:0] slot_write_pos(input logic graph,
                                                      input logic [SLOT_W-1:0] slot);
    slot_positions_t positions;
    positions = slot_positions_t'(SLOT_WRITE_POS[graph]);
    return positions[slot];
  endfunction

  function automatic logic [ZC_W-1:0] edge_coef(
      input logic graph, input logic [SET_W-1:0] lifting_set, input logic [EDGE_W-1:0] edge_id);
    edge_shifts_t shifts;
    shifts = edge_shifts_t'(EDGE_SHIFT[graph][lifting_set]);
    return shifts[edge_id];
  endfunction

  // ===========================================================================
  // Shift coefficient modulo Zc
  // ===========================================================================
  // Zc = odd * 2^pow with pow the trailing zeros of Zc. The odd part is at
  // most 15, so the remainder of the high bits follows from a short chain of
  // conditional subtractions. For set 0 the split gives odd = 1 where the
  // lifting table has a = 2, with the same remainder. The chain is split over
  // two prefetch stages at step MOD_SPLIT. The prefetch is full six cycles
  // after start, ahead of the first read at T_START, so the extra stage moves
  // no read.
  localparam int REM_W = ZC_W + ODD_W;
  localparam int MOD_SPLIT = 4;

  function automatic logic [REM_W-1:0] coef_rem_high(
      input logic [ZC_W-1:0] value, input logic [POW_W-1:0] pow, input logic [ODD_W-1:0] odd);
    logic [REM_W-1:0] rem;
    logic [REM_W-1:0] step;
    rem = REM_W'(value >> pow);
    for (int k = ZC_W - 1; k >= MOD_SPLIT; k--) begin
      step = REM_W'(odd) << k;
      if (rem >= step) begin
        rem = rem - step;
      end
    end
    return rem;
  endfunction

  function automatic logic [ZC_W-1:0] coef_mod_low(
      input logic [REM_W-1:0] rem_high, input logic [ZC_W-1:0] value, input logic [POW_W-1:0] pow,
      input logic [ODD_W-1:0] odd);
    logic [ ZC_W-1:0] low_mask;
    logic [REM_W-1:0] rem;
    logic [REM_W-1:0] step;
    low_mask = ~({ZC_W{1'b1}} << pow);
    rem      = rem_high;
    for (int k = MOD_SPLIT - 1; k >= 0; k--) begin
      step = REM_W'(odd) << k;
      if (rem >= step) begin
        rem = rem - step;
      end
    end
    return (ZC_W'(rem) << pow) | (value & low_mask);
  endfunction

  // ===========================================================================
  // Job registers
  // ===========================================================================
  logic                running;
  logic                bg;
  logic [   SET_W-1:0] set;
  logic [    ZC_W-1:0] zc;
  logic [   POW_W-1:0] zc_pow;
  logic [   ODD_W-1:0] zc_odd;
  logic [NROW_MAX-1:0] active;
  logic [   REL_W-1:0] rel;
  logic [   POW_W-1:0] start_pow;

  always_comb begin
    start_pow = '0;
    for (int b = ZC_W - 1; b >= 0; b--) begin
      if (job_zc[b]) begin
        start_pow = POW_W'(b);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      rel     <= '0;
    end else if (start) begin
      running <= 1'b1;
      rel     <= REL_W'(1);
    end else begin
      rel <= rel + 1'b1;
      if (stop) begin
        running <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      bg     <= job_bg;
      set    <= job_set;
      zc     <= job_zc;
      zc_pow <= start_pow;
      zc_odd <= ODD_W'(job_zc >> start_pow);
      for (int q = 0; q < NROW_MAX; q++) begin
        active[q] <= (q < BG_ROWS[job_bg]) && (order_row(job_bg, Q_W'(q)) < job_rows);
      end
    end
  end

  // ===========================================================================
  // Schedule pointer
  // ===========================================================================
  logic              init;
  logic              advance;
  logic              ptr_valid;
  logic [   Q_W-1:0] ptr_q;
  logic [ DEG_W-1:0] ptr_pos;
  logic [ DEG_W-1:0] ptr_deg;
  logic [SLOT_W-1:0] ptr_base;
  logic [ITER_W-1:0] ptr_iter;
  logic              ptr_iter_first;
  logic [   Q_W-1:0] next_q;
  logic              next_wrap;
  logic [   Q_W-1:0] first_q;
  logic [   Q_W-1:0] scan_q;
  logic              scan_found;
  logic              ptr_row_end;

  // next active schedule position after ptr_q, or the first one on a wrap
  always_comb begin
    first_q    = '0;
    scan_q     = '0;
    scan_found = 1'b0;
    for (int q = NROW_MAX - 1; q >= 0; q--) begin
      if (active[q]) begin
        first_q = Q_W'(q);
        if (Q_W'(q) > ptr_q) begin
          scan_q     = Q_W'(q);
          scan_found = 1'b1;
        end
      end
    end
  end

  // The next position is registered. A row has at least three edges, so it
  // is settled before the pointer leaves the row.
  always_ff @(posedge clk) begin
    next_q    <= scan_found ? scan_q : first_q;
    next_wrap <= !scan_found;
  end

  assign ptr_row_end = (ptr_pos == ptr_deg - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init      <= 1'b0;
      ptr_valid <= 1'b0;
    end else begin
      init <= start;
      if (init) begin
        ptr_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (init) begin
      ptr_q          <= first_q;
      ptr_pos        <= '0;
      ptr_deg        <= order_deg(bg, first_q);
      ptr_base       <= order_base(bg, first_q);
      ptr_iter       <= ITER_W'(1);
      ptr_iter_first <= 1'b1;
    end else if (ptr_valid && advance) begin
      if (ptr_row_end) begin
        ptr_q          <= next_q;
        ptr_pos        <= '0;
        ptr_deg        <= order_deg(bg, next_q);
        ptr_base       <= order_base(bg, next_q);
        ptr_iter       <= ptr_iter + ITER_W'(next_wrap);
        ptr_iter_first <= next_wrap;
      end else begin
        ptr_pos        <= ptr_pos + 1'b1;
        ptr_iter_first <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Prefetch stages: table lookup, coefficient, two modulo steps
  // ===========================================================================
  typedef struct packed {
    logic [COL_W-1:0]  col;
    logic [EDGE_W-1:0] edge_id;
    logic [ROW_W-1:0]  row;
    logic [DEG_W-1:0]  pos;
    logic [DEG_W-1:0]  deg;
    logic [SLOT_W-1:0] base;
    logic [ITER_W-1:0] iter;
    logic              first;
    logic              last;
    logic              iter_first;
    logic              iter_last;
  } read_slot_t;

  logic                   look_valid;
  read_slot_t             look;
  logic                   coef_valid;
  read_slot_t             coef_slot;
  logic       [ ZC_W-1:0] coef;
  logic                   mod_valid;
  read_slot_t             mod_slot;
  logic       [ ZC_W-1:0] mod_coef;
  logic       [REM_W-1:0] mod_rem;
  logic                   head_valid;
  read_slot_t             head;
  logic       [ ZC_W-1:0] head_shift;
  logic                   issue;
  read_slot_t             ptr_slot;

  always_comb begin
    ptr_slot.col        = slot_col(bg, ptr_base + SLOT_W'(ptr_pos));
    ptr_slot.edge_id    = slot_edge(bg, ptr_base + SLOT_W'(ptr_pos));
    ptr_slot.row        = order_row(bg, ptr_q);
    ptr_slot.pos        = ptr_pos;
    ptr_slot.deg        = ptr_deg;
    ptr_slot.base       = ptr_base;
    ptr_slot.iter       = ptr_iter;
    ptr_slot.first      = (ptr_pos == '0);
    ptr_slot.last       = ptr_row_end;
    ptr_slot.iter_first = ptr_iter_first;
    ptr_slot.iter_last  = ptr_row_end && next_wrap;
  end

  assign advance = !head_valid || issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_valid <= 1'b0;
      coef_valid <= 1'b0;
      mod_valid  <= 1'b0;
      head_valid <= 1'b0;
    end else if (start || init) begin
      look_valid <= 1'b0;
      coef_valid <= 1'b0;
      mod_valid  <= 1'b0;
      head_valid <= 1'b0;
    end else if (advance) begin
      look_valid <= ptr_valid;
      coef_valid <= look_valid;
      mod_valid  <= coef_valid;
      head_valid <= mod_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      look       <= ptr_slot;
      coef_slot  <= look;
      coef       <= edge_coef(bg, set, look.edge_id);
      mod_slot   <= coef_slot;
      mod_coef   <= coef;
      mod_rem    <= coef_rem_high(coef, zc_pow, zc_odd);
      head       <= mod_slot;
      head_shift <= coef_mod_low(mod_rem, mod_coef, zc_pow, zc_odd);
    end
  end

  // ===========================================================================
  // Scoreboard and rotation registers
  // ===========================================================================
  localparam int COL_ENTRIES = 2 ** COL_W;

  typedef logic [COL_ENTRIES-1:0][ZC_W-1:0] column_rotations_t;

  logic              [   NCOL_MAX-1:0]           busy;
  logic              [   NCOL_MAX-1:0][ZC_W-1:0] rotation;
  logic              [COL_ENTRIES-1:0]           busy_lookup;
  column_rotations_t                             rotation_lookup;
  logic                                          iter_ok;
  logic                                          window_ok;
  logic                                          issue_run;
  logic                                          issue_drain;
  logic                                          row_open;
  logic              [      REL_W-1:0]           iter_start;
  logic              [      REL_W-1:0]           window_free;

  // reads go through copies padded to every column index
  assign busy_lookup = COL_ENTRIES'(busy);
  assign rotation_lookup = column_rotations_t'(rotation);

  assign iter_ok = !head.iter_first || (rel >= iter_start);
  assign window_ok = !head.last || (rel >= window_free);
  assign issue_run = running && head_valid && !busy_lookup[head.col] && (head.iter <= job_cap)
                     && iter_ok && window_ok;

  // After a stop the row that was being read is read to its end and its
  // writes are streamed with the commits masked, so the check nodes always
  // see whole rows. These reads ignore the scoreboard, whose bits are clear,
  // but keep the write window rule.
  assign issue_drain = !running && row_open && head_valid && window_ok;
  assign issue = issue_run || issue_drain;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      row_open <= 1'b0;
    end else if (issue) begin
      row_open <= !head.last;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
    end else if (start || stop) begin
      busy <= '0;
    end else begin
      for (int c = 0; c < NCOL_MAX; c++) begin
        if (issue_run && head.col == COL_W'(c)) begin
          busy[c] <= 1'b1;
        end else if (commit_valid && commit_col == COL_W'(c)) begin
          busy[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rotation <= '0;
    end else if (start) begin
      rotation <= '0;
    end else if (commit_valid) begin
      rotation[commit_col] <= commit_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      iter_start  <= REL_W'(T_START);
      window_free <= '0;
    end else if (issue) begin
      if (head.iter_first) begin
        iter_start <= iter_start + job_period;
      end
      if (head.last) begin
        window_free <= rel + REL_W'(head.deg);
      end
    end
  end

  // ===========================================================================
  // Read issue (cycle t)
  // ===========================================================================
  typedef struct packed {
    logic [COL_W-1:0]  col;
    logic [EDGE_W-1:0] edge_id;
    logic [ZC_W-1:0]   shift;
  } seq_entry_t;

  logic        [SEQ_W-1:0] seq;
  logic        [SEQ_W-1:0] row_seq;
  logic        [SEQ_W-1:0] first_seq;
  seq_entry_t              seq_file  [2**SEQ_W];
  logic signed [   ZC_W:0] rot_diff;

  assign app_rd_en  = issue_run;
  assign app_rd_col = head.col;
  assign first_seq  = head.first ? seq : row_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq <= '0;
    end else if (start) begin
      seq <= '0;
    end else if (issue) begin
      seq <= seq + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      seq_file[seq] <= '{col: head.col, edge_id: head.edge_id, shift: head_shift};
      if (head.first) begin
        row_seq <= seq;
      end
    end
  end

  // read rotation: (s - rotation of the stored column) mod Zc
  assign rot_diff = $signed({1'b0, head_shift}) - $signed({1'b0, rotation_lookup[head.col]});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rot_valid <= 1'b0;
    end else begin
      rot_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      rot_shift <= rot_diff[ZC_W] ? ZC_W'(rot_diff + $signed({1'b0, zc})) : ZC_W'(rot_diff);
    end
  end

  // ===========================================================================
  // Read stream delay (cycles t + 1 to t + 3)
  // ===========================================================================
  typedef struct packed {
    logic              first;
    logic              last;
    logic [IDX_W-1:0]  pos;
    logic [SEQ_W-1:0]  seq;
    logic              first_iter;
    logic [EDGE_W-1:0] edge_id;
    logic [ROW_W-1:0]  row;
  } read_tag_t;

  localparam int READ_DELAY = 3;

  logic      [READ_DELAY-1:0] tag_valid;
  read_tag_t                  tag       [READ_DELAY];
  read_tag_t                  issue_tag;

  always_comb begin
    issue_tag.first      = head.first;
    issue_tag.last       = head.last;
    issue_tag.pos        = IDX_W'(head.pos);
    issue_tag.seq        = seq;
    issue_tag.first_iter = (head.iter == ITER_W'(1));
    issue_tag.edge_id    = head.edge_id;
    issue_tag.row        = head.row;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= '0;
    end else begin
      tag_valid <= {tag_valid[READ_DELAY-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    tag[0] <= issue_tag;
    for (int d = 1; d < READ_DELAY; d++) begin
      tag[d] <= tag[d-1];
    end
  end

  // The old entry and the old C2V word are read at t + 1 and arrive with
  // pre_* at t + 2, a cycle ahead of the stream. C2V reads and writes each
  // come once a row, at least three cycles apart, so a write buffered behind
  // a read drains before the next write. A row is read again only after every
  // other active row, well after its own write at r_last + 2. An edge's entry
  // is written at w - 3, and the scoreboard holds the next read of its column
  // until w + 1.
  assign side_rd_edge   = tag[0].edge_id;
  assign c2v_rd_en      = tag_valid[0] && tag[0].first && !tag[0].first_iter;
  assign c2v_rd_row     = tag[0].row;

  assign pre_valid      = tag_valid[1];
  assign pre_pos        = tag[1].pos;
  assign pre_first_iter = tag[1].first_iter;

  assign rd_valid       = tag_valid[2];
  assign rd_first       = tag[2].first;
  assign rd_last        = tag[2].last;
  assign rd_pos         = tag[2].pos;
  assign rd_seq         = tag[2].seq;

  // The compressed word follows the row's last read by a fixed two cycles,
  // and rows are at least three reads apart, so one register holds the row.
  always_ff @(posedge clk) begin
    if (rd_valid && rd_last) begin
      c2v_wr_row <= tag[2].row;
    end
  end

  assign c2v_wr_en = cnu_c2v_wr_valid && running;

  // ===========================================================================
  // Write sequencer (cycle t_last + 2 + i)
  // ===========================================================================
  typedef struct packed {
    logic [SEQ_W-1:0]  seq0;
    logic [SLOT_W-1:0] base;
    logic [DEG_W-1:0]  deg;
    logic [ROW_W-1:0]  row;
    logic [ITER_W-1:0] iter;
    logic              iter_last;
  } row_record_t;

  logic                    row_record_valid;
  row_record_t             row_record;
  logic                    writer_active;
  row_record_t             writer_row;
  logic        [DEG_W-1:0] writer_index;
  logic                    writer_end;
  logic        [IDX_W-1:0] writer_pos;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_record_valid <= 1'b0;
    end else begin
      row_record_valid <= issue && head.last;
    end
  end

  always_ff @(posedge clk) begin
    if (issue && head.last) begin
      row_record.seq0      <= first_seq;
      row_record.base      <= head.base;
      row_record.deg       <= head.deg;
      row_record.row       <= head.row;
      row_record.iter      <= head.iter;
      row_record.iter_last <= head.iter_last;
    end
  end

  assign writer_end = (writer_index == writer_row.deg - 1'b1);
  assign writer_pos = slot_write_pos(bg, writer_row.base + SLOT_W'(writer_index));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writer_active <= 1'b0;
    end else if (row_record_valid) begin
      writer_active <= 1'b1;
    end else if (writer_end) begin
      writer_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (row_record_valid) begin
      writer_row   <= row_record;
      writer_index <= '0;
    end else if (writer_active) begin
      writer_index <= writer_index + 1'b1;
    end
  end

  // ===========================================================================
  // Write pipeline (cycles t_last + 3 + i to w)
  // ===========================================================================
  typedef struct packed {
    logic [IDX_W-1:0]  pos;
    logic [SEQ_W-1:0]  seq;
    logic              first;
    logic              last;
    logic [ROW_W-1:0]  row;
    logic [ITER_W-1:0] iter;
    logic              iter_last;
    logic [COL_W-1:0]  col;
    logic [EDGE_W-1:0] edge_id;
    logic [ZC_W-1:0]   shift;
  } write_tag_t;

  localparam int WRITE_STAGES = 6;

  logic       [WRITE_STAGES-1:0] write_stage_valid;
  write_tag_t                    write_stage       [WRITE_STAGES];
  write_tag_t                    writer_tag;
  seq_entry_t                    write_entry;

  always_comb begin
    writer_tag           = '0;
    writer_tag.pos       = writer_pos;
    writer_tag.seq       = writer_row.seq0 + SEQ_W'(writer_pos);
    writer_tag.first     = (writer_index == '0);
    writer_tag.last      = writer_end;
    writer_tag.row       = writer_row.row;
    writer_tag.iter      = writer_row.iter;
    writer_tag.iter_last = writer_row.iter_last && writer_end;
  end

  // stage 0 reads the slot file and issues the offset read
  assign write_entry = seq_file[write_stage[0].seq];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_stage_valid <= '0;
    end else begin
      write_stage_valid <= {write_stage_valid[WRITE_STAGES-2:0], writer_active};
    end
  end

  always_ff @(posedge clk) begin
    write_stage[0]         <= writer_tag;
    write_stage[1]         <= write_stage[0];
    write_stage[1].col     <= write_entry.col;
    write_stage[1].edge_id <= write_entry.edge_id;
    write_stage[1].shift   <= write_entry.shift;
    for (int s = 2; s < WRITE_STAGES; s++) begin
      write_stage[s] <= write_stage[s-1];
    end
  end

  assign ofs_rd_en = write_stage_valid[0] && running;
  assign ofs_rd_iter = write_stage[0].iter;
  assign ofs_rd_edge = write_entry.edge_id;

  // stage 2 is cycle w - 3
  assign wr_valid = write_stage_valid[2];
  assign wr_first = write_stage[2].first;
  assign wr_last = write_stage[2].last;
  assign wr_pos = write_stage[2].pos;
  assign wr_seq = write_stage[2].seq;
  assign wr_coef = ofs_rd_data;

  assign side_wr_en = write_stage_valid[2] && running;
  assign side_wr_edge = write_stage[2].edge_id;
  assign side_wr_coef = ofs_rd_data;

  // Stage 4 is cycle w - 1. Its request is dropped when the decode stops in
  // either cycle, so it repeats the commit of the next cycle exactly.
  assign commit_next_valid = write_stage_valid[4] && running && !stop && !stop_next;
  assign commit_next_col = write_stage[4].col;

  // stage 5 is cycle w; from the stop cycle on nothing commits
  assign commit_valid = write_stage_valid[5] && running && !stop;
  assign commit_col = write_stage[5].col;
  assign commit_shift = write_stage[5].shift;
  assign commit_row = write_stage[5].row;
  assign commit_iter = write_stage[5].iter;

  // ===========================================================================
  // Activity
  // ===========================================================================
  assign busy_out = running || row_open || row_record_valid || writer_active || (|tag_valid) || (|write_stage_valid);

endmodule
