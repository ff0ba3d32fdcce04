// =============================================================================
// sk_ofs_load_if.sv : offset table loader to the offset banks
// =============================================================================
interface sk_ofs_load_if (
    input logic clk,
    input logic rst_n
);
  import sk_pkg::*;

  // bank request, held until granted; a bank locked by a decode is granted at its end
  logic                  req;
  logic                  req_bank;
  logic                  grant;

  // image words in order, 16 offsets each, low nibble first
  logic                  wr_valid;
  logic [OFS_ADDR_W-1:0] wr_addr;
  logic [OFS_WORD_W-1:0] wr_data;

  // end of load, with the checksum result
  logic                  done;
  logic                  ok;

  // bank state, for status registers
  logic [           1:0] bank_valid;
  logic [           1:0] bank_loading;

  modport loader(
      output req, req_bank,
      input grant,
      output wr_valid, wr_addr, wr_data,
      output done, ok,
      input bank_valid, bank_loading
  );

  modport banks(
      input req, req_bank,
      output grant,
      input wr_valid, wr_addr, wr_data,
      input done, ok,
      output bank_valid, bank_loading
  );

  modport mon(
      input req, req_bank, grant, wr_valid, wr_addr, wr_data, done, ok, bank_valid, bank_loading
  );

endinterface
