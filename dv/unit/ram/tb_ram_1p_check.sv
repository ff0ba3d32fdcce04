// =============================================================================
// tb_ram_1p_check.sv : one-port RAM wrapper against a scoreboard
// =============================================================================
module tb_ram_1p_check #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 32,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model_mem      [DEPTH];
  bit                model_written  [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                expected_known;
  int                reads_checked;

  sk_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and check, on the falling edge
  // ---------------------------------------------------------------------------
  initial begin
    done          = 1'b0;
    errors        = 0;
    reads_checked = 0;
    en            = 1'b0;
    we            = 1'b0;
    addr          = '0;
    wdata         = '0;
    for (int cycle = 0; cycle < CYCLES + 2; cycle++) begin
      @(negedge clk);
      if (expected_known) begin
        reads_checked++;
        if (rdata !== expected) begin
          errors++;
          if (errors <= 10) begin
            $error("sk_ram_1p %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, rdata, expected);
          end
        end
      end
      if (cycle < CYCLES) begin
        en    = ($urandom_range(0, 9) < 7);
        we    = ($urandom_range(0, 1) == 1);
        addr  = ADDR_W'($urandom_range(0, DEPTH - 1));
        wdata = random_word();
      end else begin
        en = 1'b0;
      end
    end
    $display("sk_ram_1p %0dx%0d: %0d checks, %0d errors", DEPTH, WIDTH, reads_checked, errors);
    if (reads_checked < CYCLES / 2) begin
      errors++;
      $error("sk_ram_1p %0dx%0d: too few checks", DEPTH, WIDTH);
    end
    done = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Scoreboard, on the rising edge
  // ---------------------------------------------------------------------------
  initial begin
    expected_known = 1'b0;
    for (int index = 0; index < DEPTH; index++) begin
      model_written[index] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (en && we) begin
      model_mem[addr]     <= wdata;
      model_written[addr] <= 1'b1;
    end
    if (en && !we) begin
      expected       <= model_mem[addr];
      expected_known <= model_written[addr];
    end
  end

endmodule
