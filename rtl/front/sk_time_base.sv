// =============================================================================
// sk_time_base.sv : 64-bit block time counter with load
// =============================================================================
module sk_time_base (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [sk_pkg::TIME_W-1:0] time_value,
    input  logic                      time_load,
    output logic [sk_pkg::TIME_W-1:0] time_now,
    output logic                      time_loaded
);
  import sk_pkg::*;

  logic [TIME_W-1:0] time_next;

  // A load strobe in cycle c sets the value seen in cycle c+1.
  assign time_next   = time_load ? time_value : time_now + TIME_W'(1);
  assign time_loaded = rst_n && time_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_now <= '0;
    end else begin
      time_now <= time_next;
    end
  end

endmodule
