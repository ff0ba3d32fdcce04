// =============================================================================
// sk_input_pkg.sv : lane masks and channel saturation
// =============================================================================
package sk_input_pkg;
  import sk_pkg::*;

  typedef logic [LLR_PER_BEAT-1:0] lanes_t;

  // lanes of a beat whose position 32 beat + lane is below the limit
  function automatic lanes_t below(input logic [POS_W-6:0] beat, input logic [POS_W-1:0] limit);
    lanes_t mask;
    if (beat < limit[POS_W-1:5]) begin
      mask = '1;
    end else if (beat == limit[POS_W-1:5]) begin
      mask = (lanes_t'(1) << limit[4:0]) - lanes_t'(1);
    end else begin
      mask = '0;
    end
    return mask;
  endfunction

  // clamp to the channel range of -31 to 31
  function automatic ch_t sat_ch(input logic signed [SUM_W:0] value);
    if (value > (SUM_W + 1)'(CH_MAX)) begin
      return ch_t'(CH_MAX);
    end else if (value < -(SUM_W + 1)'(CH_MAX)) begin
      return ch_t'(-CH_MAX);
    end else begin
      return ch_t'(value);
    end
  endfunction

endpackage
