// Loader to fuse controller: one word read or one record program at a time

interface obm_repair_fuse_if #(
    parameter int unsigned AW = 8
);
  import obm_repair_pkg::*;

  // Operation, held until done
  logic             req;
  obr_fuse_op_e     op;
  logic [AW-1:0]    word;
  obr_record_t      record;

  // One-cycle completion with its result
  logic             done;
  obr_fuse_result_e result;
  obr_record_t      data;
  logic             corrected;
  obr_fuse_word_t   raw;

  modport loader(
      output req,
      output op,
      output word,
      output record,
      input done,
      input result,
      input data,
      input corrected,
      input raw
  );

  modport fuse(
      input req,
      input op,
      input word,
      input record,
      output done,
      output result,
      output data,
      output corrected,
      output raw
  );
endinterface
