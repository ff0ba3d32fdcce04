// =============================================================================
// sk_app_banks.sv : ping-pong APP banks with load and decode ports
// =============================================================================
module sk_app_banks
  import sk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // loader
    sk_app_load_if.banks load,

    // decoder ownership
    input logic dec_acquire,
    input logic dec_bank,
    input logic dec_release,

    // decoder column access
    input  logic             dec_rd_en,
    input  logic [COL_W-1:0] dec_rd_col,
    output app_t [LANES-1:0] dec_rd_data,
    input  logic             dec_wr_en,
    input  logic [COL_W-1:0] dec_wr_col,
    input  app_t [LANES-1:0] dec_wr_data
);

  localparam int BANKS = 2;
  localparam int WORD_W = LANES * APP_W;

  typedef enum logic [1:0] {
    BANK_FREE,
    BANK_LOADING,
    BANK_DECODING
  } bank_state_e;

  // ---------------------------------------------------------------------------
  // Bank ownership
  // ---------------------------------------------------------------------------
  bank_state_e state       [BANKS];
  logic        decode_bank;
  logic        active_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        state[bank] <= BANK_FREE;
      end
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        case (state[bank])
          BANK_FREE: begin
            if (load.claim && load.claim_bank == bank[0]) begin
              state[bank] <= BANK_LOADING;
            end
          end
          BANK_LOADING: begin
            if (dec_acquire && dec_bank == bank[0]) begin
              state[bank] <= BANK_DECODING;
            end
          end
          BANK_DECODING: begin
            if (dec_release && decode_bank == bank[0]) begin
              state[bank] <= BANK_FREE;
            end
          end
          default: begin
            state[bank] <= BANK_FREE;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_bank <= 1'b0;
    end else if (dec_acquire) begin
      decode_bank <= dec_bank;
    end
  end

  // Accesses in the acquire cycle already go to the acquired bank.
  assign active_bank = dec_acquire ? dec_bank : decode_bank;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      load.free[bank] = rst_n && (state[bank] == BANK_FREE);
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  logic [BANKS-1:0]             decoder_owns;
  logic [BANKS-1:0]             bank_re;
  logic [BANKS-1:0]             bank_we;
  logic [BANKS-1:0][ COL_W-1:0] bank_waddr;
  logic [BANKS-1:0][WORD_W-1:0] bank_wdata;
  logic [BANKS-1:0][WORD_W-1:0] bank_rdata;
  logic                         read_bank;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign decoder_owns[bank] = (state[bank] == BANK_DECODING) ||
        (dec_acquire && dec_bank == 1'(bank));
    assign bank_re[bank] = dec_rd_en && active_bank == 1'(bank);

    always_comb begin
      if (decoder_owns[bank]) begin
        bank_we[bank]    = dec_wr_en && active_bank == 1'(bank);
        bank_waddr[bank] = dec_wr_col;
        bank_wdata[bank] = dec_wr_data;
      end else begin
        bank_we[bank]    = load.valid && load.bank == 1'(bank);
        bank_waddr[bank] = load.col;
        bank_wdata[bank] = load.data;
      end
    end

    sk_ram_1r1w #(
        .DEPTH(NCOL_MAX),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .re   (bank_re[bank]),
        .raddr(dec_rd_col),
        .rdata(bank_rdata[bank]),
        .we   (bank_we[bank]),
        .waddr(bank_waddr[bank]),
        .wdata(bank_wdata[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Read data select
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (dec_rd_en) begin
      read_bank <= active_bank;
    end
  end

  assign dec_rd_data = bank_rdata[read_bank];

endmodule
