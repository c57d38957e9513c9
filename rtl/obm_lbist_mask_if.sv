// Stream to compactor: the mask of the next unload from the mask queue

interface obm_lbist_mask_if #(
    parameter int unsigned NUM_CHAINS = 64
);

  // Queue head, taken by the compactor on the step strobe mask_next
  logic                  valid;
  logic [NUM_CHAINS-1:0] mask;

  modport stream(output valid, output mask);

  modport compact(input valid, input mask);
endinterface
