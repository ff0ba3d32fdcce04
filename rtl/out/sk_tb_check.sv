// =============================================================================
// sk_tb_check.sv : transport-block contexts and TB CRC
// =============================================================================
module sk_tb_check
  import sk_pkg::*;
  import sk_crc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job being handled by the output stage
    input logic                        mark,
    input logic         [TB_CTX_W-1:0] tb_context,
    input logic         [    CB_W-1:0] cb_index,
    input logic         [    CB_W-1:0] cb_count,
    input logic         [    KP_W-1:0] kprime,
    input logic         [         1:0] crc_type,
    input status_code_e                code,

    // running CRC over the job's part
    input logic                  start,
    input logic                  beat_valid,
    input logic [OUT_DATA_W-1:0] beat_data,
    input logic [           2:0] beat_pad,

    // TB step of the job
    input  logic               step,
    output logic [FLAGS_W-1:0] flags,

    output logic [TB_CONTEXTS-1:0] context_open
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int PADS = 8;

  // ===========================================================================
  // CRC over one beat with trailing zero bytes removed
  // ===========================================================================
  // A part's last beat can end at any byte. Its unused bytes are zeroed and the
  // whole beat goes through one XOR tree. Trailing zeros only multiply the
  // state by x^(8 pad), which the unshift below undoes. It is the inverse of
  // that many zero steps and exists because both generators have a constant
  // term. The taps of both are computed at elaboration.
  typedef logic [PADS-1:0][CRC_W-1:0][CRC_W-1:0] unshift_taps_t;

  // inverse of a step with a zero data bit
  function automatic crc_t crc_unstep(input crc_t state_in, input logic crc16);
    crc_t value;
    logic feedback;
    value    = state_in;
    feedback = value[0];
    if (feedback) begin
      value = value ^ (crc16 ? POLY_16 : POLY_24A);
    end
    value = value >> 1;
    if (feedback && crc16) begin
      value[15] = 1'b1;
    end else if (feedback) begin
      value[CRC_W-1] = 1'b1;
    end
    return value;
  endfunction

  function automatic unshift_taps_t unshift_taps(input logic crc16);
    unshift_taps_t taps;
    crc_t          response;
    taps = '0;
    for (int pad = 0; pad < PADS; pad++) begin
      for (int k = 0; k < CRC_W; k++) begin
        response = crc_t'(1) << k;
        for (int i = 0; i < 8 * pad; i++) begin
          response = crc_unstep(response, crc16);
        end
        for (int j = 0; j < CRC_W; j++) begin
          taps[pad][j][k] = response[j];
        end
      end
    end
    return taps;
  endfunction

  localparam crc_taps_t BEAT_24A = crc_taps(CRC_24A);
  localparam crc_taps_t BEAT_16 = crc_taps(CRC_16);
  localparam unshift_taps_t UNSHIFT_24A = unshift_taps(1'b0);
  localparam unshift_taps_t UNSHIFT_16 = unshift_taps(1'b1);

  function automatic crc_t unshift_apply(input unshift_taps_t taps, input crc_t state_in,
                                         input logic [2:0] pad);
    crc_t value;
    for (int j = 0; j < CRC_W; j++) begin
      value[j] = ^(state_in & taps[pad][j]);
    end
    return value;
  endfunction

  // ===========================================================================
  // Contexts
  // ===========================================================================
  typedef struct packed {
    logic            open;
    logic [CB_W-1:0] next_index;
    logic [CB_W-1:0] count;
    logic [KP_W-1:0] kprime;
    crc_t            crc;
    logic            incomplete;
  } context_t;

  context_t [TB_CONTEXTS-1:0] contexts;
  context_t                   current;
  crc_t                       running;

  assign current = contexts[tb_context];

  for (genvar c = 0; c < TB_CONTEXTS; c++) begin : g_open
    assign context_open[c] = contexts[c].open;
  end

  // ===========================================================================
  // Running CRC
  // ===========================================================================
  logic  use_crc16;
  beat_t masked;
  crc_t  shifted_24a;
  crc_t  shifted_16;
  crc_t  running_next;

  // CRC16 serves only a TB of one codeblock that names it
  assign use_crc16 = (cb_count == CB_W'(1)) && (crc_type == CRC_16);

  always_comb begin
    for (int i = 0; i < OUT_DATA_W; i++) begin
      masked[i] = beat_data[i] && ((i / 8) < (PADS - int'(beat_pad)));
    end
  end

  assign shifted_24a = crc_apply(BEAT_24A, running, masked);
  assign shifted_16 = crc_apply(BEAT_16, running, masked);
  assign running_next = use_crc16 ? unshift_apply(
      UNSHIFT_16, shifted_16, beat_pad
  ) : unshift_apply(
      UNSHIFT_24A, shifted_24a, beat_pad
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= '0;
    end else if (start) begin
      running <= (cb_index == '0) ? '0 : current.crc;
    end else if (beat_valid) begin
      running <= running_next;
    end
  end

  // ===========================================================================
  // TB step
  // ===========================================================================
  logic applies;
  logic first;
  logic last;
  logic decoded;
  logic continues;
  logic incomplete;

  assign applies = mark && (code != ST_INVALID);
  assign first = cb_index == '0;
  assign last = cb_index == cb_count - CB_W'(1);
  assign decoded = code == ST_DECODED;
  assign continues  = current.open && (cb_index == current.next_index)
                      && (cb_count == current.count) && (kprime == current.kprime);
  assign incomplete = !decoded || (!first && (!continues || current.incomplete));

  always_comb begin
    flags = '0;
    if (applies) begin
      flags[FL_TB_CLOSED]     = last;
      flags[FL_TB_INCOMPLETE] = (first && current.open) || (last && incomplete);
      flags[FL_TB_CRC_FAIL]   = last && !incomplete && (running != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      contexts <= '0;
    end else if (step && applies) begin
      contexts[tb_context] <= '{
          open: !last,
          next_index: cb_index + CB_W'(1),
          count: cb_count,
          kprime: kprime,
          crc: running,
          incomplete: incomplete
      };
    end
  end

endmodule
