// =============================================================================
// sk_harq_app_free.sv : APP column loader with free outputs, for proofs
// =============================================================================
// Outputs are left undriven and made free at every step by the proof script.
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
    output logic                col_valid,
    output logic [   COL_W-1:0] col_index,
    output app_t [   LANES-1:0] col_data
);
endmodule
