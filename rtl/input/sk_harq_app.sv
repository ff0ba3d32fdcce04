// =============================================================================
// sk_harq_app.sv : combined beats to Zc-lane APP columns
// =============================================================================
module sk_harq_app
  import sk_pkg::*;
#(
    parameter  int IN_DEPTH = 4,
    localparam int LANE_N   = LLR_PER_BEAT,
    localparam int IN_CNT_W = $clog2(IN_DEPTH + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                start,
    input  logic                restart,
    input  logic                finish,
    input  logic [    ZC_W-1:0] zc,
    input  logic [   COL_W-1:0] columns,
    input  logic                in_push,
    input  app_t [  LANE_N-1:0] in_data,
    output logic [IN_CNT_W-1:0] in_count,
    output logic                idle,
    output logic                done,

    // column writes
    output logic             col_valid,
    output logic [COL_W-1:0] col_index,
    output app_t [LANES-1:0] col_data
);

  typedef enum logic [2:0] {
    APP_IDLE,
    APP_ZERO,
    APP_DATA,
    APP_TAIL,
    APP_DONE
  } app_state_e;

  localparam int LANE_SEL_W = 5;
  localparam int OFFSET_W = ZC_W + 1;

  app_state_e                state;
  logic       [   COL_W-1:0] column;
  logic       [OFFSET_W-1:0] offset;
  logic       [         5:0] used;
  app_t                      column_reg[LANES];
  logic                      finishing;

  app_t       [  LANE_N-1:0] head;
  logic                      in_empty;
  // full is checked inside the FIFO by its bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      in_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      pop;

  sk_input_fifo #(
      .WIDTH(LANE_N * APP_W),
      .DEPTH(IN_DEPTH)
  ) u_in_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (in_push),
      .push_data(in_data),
      .pop      (pop),
      .head     (head),
      .empty    (in_empty),
      .full     (in_full),
      .count    (in_count)
  );

  // ---------------------------------------------------------------------------
  // Piece of the head beat that fits the current column
  // ---------------------------------------------------------------------------
  logic [  OFFSET_W-1:0] room;
  logic [  OFFSET_W-1:0] piece;
  logic [  OFFSET_W-1:0] offset_after;
  logic                  column_full;
  logic                  piece_valid;
  logic [LANE_SEL_W-1:0] rotate;
  app_t [    LANE_N-1:0] rotated;

  assign room = OFFSET_W'(zc) - offset;
  assign piece        = (OFFSET_W'(LANE_N) - OFFSET_W'(used) < room)
                      ? OFFSET_W'(LANE_N) - OFFSET_W'(used) : room;
  assign offset_after = offset + piece;
  assign column_full = (offset_after == OFFSET_W'(zc));
  assign piece_valid = (state == APP_DATA) && !in_empty;
  assign pop = piece_valid && (OFFSET_W'(used) + piece == OFFSET_W'(LANE_N));
  assign rotate = LANE_SEL_W'(offset) - LANE_SEL_W'(used);

  always_comb begin
    for (int lane = 0; lane < LANE_N; lane++) begin
      rotated[lane] = head[LANE_SEL_W'(lane)-rotate];
    end
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= APP_IDLE;
      column    <= '0;
      offset    <= '0;
      used      <= '0;
      finishing <= 1'b0;
    end else begin
      if (finish) begin
        finishing <= 1'b1;
      end
      case (state)
        APP_IDLE: begin
          if (start) begin
            state     <= APP_ZERO;
            column    <= '0;
            offset    <= '0;
            used      <= '0;
            finishing <= 1'b0;
          end
        end
        APP_ZERO: begin
          column <= column + COL_W'(1);
          if (column == COL_W'(1)) begin
            state <= APP_DATA;
          end
        end
        APP_DATA: begin
          if (restart) begin
            column <= COL_W'(2);
            offset <= '0;
            used   <= '0;
          end else if (piece_valid) begin
            used   <= pop ? '0 : used + 6'(piece);
            offset <= column_full ? '0 : offset_after;
            if (column_full && column < columns) begin
              column <= column + COL_W'(1);
            end
          end else if (in_empty && (finishing || finish)) begin
            state <= APP_TAIL;
          end
        end
        APP_TAIL: begin
          offset <= '0;
          if (column < columns) begin
            column <= column + COL_W'(1);
          end else begin
            state <= APP_DONE;
          end
        end
        APP_DONE: begin
          state <= APP_IDLE;
        end
        default: state <= APP_IDLE;
      endcase
    end
  end

  assign idle = in_empty && (state != APP_TAIL) && (state != APP_ZERO);
  assign done = (state == APP_DONE);

  // ---------------------------------------------------------------------------
  // Column assembly
  // ---------------------------------------------------------------------------
  logic emit;
  logic emit_tail;

  assign emit      = (state == APP_ZERO) || (piece_valid && column_full && column < columns);
  assign emit_tail = (state == APP_TAIL) && (column < columns);

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (piece_valid && OFFSET_W'(lane) >= offset && OFFSET_W'(lane) < offset_after) begin
        column_reg[lane] <= rotated[lane%LANE_N];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      col_valid <= 1'b0;
    end else begin
      col_valid <= emit || emit_tail;
    end
  end

  // The last column of the walk can be partial, so lanes at or above the
  // filled offset are zeroed on the tail write.
  always_ff @(posedge clk) begin
    col_index <= column;
    for (int lane = 0; lane < LANES; lane++) begin
      if (state == APP_ZERO) begin
        col_data[lane] <= '0;
      end else if (emit_tail) begin
        col_data[lane] <= (OFFSET_W'(lane) < offset) ? column_reg[lane] : '0;
      end else if (OFFSET_W'(lane) >= offset && OFFSET_W'(lane) < offset_after) begin
        col_data[lane] <= rotated[lane%LANE_N];
      end else if (OFFSET_W'(lane) < OFFSET_W'(zc)) begin
        col_data[lane] <= column_reg[lane];
      end else begin
        col_data[lane] <= '0;
      end
    end
  end

endmodule
