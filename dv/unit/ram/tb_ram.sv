// =============================================================================
// tb_ram.sv : RAM wrappers in flops and tiled over macros
// =============================================================================
module tb_ram;

  logic       clk;
  logic [3:0] done;
  int         errors      [4];
  int         error_total;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Instances
  // ---------------------------------------------------------------------------
  // 40x13 stays in flops, 300x70 tiles 5 rows by 3 columns of 64x25 macros
  tb_ram_1p_check #(
      .DEPTH(40),
      .WIDTH(13)
  ) u_1p_flops (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_ram_1p_check #(
      .DEPTH(300),
      .WIDTH(70)
  ) u_1p_macros (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  // 20x9 stays in flops, 150x100 tiles 3 rows by 2 columns of 64x64 macros
  tb_ram_1r1w_check #(
      .DEPTH(20),
      .WIDTH(9)
  ) u_1r1w_flops (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_ram_1r1w_check #(
      .DEPTH(150),
      .WIDTH(100)
  ) u_1r1w_macros (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  initial begin
    wait (&done);
    error_total = errors[0] + errors[1] + errors[2] + errors[3];
    if (error_total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", error_total);
    end
    $finish;
  end

endmodule
