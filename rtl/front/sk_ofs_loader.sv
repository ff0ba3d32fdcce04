// =============================================================================
// sk_ofs_loader.sv : offset table image load with CRC-32 check
// =============================================================================
module sk_ofs_loader (
    input logic clk,
    input logic rst_n,

    input logic                      start,
    input logic [sk_pkg::ADDR_W-1:0] image_addr,
    input logic                      image_bank,
    input logic                      image_format,
    input logic [              31:0] image_crc,

    output logic                 busy,
    output logic                 load_done,
           sk_axi_if.mgr         axi,
           sk_ofs_load_if.loader ofs
);
  import sk_pkg::*;

  // A 64-bit image word is one CRC step. In format 1 it is one bank word as
  // is. In format 0 each half of it holds the nibbles of one bank word.
  localparam int IMAGE_WORD_W = 64;
  localparam int PACKED_W = COEF_PER_WORD * OFS_W;
  localparam int PARTS_PER_BEAT_0 = AXI_DATA_W / PACKED_W;
  localparam int PARTS_PER_BEAT_1 = AXI_DATA_W / COEF_WORD_W;
  localparam int PART_SEL_W = $clog2(PARTS_PER_BEAT_0);
  localparam int WORD_SEL_W = $clog2(AXI_DATA_W / IMAGE_WORD_W);
  localparam int HALF_SEL_W = PART_SEL_W - WORD_SEL_W;

  localparam int BEAT_W = $clog2(OFS_IMAGE1_BEATS + 1);
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int BURST_SHIFT = $clog2(BURST_MAX * BEAT_BYTES);

  localparam int CRC_W = 32;
  localparam int TAG_W = $bits(OFS_FORMAT1_TAG);
  localparam logic [CRC_W-1:0] CRC_POLY_REFLECTED = 32'hEDB8_8320;
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  typedef enum logic [2:0] {
    S_IDLE,
    S_REQUEST,
    S_LOAD,
    S_TAG,
    S_DONE
  } state_e;

  state_e        state;

  // ---------------------------------------------------------------------------
  // Load parameters
  // ---------------------------------------------------------------------------
  logic          bank;
  logic          format;
  logic   [31:0] expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank   <= 1'b0;
      format <= 1'(OFS_FORMAT_0);
    end else if (start && state == S_IDLE) begin
      bank   <= image_bank;
      format <= image_format;
    end
  end

  always_ff @(posedge clk) begin
    if (start && state == S_IDLE) begin
      expected <= image_crc;
    end
  end

  // ---------------------------------------------------------------------------
  // Read bursts
  // ---------------------------------------------------------------------------
  logic [ADDR_W-1:0] burst_addr;
  logic [BEAT_W-1:0] image_beats;
  logic [BEAT_W-1:0] beats_requested;
  logic [BEAT_W-1:0] beats_left;
  logic [BEAT_W-1:0] to_boundary;
  logic [BEAT_W-1:0] burst_beats;
  logic [BEAT_W-1:0] burst_beats_q;
  logic              ar_active;

  assign image_beats = (format == 1'(OFS_FORMAT_1)) ? BEAT_W'(OFS_IMAGE1_BEATS)
      : BEAT_W'(OFS_IMAGE0_BEATS);

  // Bursts end on 512-byte boundaries, so none crosses 4 KiB for any
  // 32-byte aligned image address.
  assign to_boundary = BEAT_W'(BURST_MAX) - BEAT_W'(burst_addr[BURST_SHIFT-1:BEAT_SHIFT]);
  assign beats_left = image_beats - beats_requested;
  assign burst_beats = (beats_left < to_boundary) ? beats_left : to_boundary;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_active       <= 1'b0;
      beats_requested <= '0;
    end else if (state == S_IDLE) begin
      ar_active       <= 1'b0;
      beats_requested <= '0;
    end else if (ar_active) begin
      if (axi.arready) begin
        ar_active       <= 1'b0;
        beats_requested <= beats_requested + burst_beats_q;
      end
    end else if (state == S_LOAD && beats_requested != image_beats) begin
      ar_active <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start && state == S_IDLE) begin
      burst_addr <= image_addr;
    end else if (ar_active && axi.arready) begin
      burst_addr <= burst_addr + (ADDR_W'(burst_beats_q) << BEAT_SHIFT);
    end
    if (!ar_active) begin
      burst_beats_q <= burst_beats;
    end
  end

  assign axi.arvalid = ar_active;
  assign axi.arid    = AXI_ID_OFS;
  assign axi.araddr  = burst_addr;
  assign axi.arlen   = AXI_LEN_W'(burst_beats_q - 1'b1);

  // ---------------------------------------------------------------------------
  // Beat to bank word serializer
  // ---------------------------------------------------------------------------
  // One part of a held beat becomes one bank word per cycle: a 64-bit word in
  // format 1, a 32-bit half word in format 0.
  logic [AXI_DATA_W-1:0] beat;
  logic                  beat_held;
  logic [PART_SEL_W-1:0] part_sel;
  logic                  part_last;
  logic [    BEAT_W-1:0] beats_taken;
  logic                  read_error;
  logic                  r_fire;

  assign part_last = (format == 1'(OFS_FORMAT_1)) ? part_sel == PART_SEL_W'(PARTS_PER_BEAT_1 - 1)
      : part_sel == PART_SEL_W'(PARTS_PER_BEAT_0 - 1);
  assign axi.rready = !beat_held || part_last;
  assign r_fire = axi.rvalid && axi.rready;

  always_ff @(posedge clk) begin
    if (r_fire) begin
      beat <= axi.rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_held   <= 1'b0;
      part_sel    <= '0;
      beats_taken <= '0;
      read_error  <= 1'b0;
    end else if (state == S_IDLE) begin
      beat_held   <= 1'b0;
      part_sel    <= '0;
      beats_taken <= '0;
      read_error  <= 1'b0;
    end else begin
      if (beat_held) begin
        part_sel <= part_last ? '0 : part_sel + 1'b1;
      end
      if (r_fire) begin
        beat_held   <= 1'b1;
        beats_taken <= beats_taken + 1'b1;
        read_error  <= read_error || axi.rresp != AXI_RESP_OKAY;
      end else if (beat_held && part_last) begin
        beat_held <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Image word and bank word
  // ---------------------------------------------------------------------------
  logic [  WORD_SEL_W-1:0] word_sel;
  logic [  HALF_SEL_W-1:0] half_sel;
  logic [IMAGE_WORD_W-1:0] image_word;
  logic [    PACKED_W-1:0] packed_offsets;
  logic [ COEF_WORD_W-1:0] expanded;
  logic [ COEF_WORD_W-1:0] bank_word;

  assign word_sel = (format == 1'(OFS_FORMAT_1)) ? part_sel[WORD_SEL_W-1:0]
      : part_sel[PART_SEL_W-1:HALF_SEL_W];
  assign half_sel = part_sel[HALF_SEL_W-1:0];
  assign image_word = beat[word_sel*IMAGE_WORD_W+:IMAGE_WORD_W];
  assign packed_offsets = image_word[half_sel*PACKED_W+:PACKED_W];

  // format 0 entries load with weight code 0
  always_comb begin
    for (int i = 0; i < COEF_PER_WORD; i++) begin
      expanded[i*COEF_W+:COEF_W] = coef_t'{wcode: '0, ofs: packed_offsets[i*OFS_W+:OFS_W]};
    end
  end

  assign bank_word = (format == 1'(OFS_FORMAT_1)) ? image_word : expanded;

  // ---------------------------------------------------------------------------
  // CRC-32
  // ---------------------------------------------------------------------------
  // The bit-serial update below is only evaluated at elaboration. It is
  // linear in the state and the data, so each next-state bit is the parity of
  // fixed taps, and one XOR tree per bit replaces the dependent steps.
  typedef logic [CRC_W-1:0] crc_t;
  typedef logic [IMAGE_WORD_W-1:0] word_t;

  typedef struct packed {
    logic [CRC_W-1:0][CRC_W-1:0]        state_taps;
    logic [CRC_W-1:0][IMAGE_WORD_W-1:0] data_taps;
  } crc_taps_t;

  function automatic crc_t crc_serial(input crc_t state_in, input word_t data, input int bits);
    crc_t value;
    value = state_in;
    for (int i = 0; i < bits; i++) begin
      value = (value >> 1) ^ ((value[0] ^ data[i]) ? CRC_POLY_REFLECTED : '0);
    end
    return value;
  endfunction

  function automatic crc_taps_t crc_taps(input int bits);
    crc_taps_t taps;
    crc_t      response;
    taps = '0;
    for (int k = 0; k < CRC_W; k++) begin
      response = crc_serial(crc_t'(1) << k, '0, bits);
      for (int j = 0; j < CRC_W; j++) begin
        taps.state_taps[j][k] = response[j];
      end
    end
    for (int i = 0; i < bits; i++) begin
      response = crc_serial('0, word_t'(1) << i, bits);
      for (int j = 0; j < CRC_W; j++) begin
        taps.data_taps[j][i] = response[j];
      end
    end
    return taps;
  endfunction

  localparam crc_taps_t WORD_TAPS = crc_taps(IMAGE_WORD_W);
  localparam crc_taps_t TAG_TAPS = crc_taps(TAG_W);

  function automatic crc_t crc_step(input crc_taps_t taps, input crc_t state_in, input word_t data);
    crc_t value;
    for (int j = 0; j < CRC_W; j++) begin
      value[j] = ^(state_in & taps.state_taps[j]) ^ ^(data & taps.data_taps[j]);
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Word writes and CRC
  // ---------------------------------------------------------------------------
  // A format-0 image holds 4 bank words of padding beyond the last one, which
  // are counted and checked but not written.
  logic [COEF_ADDR_W-1:0] word_addr;
  logic                   word_in_bank;
  logic                   crc_advance;
  logic [      CRC_W-1:0] crc;

  assign word_in_bank = word_addr <= COEF_ADDR_W'(COEF_WORDS - 1);
  assign crc_advance  = beat_held && (format == 1'(OFS_FORMAT_1) || half_sel == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_addr <= '0;
      crc       <= CRC_INIT;
    end else if (state == S_IDLE) begin
      word_addr <= '0;
      crc       <= CRC_INIT;
    end else if (state == S_TAG) begin
      crc <= crc_step(TAG_TAPS, crc, word_t'(OFS_FORMAT1_TAG));
    end else begin
      if (beat_held) begin
        word_addr <= word_addr + 1'b1;
      end
      if (crc_advance) begin
        crc <= crc_step(WORD_TAPS, crc, image_word);
      end
    end
  end

  assign ofs.wr_valid = beat_held && word_in_bank;
  assign ofs.wr_addr  = word_addr;
  assign ofs.wr_data  = bank_word;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic image_complete;

  assign image_complete = beats_taken == image_beats && !beat_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
    end else begin
      case (state)
        S_IDLE: begin
          if (start) begin
            state <= S_REQUEST;
          end
        end
        S_REQUEST: begin
          if (ofs.grant) begin
            state <= S_LOAD;
          end
        end
        S_LOAD: begin
          if (image_complete) begin
            state <= (format == 1'(OFS_FORMAT_1)) ? S_TAG : S_DONE;
          end
        end
        S_TAG: begin
          state <= S_DONE;
        end
        S_DONE: begin
          state <= S_IDLE;
        end
        default: begin
          state <= S_IDLE;
        end
      endcase
    end
  end

  assign ofs.req        = state == S_REQUEST;
  assign ofs.req_bank   = bank;
  assign ofs.req_format = format;
  assign ofs.done       = state == S_DONE;
  assign ofs.ok         = !read_error && ~crc == expected;

  assign busy           = state != S_IDLE;
  assign load_done      = state == S_DONE;

  // ---------------------------------------------------------------------------
  // Unused write channels
  // ---------------------------------------------------------------------------
  assign axi.awvalid    = 1'b0;
  assign axi.awid       = AXI_ID_OFS;
  assign axi.awaddr     = '0;
  assign axi.awlen      = '0;
  assign axi.wvalid     = 1'b0;
  assign axi.wdata      = '0;
  assign axi.wstrb      = '0;
  assign axi.wlast      = 1'b0;
  assign axi.bready     = 1'b1;

endmodule
