// =============================================================================
// sk_dec_slot_chk.sv : layer-level stop rule of a decode slot
// =============================================================================
module sk_dec_slot_chk
  import sk_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                load,
    input logic                live,
    input logic                decide,
    input logic                row_done,
    input sides_t              row_ok,
    input sides_t              sides,
    input logic   [ ROW_W-1:0] rows,
    input logic                et_enable,
    input logic                et_layer,
    input logic   [ITER_W-1:0] min_iter,
    input logic   [ITER_W-1:0] iter,
    input logic   [ITER_W-1:0] iter_cap,
    input logic                proceed,
    input logic                stop_next,
    input logic                finish,
    input logic   [ ROW_W-1:0] row_pos,
    input logic   [ ROW_W-1:0] stop_pos,
    input logic   [ ROW_W-1:0] clean_rows
);

  // Checks follow the reset as the unit's registers saw it at each edge,
  // because the registered reset changes on the edge itself.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Clean-row count after the current row
  // ---------------------------------------------------------------------------
  logic             layer_on;
  logic             clean;
  logic [ROW_W-1:0] count;
  logic [ROW_W-1:0] count_after;
  logic             full_after;
  logic             min_met;
  logic             boundary_end;
  logic [ROW_W-1:0] expect_pos;

  assign layer_on = et_enable && et_layer;
  assign clean = ((row_ok & sides) == sides);
  assign count_after = !clean ? '0 : (count == rows) ? count : count + 1'b1;
  assign full_after = row_done && (count_after == rows);
  assign min_met = (iter > min_iter) || ((iter == min_iter) && decide);
  assign boundary_end = decide && ((iter >= iter_cap) || !proceed);

  always_ff @(posedge clk) begin
    if (!rst_n || load) begin
      count <= '0;
    end else if (live && row_done) begin
      count <= count_after;
    end
  end

  always_ff @(posedge clk) begin
    if (stop_next) begin
      expect_pos <= decide ? rows - 1'b1 : row_pos;
    end
  end

  // ---------------------------------------------------------------------------
  // Stop rule
  // ---------------------------------------------------------------------------
  a_stop_on_row :
  assert property (@(posedge clk)
      stop_next |-> live && row_done && (decide || (layer_on && full_after && min_met)))
  else $error("decode slot: stop outside a row's last write or without the row test");

  a_layer_stop_counter :
  assert property (@(posedge clk) stop_next && layer_on && !boundary_end |-> full_after)
  else $error("decode slot: layer-level stop at iteration %0d with the count below R", iter);

  a_layer_stop_min_iter :
  assert property (@(posedge clk) stop_next && layer_on && !boundary_end |-> min_met)
  else
    $error(
        "decode slot: layer-level stop at iteration %0d position %0d before min_iter %0d",
        iter,
        row_pos,
        min_iter
    );

  a_layer_counter_bound :
  assert property (@(posedge clk) clean_rows <= rows)
  else $error("decode slot: clean-row counter %0d above R %0d", clean_rows, rows);

  a_layer_stop_taken :
  assert property (@(posedge clk)
      live && row_done && layer_on && full_after && min_met |-> stop_next)
  else
    $error("decode slot: row test met at iteration %0d position %0d without a stop", iter, row_pos);

  a_no_layer_stop_off :
  assert property (@(posedge clk) stop_next && !layer_on |-> decide)
  else $error("decode slot: stop inside an iteration with et_layer off");

  a_stop_pos :
  assert property (@(posedge clk) finish |-> stop_pos == expect_pos)
  else $error("decode slot: stop position %0d, expected %0d", stop_pos, expect_pos);

endmodule
