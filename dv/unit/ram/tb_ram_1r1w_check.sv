// =============================================================================
// tb_ram_1r1w_check.sv : one-read one-write RAM wrapper against a scoreboard
// =============================================================================
module tb_ram_1r1w_check #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 32,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;

  logic [ WIDTH-1:0] model_mem      [DEPTH];
  bit                model_written  [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                expected_known;
  int                reads_checked;
  int                collisions;

  sk_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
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
    collisions    = 0;
    re            = 1'b0;
    we            = 1'b0;
    raddr         = '0;
    waddr         = '0;
    wdata         = '0;
    for (int cycle = 0; cycle < CYCLES + 2; cycle++) begin
      @(negedge clk);
      if (expected_known) begin
        reads_checked++;
        if (rdata !== expected) begin
          errors++;
          if (errors <= 10) begin
            $error("sk_ram_1r1w %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, rdata, expected);
          end
        end
      end
      if (cycle < CYCLES) begin
        re    = ($urandom_range(0, 9) < 6);
        we    = ($urandom_range(0, 9) < 6);
        waddr = ADDR_W'($urandom_range(0, DEPTH - 1));
        wdata = random_word();
        if ($urandom_range(0, 3) == 0) begin
          raddr = waddr;
        end else begin
          raddr = ADDR_W'($urandom_range(0, DEPTH - 1));
        end
        if (re && we && raddr == waddr) begin
          collisions++;
        end
      end else begin
        re = 1'b0;
        we = 1'b0;
      end
    end
    $display("sk_ram_1r1w %0dx%0d: %0d checks, %0d same-address collisions, %0d errors", DEPTH,
             WIDTH, reads_checked, collisions, errors);
    if (reads_checked < CYCLES / 2 || collisions < CYCLES / 20) begin
      errors++;
      $error("sk_ram_1r1w %0dx%0d: too few checks", DEPTH, WIDTH);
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

  // A read of the address written on the same edge sees the old word
  always @(posedge clk) begin
    if (we) begin
      model_mem[waddr]     <= wdata;
      model_written[waddr] <= 1'b1;
    end
    if (re) begin
      expected       <= model_mem[raddr];
      expected_known <= model_written[raddr];
    end
  end

endmodule
