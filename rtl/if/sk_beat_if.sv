// =============================================================================
// sk_beat_if.sv : accepted LLR packet beats into ingest
// =============================================================================
interface sk_beat_if;
  import sk_pkg::*;

  logic                 valid;
  logic                 ready;
  logic [IN_DATA_W-1:0] data;
  logic                 last;

  modport src(output valid, output data, output last, input ready);
  modport dst(input valid, input data, input last, output ready);
  modport mon(input valid, input data, input last, input ready);

endinterface
