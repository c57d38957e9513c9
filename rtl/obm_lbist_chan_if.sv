// Stream to sequencer and decompressor: channel bits of the next step

interface obm_lbist_chan_if #(
    parameter int unsigned NUM_INPUTS = 8
);

  // Bits of the next step, held until a step takes them
  logic                  valid;
  logic [NUM_INPUTS-1:0] bits;

  modport stream(output valid, output bits);

  modport sink(input valid, input bits);
endinterface
