// Session to stream: the window of the session's words and stream errors

interface obm_lbist_stream_if;

  // Session to stream: flush at a session's start, and open while words may be taken
  logic flush;
  logic open;

  // Stream to session, one-cycle strobes sampled like an abort
  logic header_error;
  logic starved;

  modport session(output flush, output open, input header_error, input starved);

  modport stream(input flush, input open, output header_error, output starved);
endinterface
