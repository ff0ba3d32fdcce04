// =============================================================================
// sk_app_load_if.sv : load-stage claims and column writes into APP half banks
// =============================================================================
interface sk_app_load_if;
  import sk_pkg::*;

  // claim, one per job in job order, held until ready
  logic                    claim_valid;
  claim_need_e             claim_need;
  logic                    claim_ready;
  sides_t                  claim_sides;
  bank_index_t             claim_index;

  // one column a cycle into the half banks being loaded, never back-pressured;
  // a half job's lanes sit at data[Zc-1:0] whichever side it was given
  logic                    valid;
  logic        [COL_W-1:0] col;
  app_t        [LANES-1:0] data;

  // the loading job's last column has been written
  logic                    done;

  modport loader(
      output claim_valid, claim_need,
      input claim_ready, claim_sides, claim_index,
      output valid, col, data, done
  );

  modport banks(
      input claim_valid, claim_need,
      output claim_ready, claim_sides, claim_index,
      input valid, col, data, done
  );

  modport mon(
      input claim_valid, claim_need, claim_ready, claim_sides, claim_index,
      input valid, col, data, done
  );

endinterface
