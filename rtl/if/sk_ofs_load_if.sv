// =============================================================================
// sk_ofs_load_if.sv : offset table loader to the offset banks
// =============================================================================
interface sk_ofs_load_if;
  import sk_pkg::*;

  // bank request, held until granted; a bank locked by a decode is granted at its end
  logic                   req;
  logic                   req_bank;
  logic                   req_format;
  logic                   grant;

  // bank words in address order, COEF_PER_WORD entries each, lowest entry in
  // the low byte; a format-0 image arrives with every weight code 0
  logic                   wr_valid;
  logic [COEF_ADDR_W-1:0] wr_addr;
  logic [COEF_WORD_W-1:0] wr_data;

  // end of load, with the checksum result
  logic                   done;
  logic                   ok;

  // bank state, for status registers; a format bit is 1 only on a valid
  // bank that holds a format-1 image
  logic [            1:0] bank_valid;
  logic [            1:0] bank_format;

  modport loader(
      output req, req_bank, req_format,
      input grant,
      output wr_valid, wr_addr, wr_data,
      output done, ok,
      input bank_valid, bank_format
  );

  modport banks(
      input req, req_bank, req_format,
      output grant,
      input wr_valid, wr_addr, wr_data,
      input done, ok,
      output bank_valid, bank_format
  );

  modport mon(
      input req, req_bank, req_format, grant, wr_valid, wr_addr, wr_data, done, ok, bank_valid,
      bank_format
  );

endinterface
