// Loader to repair chain shifter

interface obm_repair_chain_if;
  import obm_repair_pkg::*;

  // Operation, held until acknowledged
  logic          req;
  obr_chain_op_e op;
  logic          bit_in;

  // One-cycle acknowledge, with the bit shifted out for a shift
  logic          ack;
  logic          bit_out;

  modport loader(
      output req,
      output op,
      output bit_in,
      input ack,
      input bit_out
  );

  modport chain(
      input req,
      input op,
      input bit_in,
      output ack,
      output bit_out
  );
endinterface
