// =============================================================================
// sk_cbuf_if.sv : circular-buffer beat gather, combiner to rate recovery
// =============================================================================
interface sk_cbuf_if;
  import sk_pkg::*;

  // request: the sums of positions 32*req_beat .. 32*req_beat+31
  logic                    req_valid;
  logic                    req_ready;
  logic                    req_store;
  logic [       POS_W-6:0] req_beat;

  // response, in request order
  logic                    rsp_valid;
  logic                    rsp_ready;
  sum_t [LLR_PER_BEAT-1:0] rsp_sum;
  logic [LLR_PER_BEAT-1:0] rsp_hit;

  // the load stage hands a store back when its walk is complete
  logic                    release_valid;
  logic                    release_store;

  modport load(
      output req_valid, req_store, req_beat,
      input req_ready,
      input rsp_valid, rsp_sum, rsp_hit,
      output rsp_ready,
      output release_valid, release_store
  );

  modport store(
      input req_valid, req_store, req_beat,
      output req_ready,
      output rsp_valid, rsp_sum, rsp_hit,
      input rsp_ready,
      input release_valid, release_store
  );

  modport mon(
      input req_valid, req_store, req_beat, req_ready,
      input rsp_valid, rsp_sum, rsp_hit, rsp_ready,
      input release_valid, release_store
  );

endinterface
