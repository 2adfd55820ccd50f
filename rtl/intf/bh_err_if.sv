// =============================================================================
// bh_err_if.sv : error event from a unit to the error log
// =============================================================================

interface bh_err_if;
  import bh_pkg::*;

  // count events this cycle and type_mask holds the type of each. The
  // lowest type among them is given in err_type, addr and src_id.
  logic                    valid;
  logic [ERR_EVENTS_W-1:0] count;
  logic [ERR_TYPES-1:0]    type_mask;
  err_type_e               err_type;
  logic [ADDR_W-1:0]       addr;
  logic [NODEID_W-1:0]     src_id;

  modport src(
      output valid,
      output count,
      output type_mask,
      output err_type,
      output addr,
      output src_id
  );
  modport log(
      input valid,
      input count,
      input type_mask,
      input err_type,
      input addr,
      input src_id
  );
endinterface
