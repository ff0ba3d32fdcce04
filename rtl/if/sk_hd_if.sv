// =============================================================================
// sk_hd_if.sv : hard-decision buffer and trace slot writes from the decoder
// =============================================================================
interface sk_hd_if;
  import sk_pkg::*;

  // buffer reservation for a decode start
  logic        [              1:0] free;
  logic                            claim;
  logic                            claim_buf;

  // un-rotated hard decisions of one information column, written per side
  sides_t                          valid;
  logic                            buf_sel;
  logic        [        COL_W-1:0] col;
  logic        [        LANES-1:0] bits;

  // Trace slot writes, bit s for the slot of side s of buffer trace_buf. A
  // full job and a lower half job use the lower slot, an upper half job the
  // upper slot. trace_done marks the slot's last word of the decode as written.
  sides_t                          trace_valid;
  logic                            trace_buf;
  logic        [TRACE_INDEX_W-1:0] trace_index;
  trace_word_t [        SIDES-1:0] trace_word;
  sides_t                          trace_done;

  modport decoder(
      input free,
      output claim, claim_buf,
      output valid, buf_sel, col, bits,
      output trace_valid, trace_buf, trace_index, trace_word, trace_done
  );

  modport output_stage(
      output free,
      input claim, claim_buf,
      input valid, buf_sel, col, bits,
      input trace_valid, trace_buf, trace_index, trace_word, trace_done
  );

  modport mon(
      input free, claim, claim_buf, valid, buf_sel, col, bits,
      input trace_valid, trace_buf, trace_index, trace_word, trace_done
  );

endinterface
