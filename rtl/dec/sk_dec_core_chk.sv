// =============================================================================
// sk_dec_core_chk.sv : alignment of schedule, check nodes and termination
// =============================================================================
module sk_dec_core_chk
  import sk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic write_valid,
    input logic app_valid,
    input logic rd_valid,
    input logic rot_valid_out,
    input logic decide,
    input logic iter_last_commit,
    input logic row_done,
    input logic write_last,
    input logic commit_next_valid,
    input logic [COL_W-1:0] commit_next_col,
    input logic commit_valid,
    input logic [COL_W-1:0] commit_col,
    input logic finish_next,
    input logic finish,
    input sides_t wr_next_en,
    input sides_t held_sides,
    input sides_t commit_sides,
    input sides_t hd_valid,
    input logic hd_wr_valid,
    input logic start,
    input logic [JOB_SLOTS-1:0] slot_stop,
    input sides_t [JOB_SLOTS-1:0] slot_sides
);

  // Checks follow the reset as the unit's registers saw it at each edge,
  // because the registered reset changes on the edge itself.
  default disable iff (!$sampled(
      rst_n
  )); a_app_aligned :
  assert property (@(posedge clk) write_valid == app_valid)
  else $error("decoder core: check-node output not aligned with the write schedule");

  a_row_done_aligned :
  assert property (@(posedge clk) row_done == (write_valid && write_last))
  else $error("decoder core: row flags not on the row's last write");

  a_rotation_aligned :
  assert property (@(posedge clk) rd_valid |-> rot_valid_out)
  else $error("decoder core: read stream without rotated APP data");

  // the termination decision falls on the last write of its iteration
  a_decide_on_last_write :
  assert property (@(posedge clk) decide |-> iter_last_commit)
  else $error("decoder core: iteration decision without the iteration's last write");

  a_last_write_decided :
  assert property (@(posedge clk) iter_last_commit |-> decide)
  else $error("decoder core: iteration's last write outside its decision cycle");

  // the APP bank write request repeats the next cycle's commit
  logic             requested;
  logic [COL_W-1:0] requested_col;
  logic             announced;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requested <= 1'b0;
      announced <= 1'b0;
    end else begin
      requested <= commit_next_valid;
      announced <= finish_next;
    end
    requested_col <= commit_next_col;
  end

  a_commit_requested :
  assert property (@(posedge clk) commit_valid == requested)
  else $error("decoder core: APP commit and its request one cycle earlier differ");

  a_commit_col :
  assert property (@(posedge clk) commit_valid |-> commit_col == requested_col)
  else $error("decoder core: APP commit column differs from its request");

  a_finish_announced :
  assert property (@(posedge clk) finish == announced)
  else $error("decoder core: finish and its notice one cycle earlier differ");

  // per-side writes only to halves the decode holds, and only with a commit
  a_write_held_side :
  assert property (@(posedge clk) (wr_next_en & ~held_sides) == SIDES_NONE)
  else $error("decoder core: write request on side %b, which the decode does not hold", wr_next_en);

  a_side_with_commit :
  assert property (@(posedge clk) commit_sides != SIDES_NONE |-> commit_valid)
  else $error("decoder core: side write without an APP commit");

  a_hd_with_write :
  assert property (@(posedge clk) hd_valid != SIDES_NONE |-> hd_wr_valid)
  else $error("decoder core: hard-decision side write without its column");

  // ---------------------------------------------------------------------------
  // No write of a job after its stop position
  // ---------------------------------------------------------------------------
  // A side is stopped from the cycle after its slot's stop decision. The
  // request in the decision cycle is already for the next row's first write,
  // and a hard decision lands two cycles after its commit.
  sides_t stopping;
  sides_t stopped;

  always_comb begin
    stopping = SIDES_NONE;
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (slot_stop[s]) begin
        stopping = stopping | slot_sides[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      stopped <= SIDES_NONE;
    end else begin
      stopped <= stopped | stopping;
    end
  end

  a_layer_no_write_after_stop :
  assert property (@(posedge clk) (wr_next_en & (stopped | stopping)) == SIDES_NONE)
  else $error("decoder core: APP write request on side %b after its job stopped", wr_next_en);

  a_layer_no_commit_after_stop :
  assert property (@(posedge clk) (commit_sides & stopped) == SIDES_NONE)
  else $error("decoder core: APP commit on side %b after its job stopped", commit_sides);

  a_layer_no_hd_after_stop :
  assert property (@(posedge clk) (hd_valid & $past(stopped, 2)) == SIDES_NONE)
  else $error("decoder core: hard-decision write on side %b after its job stopped", hd_valid);

endmodule
