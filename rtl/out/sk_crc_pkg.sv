// =============================================================================
// sk_crc_pkg.sv : codeblock and transport-block CRCs over beats
// =============================================================================
package sk_crc_pkg;
  import sk_pkg::*;

  localparam int CRC_W = 24;

  localparam logic [CRC_W-1:0] POLY_24A = 24'h864CFB;
  localparam logic [CRC_W-1:0] POLY_24B = 24'h800063;
  localparam logic [CRC_W-1:0] POLY_16 = 24'h001021;

  typedef logic [CRC_W-1:0] crc_t;
  typedef logic [OUT_DATA_W-1:0] beat_t;

  typedef struct packed {
    logic [CRC_W-1:0][CRC_W-1:0]      state_taps;
    logic [CRC_W-1:0][OUT_DATA_W-1:0] data_taps;
  } crc_taps_t;

  // ---------------------------------------------------------------------------
  // Bit-serial definition, first bit first
  // ---------------------------------------------------------------------------
  // Only evaluated at elaboration. A CRC16 state lives in the low 16 bits.
  function automatic crc_t crc_bit(input crc_t state_in, input logic data,
                                   input logic [1:0] crc_type);
    crc_t value;
    logic feedback;
    value    = state_in;
    feedback = ((crc_type == CRC_16) ? value[15] : value[CRC_W-1]) ^ data;
    value    = value << 1;
    if (crc_type == CRC_16) begin
      value[CRC_W-1:16] = '0;
    end
    if (feedback) begin
      value = value ^ ((crc_type == CRC_24A) ? POLY_24A : (crc_type == CRC_24B) ? POLY_24B : POLY_16);
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Taps of one beat
  // ---------------------------------------------------------------------------
  // The update is linear in the state and the data, so each bit of the next
  // state is the parity of fixed taps, and one XOR tree replaces a chain of 64
  // dependent steps that does not fit the clock.
  function automatic crc_taps_t crc_taps(input logic [1:0] crc_type);
    crc_taps_t taps;
    crc_t      response;
    taps = '0;
    for (int k = 0; k < CRC_W; k++) begin
      response = crc_t'(1) << k;
      for (int i = 0; i < OUT_DATA_W; i++) begin
        response = crc_bit(response, 1'b0, crc_type);
      end
      for (int j = 0; j < CRC_W; j++) begin
        taps.state_taps[j][k] = response[j];
      end
    end
    for (int b = 0; b < OUT_DATA_W; b++) begin
      response = '0;
      for (int i = 0; i < OUT_DATA_W; i++) begin
        response = crc_bit(response, i == b, crc_type);
      end
      for (int j = 0; j < CRC_W; j++) begin
        taps.data_taps[j][b] = response[j];
      end
    end
    return taps;
  endfunction

  function automatic crc_t crc_apply(input crc_taps_t taps, input crc_t state_in,
                                     input beat_t data);
    crc_t value;
    for (int j = 0; j < CRC_W; j++) begin
      value[j] = ^(state_in & taps.state_taps[j]) ^ ^(data & taps.data_taps[j]);
    end
    return value;
  endfunction

endpackage
