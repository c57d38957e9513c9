// Sequencer to wrapper test port with tagged read return

interface obm_test_if #(
    parameter int unsigned AW = 6,
    parameter int unsigned W  = 8
);
  import obm_pkg::*;

  // Operation, held by the sequencer until granted
  logic           req_valid;
  logic           req_write;
  logic [AW-1:0]  req_addr;
  logic           req_down;
  obm_tag_t       req_tag;
  logic           grant;

  // Raw read data, one cycle after a granted read
  logic           rd_valid;
  logic [W-1:0]   rd_data;
  obm_tag_t       rd_tag;

  modport seq(
      output req_valid,
      output req_write,
      output req_addr,
      output req_down,
      output req_tag,
      input grant,
      input rd_valid,
      input rd_data,
      input rd_tag
  );

  modport wrap(
      input req_valid,
      input req_write,
      input req_addr,
      input req_down,
      input req_tag,
      output grant,
      output rd_valid,
      output rd_data,
      output rd_tag
  );

  modport mon(
      input req_valid,
      input req_write,
      input req_addr,
      input req_down,
      input req_tag,
      input grant,
      input rd_valid,
      input rd_data,
      input rd_tag
  );
endinterface
