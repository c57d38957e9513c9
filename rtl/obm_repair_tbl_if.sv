// Repair table port of one user

interface obm_repair_tbl_if #(
    parameter int unsigned AW = 7
);
  import obm_repair_pkg::*;

  // Request, held until granted
  logic          req;
  logic          we;
  logic [AW-1:0] addr;
  obr_row_t      wdata;

  // Grant in the request cycle, read data with rvalid one cycle later. The data is valid in
  // the rvalid cycle only and must be taken there.
  logic          gnt;
  logic          rvalid;
  obr_row_t      rdata;

  modport user(
      output req,
      output we,
      output addr,
      output wdata,
      input gnt,
      input rvalid,
      input rdata
  );

  modport store(
      input req,
      input we,
      input addr,
      input wdata,
      output gnt,
      output rvalid,
      output rdata
  );
endinterface
