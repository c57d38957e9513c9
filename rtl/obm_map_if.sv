// Wrapper map and conflict status to the sequencer

interface obm_map_if #(
    parameter int unsigned AW = 6
);
  // Map state, from wrapper registers
  logic          dirty;
  logic [AW-1:0] edge_addr;
  logic          edge_down;

  // Per-cycle conflict reports
  logic          mw_accept;
  logic          fetch_live;
  logic          fetch_kill;
  logic          wb_refused;
  logic          m_rst;

  // Sequencer state seen by the wrapper
  logic          reorg;
  logic          drop;

  modport wrap(
      output dirty,
      output edge_addr,
      output edge_down,
      output mw_accept,
      output fetch_live,
      output fetch_kill,
      output wb_refused,
      output m_rst,
      input reorg,
      input drop
  );

  modport seq(
      input dirty,
      input edge_addr,
      input edge_down,
      input mw_accept,
      input fetch_live,
      input fetch_kill,
      input wb_refused,
      input m_rst,
      output reorg,
      output drop
  );

  modport mon(
      input dirty,
      input edge_addr,
      input edge_down,
      input mw_accept,
      input fetch_live,
      input fetch_kill,
      input wb_refused,
      input m_rst,
      input reorg,
      input drop
  );
endinterface
