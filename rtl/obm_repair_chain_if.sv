// Loader to repair chain shifter

interface obm_repair_chain_if;
  import obm_repair_pkg::*;

  // Operation, held until taken
  logic          req;
  obr_chain_op_e op;
  logic          bit_in;
  logic          gnt;

  // One-cycle acknowledge after the strobe, with the bit shifted out for a shift
  logic          ack;
  logic          bit_out;

  modport loader(
      output req,
      output op,
      output bit_in,
      input gnt,
      input ack,
      input bit_out
  );

  modport chain(
      input req,
      input op,
      input bit_in,
      output gnt,
      output ack,
      output bit_out
  );
endinterface
