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

    // decoder reads, from the cycle after acquire
    input  logic             dec_rd_en,
    input  logic [COL_W-1:0] dec_rd_col,
    output app_t [LANES-1:0] dec_rd_data,

    // decoder write, request one cycle ahead of its data
    input logic             dec_wr_next_en,
    input logic [COL_W-1:0] dec_wr_next_col,
    input app_t [LANES-1:0] dec_wr_data
);

  localparam int BANKS = 2;
  localparam int SLICE_LANES_MAX = 32;
  localparam int SLICE_LANES = (LANES < SLICE_LANES_MAX) ? LANES : SLICE_LANES_MAX;
  localparam int SLICES = LANES / SLICE_LANES;
  localparam int SLICE_W = SLICE_LANES * APP_W;

  typedef enum logic [1:0] {
    BANK_FREE,
    BANK_LOADING,
    BANK_DECODING
  } bank_state_e;

  // ---------------------------------------------------------------------------
  // Bank ownership
  // ---------------------------------------------------------------------------
  bank_state_e state       [BANKS];
  bank_state_e state_next  [BANKS];
  logic        decode_bank;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      state_next[bank] = state[bank];
      case (state[bank])
        BANK_FREE: begin
          if (load.claim && load.claim_bank == bank[0]) begin
            state_next[bank] = BANK_LOADING;
          end
        end
        BANK_LOADING: begin
          if (dec_acquire && dec_bank == bank[0]) begin
            state_next[bank] = BANK_DECODING;
          end
        end
        BANK_DECODING: begin
          if (dec_release && decode_bank == bank[0]) begin
            state_next[bank] = BANK_FREE;
          end
        end
        default: begin
          state_next[bank] = BANK_FREE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        state[bank] <= BANK_FREE;
      end
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        state[bank] <= state_next[bank];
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

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      load.free[bank] = rst_n && (state[bank] == BANK_FREE);
    end
  end

  assign load.claim_ready = 1'b0;
  assign load.claim_sides = SIDES_NONE;
  assign load.claim_index = '0;

  // ---------------------------------------------------------------------------
  // Write port registers
  // ---------------------------------------------------------------------------
  // The tiles' write pins are the widest nets of the design, so each slice
  // takes its port select, decoder enable and column from registers of its
  // own, and no decision of the current cycle reaches them. The decoder
  // therefore does not access its bank in the acquire cycle, and requests a
  // write one cycle ahead of its data. A request goes to both banks, and the
  // port select keeps it out of the bank that does not decode. The copies
  // are equal and marked kept, because synthesis would otherwise join them
  // into one register that drives every tile again.
  (* keep *)logic [BANKS-1:0][SLICES-1:0]            slice_owned;
  (* keep *)logic [BANKS-1:0][SLICES-1:0]            slice_dec_we;
  (* keep *)logic [BANKS-1:0][SLICES-1:0][COL_W-1:0] slice_dec_col;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slice_owned  <= '0;
      slice_dec_we <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int slice = 0; slice < SLICES; slice++) begin
          slice_owned[bank][slice]  <= (state_next[bank] == BANK_DECODING);
          slice_dec_we[bank][slice] <= dec_wr_next_en;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        slice_dec_col[bank][slice] <= dec_wr_next_col;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  logic [BANKS-1:0][SLICES-1:0]              ram_re;
  logic [BANKS-1:0][SLICES-1:0]              ram_we;
  logic [BANKS-1:0][SLICES-1:0][  COL_W-1:0] ram_waddr;
  logic [BANKS-1:0][SLICES-1:0][SLICE_W-1:0] ram_wdata;
  logic [BANKS-1:0][SLICES-1:0][SLICE_W-1:0] ram_rdata;
  logic                                      read_bank;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      assign ram_re[bank][slice] = dec_rd_en && (decode_bank == 1'(bank));

      always_comb begin
        if (slice_owned[bank][slice]) begin
          ram_we[bank][slice]    = slice_dec_we[bank][slice];
          ram_waddr[bank][slice] = slice_dec_col[bank][slice];
          ram_wdata[bank][slice] = dec_wr_data[slice*SLICE_LANES+:SLICE_LANES];
        end else begin
          ram_we[bank][slice]    = load.valid && (load.bank == 1'(bank));
          ram_waddr[bank][slice] = load.col;
          ram_wdata[bank][slice] = load.data[slice*SLICE_LANES+:SLICE_LANES];
        end
      end

      sk_ram_1r1w #(
          .DEPTH(NCOL_MAX),
          .WIDTH(SLICE_W)
      ) u_ram (
          .clk  (clk),
          .re   (ram_re[bank][slice]),
          .raddr(dec_rd_col),
          .rdata(ram_rdata[bank][slice]),
          .we   (ram_we[bank][slice]),
          .waddr(ram_waddr[bank][slice]),
          .wdata(ram_wdata[bank][slice])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Read data select
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (dec_rd_en) begin
      read_bank <= decode_bank;
    end
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_read
    assign dec_rd_data[slice*SLICE_LANES+:SLICE_LANES] = ram_rdata[read_bank][slice];
  end

endmodule
