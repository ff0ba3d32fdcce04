// =============================================================================
// sk_trace_if.sv : trace words handed on with a job
// =============================================================================
// Valid with the job handshake that it accompanies. Words of iterations that
// did not run, and every word of a job without a decode, are 0.
interface sk_trace_if;
  import sk_pkg::*;

  trace_t words;

  modport src(output words);
  modport dst(input words);
  modport mon(input words);

endinterface
