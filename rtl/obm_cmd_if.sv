// Test network command link

interface obm_cmd_if;
  import obm_pkg::*;

  logic     valid;
  obm_cmd_t cmd;

  modport src(output valid, output cmd);
  modport dst(input valid, input cmd);
endinterface
