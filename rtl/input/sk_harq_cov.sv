// =============================================================================
// sk_harq_cov.sv : column coverage of one transmission
// =============================================================================
module sk_harq_cov
  import sk_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                start,
    input  logic [    ZC_W-1:0] zc,
    input  logic [   COL_W-1:0] columns,
    input  logic [     E_W-1:0] e,
    input  logic [   POS_W-1:0] fill_lo,
    input  logic [   POS_W-1:0] filler,
    input  logic [   POS_W-1:0] c0,
    input  logic [   POS_W-1:0] length,
    output logic                done,
    output logic [NCOL_MAX-1:0] coverage
);

  // ---------------------------------------------------------------------------
  // Covered position ranges
  // ---------------------------------------------------------------------------
  // Values E land on the compressed (filler-free) indices c0 .. c0+E-1 modulo
  // L, which become at most four position ranges once the fillers are put back.
  localparam int RANGES = 4;
  localparam int WIDE_W = POS_W + 2;

  typedef logic [WIDE_W-1:0] wide_t;

  typedef enum logic [1:0] {
    COV_IDLE,
    COV_SPLIT,
    COV_MAP,
    COV_SCAN
  } cov_state_e;

  cov_state_e             state;
  wide_t                  split_lo     [     2];
  wide_t                  split_hi     [     2];
  wide_t                  range_lo     [RANGES];
  wide_t                  range_hi     [RANGES];
  wide_t                  col_start;
  logic       [COL_W-1:0] column;

  wide_t                  wide_c0;
  wide_t                  wide_e;
  wide_t                  wide_length;
  wide_t                  wide_fill_lo;
  wide_t                  wide_filler;

  assign wide_c0      = wide_t'(c0);
  assign wide_e       = wide_t'(e);
  assign wide_length  = wide_t'(length);
  assign wide_fill_lo = wide_t'(fill_lo);
  assign wide_filler  = wide_t'(filler);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state    <= COV_IDLE;
      done     <= 1'b0;
      coverage <= '0;
      column   <= '0;
    end else begin
      case (state)
        COV_IDLE: begin
          if (start) begin
            state    <= COV_SPLIT;
            done     <= 1'b0;
            coverage <= '0;
          end
        end
        COV_SPLIT: begin
          state <= COV_MAP;
        end
        COV_MAP: begin
          state  <= COV_SCAN;
          column <= COL_W'(2);
        end
        COV_SCAN: begin
          logic hit;
          hit = 1'b0;
          for (int index = 0; index < RANGES; index++) begin
            if (range_lo[index] < range_hi[index] && range_lo[index] < col_start + wide_t'(zc)
                && col_start < range_hi[index]) begin
              hit = 1'b1;
            end
          end
          coverage[column] <= hit;
          column           <= column + COL_W'(1);
          if (column == columns - COL_W'(1)) begin
            state <= COV_IDLE;
            done  <= 1'b1;
          end
        end
        default: state <= COV_IDLE;
      endcase
    end
  end

  // range arithmetic
  always_ff @(posedge clk) begin
    case (state)
      COV_SPLIT: begin
        if (wide_e >= wide_length) begin
          split_lo[0] <= '0;
          split_hi[0] <= wide_length;
          split_lo[1] <= '0;
          split_hi[1] <= '0;
        end else if (wide_c0 + wide_e <= wide_length) begin
          split_lo[0] <= wide_c0;
          split_hi[0] <= wide_c0 + wide_e;
          split_lo[1] <= '0;
          split_hi[1] <= '0;
        end else begin
          split_lo[0] <= wide_c0;
          split_hi[0] <= wide_length;
          split_lo[1] <= '0;
          split_hi[1] <= wide_c0 + wide_e - wide_length;
        end
      end
      COV_MAP: begin
        for (int index = 0; index < 2; index++) begin
          range_lo[2*index] <= split_lo[index];
          range_hi[2*index] <= (split_hi[index] < wide_fill_lo) ? split_hi[index] : wide_fill_lo;
          range_lo[2*index+1] <= ((split_lo[index] > wide_fill_lo) ? split_lo[index] : wide_fill_lo)
                               + wide_filler;
          range_hi[2*index+1] <= split_hi[index] + wide_filler;
        end
        col_start <= '0;
      end
      COV_SCAN: begin
        col_start <= col_start + wide_t'(zc);
      end
      default: ;
    endcase
  end

endmodule
