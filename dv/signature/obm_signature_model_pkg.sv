// Signature reference model

package obm_signature_model_pkg;
  import obm_pkg::*;

  localparam int unsigned MAX_W = OBM_MAX_WIDTH;
  typedef logic [MAX_W-1:0] word_t;

  // Generator of one bench, so benches do not share a stream
  class obm_prng extends obm_tb_pkg::obm_tb_prng;
    function new(int unsigned seed);
      super.new(seed);
    endfunction

    // Draw the full model width on every call, so the stream of a seed does not depend on the width
    function word_t word(int unsigned width);
      return word_t'(super.word(MAX_W)) & ((word_t'(1) << width) - 1);
    endfunction
  endclass

  // Cycle model of one signature unit, signatures by polynomial long division
  class obm_signature_model;
    int unsigned width;
    bit extended_en;
    logic [MAX_W:0] modulus;
    word_t reference;
    word_t words[$];
    bit stopped;
    obm_fail_mask_t mask;
    bit pending;
    bit pending_fail;
    int unsigned pending_point;

    // Scenario counters
    int unsigned compares;
    int unsigned mismatches;

    function new(int unsigned build_width, bit build_extended);
      logic [MAX_W-1:0] low_terms;
      width = build_width;
      extended_en = build_extended;
      low_terms = obm_misr_pkg::obm_misr_poly(width);
      modulus = {1'b0, low_terms} | ((MAX_W + 1)'(1) << width);
      reset();
    endfunction

    function void reset();
      stopped   = 1'b1;
      reference = '0;
      words.delete();
      mask = '0;
      pending = 1'b0;
    endfunction

    // Remainder of seed * x^L + sum(words[i] * x^(L-1-i)) over the modulus
    function word_t signature();
      int unsigned length = words.size();
      bit dividend[];
      logic [MAX_W:0] remainder = '0;
      dividend = new[length + width];
      foreach (dividend[k]) dividend[k] = 1'b0;
      dividend[length] = 1'b1;
      for (int unsigned i = 0; i < length; i++) begin
        for (int unsigned j = 0; j < width; j++) begin
          if (words[i][j]) dividend[j+length-1-i] ^= 1'b1;
        end
      end
      for (int k = int'(length + width) - 1; k >= 0; k--) begin
        remainder = (remainder << 1) | (MAX_W + 1)'(dividend[k]);
        if (remainder[width]) remainder ^= modulus;
      end
      return remainder[MAX_W-1:0];
    endfunction

    // Signature roles
    static function bit inverted(obm_sig_e id);
      return id inside {SIG_S2, SIG_S2B, SIG_S5, SIG_S5B};
    endfunction

    static function bit loads_reference(obm_sig_e id);
      return id inside {SIG_S1, SIG_S2, SIG_S3, SIG_S4, SIG_S5, SIG_S6};
    endfunction

    function bit compared(obm_sig_e id);
      if (id inside {SIG_S1B, SIG_S2B, SIG_S4B, SIG_S5B}) return extended_en;
      return id inside {SIG_S2, SIG_S3, SIG_S5, SIG_S6};
    endfunction

    static function int unsigned compare_point(obm_sig_e id);
      case (id)
        SIG_S1B: return 0;
        SIG_S2:  return 1;
        SIG_S2B: return 2;
        SIG_S3:  return 3;
        SIG_S4B: return 4;
        SIG_S5:  return 5;
        SIG_S5B: return 6;
        SIG_S6:  return 7;
        default: return 0;
      endcase
    endfunction

    function bit accepts(bit start, bit stop, bit valid, obm_tag_t tag);
      return valid && tag.compress && !stopped && !start && !stop;
    endfunction

    // Busy as seen before the clock edge of this cycle
    function bit busy(bit start, bit stop, bit valid, obm_tag_t tag);
      return pending || (accepts(start, stop, valid, tag) && tag.last && compared(tag.sig));
    endfunction

    function int unsigned first_pair();
      for (int unsigned k = 0; k < OBM_NUM_CMP; k++) begin
        if (mask[k]) return k;
      end
      return 0;
    endfunction

    // Advance one clock edge
    function void step(bit start, bit stop, bit valid, obm_tag_t tag, word_t data);
      bit take = accepts(start, stop, valid, tag);
      word_t closing;
      if (start) begin
        stopped   = 1'b0;
        reference = '0;
        words.delete();
        mask = '0;
        pending = 1'b0;
        return;
      end
      if (stop) begin
        stopped = 1'b1;
        words.delete();
        pending = 1'b0;
        return;
      end
      if (pending && pending_fail) mask[pending_point] = 1'b1;
      pending = 1'b0;
      if (!take) return;
      words.push_back(inverted(tag.sig) ? ~data & ((word_t'(1) << width) - 1) : data);
      if (!tag.last) return;
      closing = signature();
      words.delete();
      if (compared(tag.sig)) begin
        pending = 1'b1;
        pending_point = compare_point(tag.sig);
        pending_fail = closing != reference;
        compares++;
        if (pending_fail) mismatches++;
      end
      if (loads_reference(tag.sig)) reference = closing;
    endfunction
  endclass

endpackage
