// Logic BIST pattern stream source

`ifndef OBM_LBIST_STREAM_SRC_SVH
`define OBM_LBIST_STREAM_SRC_SVH

// Source side of the pattern stream
interface obm_lbist_pd_if (
    input logic clk
);
  logic        rst_n;
  logic        valid;
  logic        ready;
  logic [31:0] data;
  logic        cut_req;
  longint      cycle;
  longint      session_cycle;
endinterface

// One word of a record, and one word the block took
typedef struct {
  logic [31:0]        data;
  int                 record;
  int                 index;
  int                 kind;
  longint             at;
} obm_lbist_word_t;

typedef struct {
  logic [31:0] data;
  int          record;
  int          index;
  longint      cycle;
  longint      session_cycle;
} obm_lbist_take_t;

// Offers words on the falling edge and sees them taken just before the next rising edge. Each
// word has a release: at once, from the first cycle with cut_req_o high, or from a session
// cycle. Word i of a record is offered no earlier than i cycles after the record's release.
class obm_lbist_stream_src;
  typedef enum int {
    REL_NOW,
    REL_REQUEST,
    REL_SESSION
  } release_e;

  virtual obm_lbist_pd_if     vif;
  string                      name;
  int unsigned                half_period;

  // Words not yet taken, and every word taken since the last clear
  obm_lbist_word_t            pending      [$];
  obm_lbist_take_t            taken        [$];

  // Knobs: stall chance in per mille, a limit on the words given, junk after the last word
  int unsigned                stall_pm;
  int                         limit;
  bit                         junk;
  bit                         verbose;

  // Release cycle of the record at the head, absolute, -1 until released
  longint                     head_release;
  int                         head_record;
  int unsigned                stall_cycles;
  int unsigned                errors;

  function new(virtual obm_lbist_pd_if vif, int unsigned half_period = 5,
               string name = "stream");
    this.vif = vif;
    this.name = name;
    this.half_period = half_period;
    stall_pm = 0;
    limit = -1;
    junk = 1'b0;
    verbose = 1'b0;
    head_release = -1;
    head_record = -1;
    stall_cycles = 0;
    errors = 0;
  endfunction

  function automatic void error(string text);
    errors++;
    $display("[%0t] %s ERROR: %s", $time, name, text);
    obm_tb_pkg::stop_at_error($sformatf("TEST FAILED: %s, stopped at %0t", name, $time));
  endfunction

  // Forget every word and every take, and stop offering
  function automatic void clear();
    pending.delete();
    taken.delete();
    stall_pm = 0;
    limit = -1;
    junk = 1'b0;
    head_release = -1;
    head_record = -1;
    stall_cycles = 0;
  endfunction

  // Queue one record
  function automatic void push_record(int record, logic [31:0] words[$], release_e kind = REL_NOW,
                                      longint at = 0);
    foreach (words[i]) begin
      obm_lbist_word_t word;
      word.data = words[i];
      word.record = record;
      word.index = i;
      word.kind = int'(kind);
      word.at = at;
      pending.push_back(word);
    end
  endfunction

  function automatic int unsigned words_taken();
    return taken.size();
  endfunction

  // Release of the head record, decided in the cycle it first becomes due. A record released at a
  // session cycle counts from that cycle even when the record before it was still being taken.
  function automatic bit head_due();
    obm_lbist_word_t head = pending[0];
    longint cycle = vif.cycle;
    if (head.record != head_record) begin
      head_record = head.record;
      head_release = -1;
    end
    if (head_release < 0) begin
      case (head.kind)
        int'(REL_NOW): head_release = cycle;
        int'(REL_REQUEST): if (vif.cut_req === 1'b1) head_release = cycle;
        default: if (vif.session_cycle >= head.at) head_release = cycle - (vif.session_cycle - head.at);
      endcase
    end
    return head_release >= 0 && cycle >= head_release + head.index;
  endfunction

  task automatic run();
    /* verilator no_inline_task */
    vif.valid = 1'b0;
    vif.data = '0;
    forever begin
      bit offer;
      bit from_queue;
      @(negedge vif.clk);

      // Choose this cycle's word
      from_queue = pending.size() != 0 && (limit < 0 || int'(taken.size()) < limit);
      offer = from_queue ? head_due() : junk;
      if (offer && stall_pm != 0 && ($urandom % 1000) < stall_pm) begin
        offer = 1'b0;
        stall_cycles++;
      end
      vif.valid = offer;
      vif.data = offer && from_queue ? pending[0].data : $urandom;

      // See the take just before the rising edge
      #(half_period - 1);
      if (vif.rst_n === 1'b1 && offer && vif.ready === 1'b1) begin
        obm_lbist_take_t take;
        take.data = vif.data;
        take.record = from_queue ? pending[0].record : -1;
        take.index = from_queue ? pending[0].index : -1;
        take.cycle = vif.cycle;
        take.session_cycle = vif.session_cycle;
        taken.push_back(take);
        if (from_queue) void'(pending.pop_front());
        if (verbose)
          $display("[%0t] %s: word %08h of record %0d taken", $time, name, take.data, take.record);
      end
      if (vif.ready !== 1'b0 && vif.ready !== 1'b1) error("pd_ready_o is unknown");
    end
  endtask
endclass

`endif
