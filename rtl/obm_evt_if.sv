// Test network event link

interface obm_evt_if;
  import obm_pkg::*;

  logic     valid;
  logic     ready;
  obm_evt_t evt;

  modport src(output valid, output evt, input ready);
  modport dst(input valid, input evt, output ready);
  modport mon(input valid, input evt, input ready);
endinterface
