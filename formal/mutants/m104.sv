// =============================================================================
// m104.sv : coverage-scan miter of mutant m104
// =============================================================================
module sk_m104_cov_fv
  import sk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job order of the DMA, free within the assumptions below
    input logic claim,
    input logic stored,
    input logic gear_start,

    // scan parameters, free
    input logic [ ZC_W-1:0] zc,
    input logic [COL_W-1:0] columns,
    input logic [  E_W-1:0] e,
    input logic [POS_W-1:0] fill_lo,
    input logic [POS_W-1:0] filler,
    input logic [POS_W-1:0] c0,
    input logic [POS_W-1:0] length,

    // APP column loader, free
    input logic                    restart,
    input logic                    finish,
    input logic                    in_push,
    input app_t [LLR_PER_BEAT-1:0] in_data
);

  localparam int COLS_BG1 = 68;
  localparam int COLS_BG2 = 52;
  localparam int GEAR_DEPTH = 4;

  // state codes of the scan and of the APP column loader
  localparam logic [1:0] COV_IDLE = 2'd0;
  localparam logic [1:0] COV_SPLIT = 2'd1;
  localparam logic [1:0] COV_MAP = 2'd2;
  localparam logic [1:0] COV_SCAN = 2'd3;
  localparam logic [2:0] APP_IDLE = 3'd0;
  localparam logic [2:0] APP_ZERO = 3'd1;
  localparam logic [2:0] APP_DATA = 3'd2;
  localparam logic [2:0] APP_TAIL = 3'd3;
  localparam logic [2:0] APP_DONE = 3'd4;

  // ===========================================================================
  // Reset at the first step
  // ===========================================================================
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started);
  end

  // ===========================================================================
  // Job order
  // ===========================================================================
  // A job claims its APP bank once the previous job has left, and starts the
  // APP column loader after its claim. It leaves only after the loader's done,
  // because every path of the DMA from the claim back to idle passes the walk
  // end, which waits for it. The column count is set before the claim and
  // held through the job. A stored job comes with new_data low, as the
  // descriptor check marks any other stored job INVALID and the DMA loads no
  // INVALID job.
  typedef enum logic [1:0] {
    J_IDLE,
    J_CLAIMED,
    J_GEAR
  } job_state_e;

  job_state_e             job_state;
  logic                   job_stored;
  logic       [COL_W-1:0] columns_held;
  logic                   gear_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_state  <= J_IDLE;
      job_stored <= 1'b0;
    end else begin
      case (job_state)
        J_IDLE: begin
          if (claim) begin
            job_state  <= J_CLAIMED;
            job_stored <= stored;
          end
        end
        J_CLAIMED: begin
          if (gear_start) begin
            job_state <= J_GEAR;
          end
        end
        J_GEAR: begin
          if (gear_done) begin
            job_state <= J_IDLE;
          end
        end
        default: job_state <= J_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    columns_held <= columns;
  end

  logic gear_full;

  always_comb begin
    if (started) begin
      assume (!claim || job_state == J_IDLE);
      assume (!gear_start || job_state == J_CLAIMED);
      assume (columns == COL_W'(COLS_BG1) || columns == COL_W'(COLS_BG2));
      assume (job_state == J_IDLE || columns == columns_held);
      assume (!in_push || !gear_full);
    end
  end

  // ===========================================================================
  // Shipped and mutated scans beside one APP column loader
  // ===========================================================================
  // The shipped line starts the scan for stream jobs only, and the mutated
  // line for every claim.
  logic                gold_done;
  logic [NCOL_MAX-1:0] gold_coverage;
  logic                gate_done;
  logic [NCOL_MAX-1:0] gate_coverage;

  sk_harq_cov u_gold (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (claim && !stored),
      .zc      (zc),
      .columns (columns),
      .e       (e),
      .fill_lo (fill_lo),
      .filler  (filler),
      .c0      (c0),
      .length  (length),
      .done    (gold_done),
      .coverage(gold_coverage)
  );

  sk_harq_cov u_gate (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (claim),
      .zc      (zc),
      .columns (columns),
      .e       (e),
      .fill_lo (fill_lo),
      .filler  (filler),
      .c0      (c0),
      .length  (length),
      .done    (gate_done),
      .coverage(gate_coverage)
  );

  logic [$clog2(GEAR_DEPTH + 1)-1:0] gear_count;
  logic                              gear_idle;
  logic                              col_valid;
  logic [                 COL_W-1:0] col_index;
  app_t [                 LANES-1:0] col_data;

  sk_harq_app #(
      .IN_DEPTH(GEAR_DEPTH)
  ) u_gear (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (gear_start),
      .restart  (restart),
      .finish   (finish),
      .zc       (zc),
      .columns  (columns),
      .in_push  (in_push),
      .in_data  (in_data),
      .in_count (gear_count),
      .idle     (gear_idle),
      .done     (gear_done),
      .col_valid(col_valid),
      .col_index(col_index),
      .col_data (col_data)
  );

  assign gear_full = gear_count == GEAR_DEPTH;

  // ===========================================================================
  // Claims find the scan idle, stream jobs read equal scans
  // ===========================================================================
  // The DMA reads the scan's done and coverage only for a stream job, from
  // its claim until it leaves. A stored job masks the scan out of its final
  // coverage and never waits for done.
  always_comb begin
    if (started) begin
      assert (!claim || u_gate.state == COV_IDLE);
      if (job_state != J_IDLE && !job_stored) begin
        assert (gold_done == gate_done);
        assert (gold_coverage == gate_coverage);
      end
    end
  end

  // ===========================================================================
  // Induction strengthening
  // ===========================================================================
  // The loader steps at most one column a cycle from its start, one cycle
  // after the claim that started the scan, and its done needs every column,
  // so it trails the scan until the scan ends. A stream claim starts both
  // scans from idle, and each scan register is written before it is read.
  always_comb begin
    if (started) begin
      if (job_state == J_IDLE) begin
        assert (u_gate.state == COV_IDLE);
        assert (u_gold.state == COV_IDLE);
      end
      if (job_state != J_GEAR) begin
        assert (u_gear.state == APP_IDLE);
      end
      if (job_state == J_GEAR && u_gate.state != COV_IDLE) begin
        assert (u_gear.state != APP_IDLE && u_gear.state != APP_DONE);
      end
      if (u_gate.state == COV_SPLIT) begin
        assert (u_gear.state == APP_IDLE);
      end
      if (u_gate.state == COV_MAP) begin
        assert (u_gear.state == APP_IDLE || (u_gear.state == APP_ZERO && u_gear.column == '0));
      end
      if (u_gate.state == COV_SCAN) begin
        assert (u_gate.column >= COL_W'(2) && u_gate.column < columns);
        assert (u_gear.state == APP_IDLE || u_gear.column < u_gate.column);
      end
      if (job_state != J_IDLE && !job_stored) begin
        assert (u_gold.state == u_gate.state);
        assert (u_gold.state == COV_SPLIT || u_gold.state == COV_IDLE
                || (u_gold.split_lo == u_gate.split_lo && u_gold.split_hi == u_gate.split_hi));
        if (u_gold.state == COV_SCAN) begin
          assert (u_gold.range_lo == u_gate.range_lo && u_gold.range_hi == u_gate.range_hi);
          assert (u_gold.col_start == u_gate.col_start);
          assert (u_gold.column == u_gate.column);
        end
      end
      if (job_state != J_IDLE && job_stored) begin
        assert (u_gold.state == COV_IDLE);
      end
    end
  end

endmodule
