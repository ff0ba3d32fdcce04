// =============================================================================
// sk_rr_corner.sv : bit deinterleave corner turn into store rows
// =============================================================================
module sk_rr_corner
  import sk_pkg::*;
#(
    parameter  int STORE_DEPTH  = E_MAX / LLR_PER_BEAT,
    localparam int STORE_ADDR_W = $clog2(STORE_DEPTH),
    localparam int LANE_N       = LLR_PER_BEAT
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                clear,
    input  logic [       3:0]                   qm,
    input  logic [   E_W-1:0]                   row_len,
    input  logic                                in_valid,
    input  ch_t  [LANE_N-1:0]                   in_data,
    input  logic                                in_end,
    output logic                                wr_valid,
    output logic [LANE_N-1:0]                   wr_en,
    output logic [LANE_N-1:0][STORE_ADDR_W-1:0] wr_addr,
    output ch_t  [LANE_N-1:0]                   wr_data,
    output logic                                busy
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int QM_OPTIONS = 5;
  localparam int ROWS = 8;
  localparam int ROW_SEL_W = 3;
  localparam int GROUP_W = E_W - 5;

  localparam int QM_VALUE[QM_OPTIONS] = '{1, 2, 4, 6, 8};

  // stream value r of a group of qm beats lands in row r mod qm, column r div qm
  function automatic int source_beat(input int qm_value, input int row, input int column);
    return (column * qm_value + row) / LANE_N;
  endfunction

  function automatic int source_byte(input int qm_value, input int row, input int column);
    return (column * qm_value + row) % LANE_N;
  endfunction

  // ---------------------------------------------------------------------------
  // Modulation option
  // ---------------------------------------------------------------------------
  logic [2:0] option;
  logic [2:0] last_row;

  always_comb begin
    case (qm)
      4'd1:    option = 3'd0;
      4'd2:    option = 3'd1;
      4'd4:    option = 3'd2;
      4'd6:    option = 3'd3;
      default: option = 3'd4;
    endcase
  end

  assign last_row = ROW_SEL_W'(qm - 4'd1);

  // ---------------------------------------------------------------------------
  // Fill side
  // ---------------------------------------------------------------------------
  ch_t                matrix     [2][ROWS][LANE_N];
  logic               fill_buf;
  logic [        2:0] group_beat;
  logic [GROUP_W-1:0] fill_group;
  logic               group_done;

  assign group_done = in_valid && ((group_beat == last_row) || in_end);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fill_buf   <= 1'b0;
      group_beat <= '0;
      fill_group <= '0;
    end else if (in_valid) begin
      if (group_done) begin
        fill_buf   <= !fill_buf;
        group_beat <= '0;
        fill_group <= fill_group + GROUP_W'(1);
      end else begin
        group_beat <= group_beat + 3'd1;
      end
    end
  end

  logic [2:0] cell_beat[ROWS][LANE_N];
  ch_t        cell_data[ROWS][LANE_N];

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar column = 0; column < LANE_N; column++) begin : g_cell
      always_comb begin
        cell_beat[row][column] = 3'd7;
        cell_data[row][column] = in_data[0];
        for (int opt = 0; opt < QM_OPTIONS; opt++) begin
          if (option == 3'(opt)) begin
            cell_beat[row][column] = 3'(source_beat(QM_VALUE[opt], row, column));
            cell_data[row][column] = in_data[source_byte(QM_VALUE[opt], row, column)];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS; row++) begin
      for (int column = 0; column < LANE_N; column++) begin
        if (in_valid && (cell_beat[row][column] == group_beat) && (ROW_SEL_W'(row) <= last_row)) begin
          matrix[fill_buf][row][column] <= cell_data[row][column];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row bases
  // ---------------------------------------------------------------------------
  logic [E_W-1:0] row_base[ROWS];

  always_ff @(posedge clk) begin
    for (int row = 0; row < ROWS; row++) begin
      row_base[row] <= E_W'(row * row_len);
    end
  end

  // ---------------------------------------------------------------------------
  // Emission, one store row a cycle
  // ---------------------------------------------------------------------------
  logic               emit_active;
  logic               emit_buf;
  logic [        2:0] emit_row;
  logic [GROUP_W-1:0] emit_group;
  logic               queued_valid;
  logic               queued_buf;
  logic [GROUP_W-1:0] queued_group;
  logic               emit_last;

  assign emit_last = emit_active && (emit_row == last_row);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      emit_active  <= 1'b0;
      emit_buf     <= 1'b0;
      emit_row     <= '0;
      emit_group   <= '0;
      queued_valid <= 1'b0;
      queued_buf   <= 1'b0;
      queued_group <= '0;
    end else begin
      // a short final group can complete while the previous group still emits
      if (group_done && emit_active && !emit_last) begin
        queued_valid <= 1'b1;
        queued_buf   <= fill_buf;
        queued_group <= fill_group;
      end

      if (!emit_active || emit_last) begin
        if (queued_valid) begin
          emit_active  <= 1'b1;
          emit_buf     <= queued_buf;
          emit_row     <= '0;
          emit_group   <= queued_group;
          queued_valid <= 1'b0;
        end else if (group_done) begin
          emit_active <= 1'b1;
          emit_buf    <= fill_buf;
          emit_row    <= '0;
          emit_group  <= fill_group;
        end else begin
          emit_active <= 1'b0;
        end
      end else begin
        emit_row <= emit_row + 3'd1;
      end
    end
  end

  assign busy = emit_active || queued_valid;

  // ---------------------------------------------------------------------------
  // Bank write port
  // ---------------------------------------------------------------------------
  logic [E_W-1:0] emit_start;
  logic [E_W-1:0] group_first;

  assign group_first = {emit_group, 5'd0};
  assign emit_start  = row_base[emit_row] + group_first;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_valid <= 1'b0;
      wr_en    <= '0;
    end else begin
      wr_valid <= emit_active;
      for (int bank = 0; bank < LANE_N; bank++) begin
        logic [    4:0] column;
        logic [E_W-1:0] index;
        column = 5'(bank) - emit_start[4:0];
        index  = group_first + E_W'(column);
        wr_en[bank] <= emit_active && (index < row_len);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < LANE_N; bank++) begin
      logic [4:0] column;
      column = 5'(bank) - emit_start[4:0];
      wr_data[bank] <= matrix[emit_buf][emit_row][column];
      wr_addr[bank] <= STORE_ADDR_W'(emit_start[E_W-1:5]) + STORE_ADDR_W'(5'(bank) < emit_start[4:0]);
    end
  end

endmodule
