// Tile testbench reference model

package tb_tile_pkg;

  import obm_pkg::*;

  localparam int unsigned MAXW = OBM_MAX_WIDTH;
  typedef logic [MAXW-1:0] word_t;

  // One test operation of a run
  typedef struct {
    int unsigned element;
    bit          write;
    bit          fetch;
    bit          compress;
    bit          last;
    bit          invert;
    int unsigned sig;
    int unsigned addr;
  } march_op_t;

  // TRSMarch run model: operation list, access counts, signatures and the fail mask
  class trs_model;
    int unsigned depth;
    int unsigned width;
    bit extended;
    march_op_t ops[$];
    int unsigned element_start[11];

    // Stuck-at cell, applied to the model memory
    bit fault_en;
    int unsigned fault_addr;
    int unsigned fault_bit;
    bit fault_value;

    function new(int unsigned depth, int unsigned width, bit extended);
      this.depth = depth;
      this.width = width;
      this.extended = extended;
      fault_en = 0;
      build();
    endfunction

    // List the operations element by element
    function void build();
      int unsigned sig_of[10] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9};
      bit scan2[10] = '{0, 1, 0, 1, 0, 0, 1, 0, 1, 0};
      bit inverted[10] = '{0, 0, 1, 1, 0, 0, 0, 1, 1, 0};
      ops.delete();
      for (int unsigned e = 0; e < 10; e++) begin
        element_start[e] = ops.size();
        for (int unsigned i = 0; i < depth; i++) begin
          int unsigned a = (e >= 5) ? depth - 1 - i : i;
          bit at_last = (i == depth - 1);
          march_op_t op;
          op = '{element: e, write: 0, fetch: 0, compress: 0, last: 0, invert: inverted[e],
                 sig: sig_of[e], addr: a};
          if (!scan2[e]) begin
            op.compress = 1;
            op.last = at_last;
            ops.push_back(op);
          end else begin
            if (extended) begin
              op.compress = 1;
              op.last = at_last;
              ops.push_back(op);
            end
            op.compress = 0;
            op.last = 0;
            op.fetch = 1;
            ops.push_back(op);
            op.fetch = 0;
            op.write = 1;
            ops.push_back(op);
          end
        end
      end
      element_start[10] = ops.size();
    endfunction

    function int unsigned reads();
      return extended ? 14 * depth : 10 * depth;
    endfunction

    function int unsigned writes();
      return 4 * depth;
    endfunction

    // Cycles with no mission traffic: one per operation plus one gap per write-back
    function int unsigned idle_cycles();
      return reads() + 2 * writes();
    endfunction

    function word_t mask_w();
      return (width == MAXW) ? '1 : ((word_t'(1) << width) - 1);
    endfunction

    function word_t stuck(int unsigned a, word_t w);
      word_t r = w;
      if (fault_en && a == fault_addr) r[fault_bit] = fault_value;
      return r;
    endfunction

    function word_t misr_step(word_t s, word_t d);
      word_t poly = obm_misr_pkg::obm_misr_poly(width);
      word_t n;
      n = (s << 1) ^ (s[width-1] ? poly : '0) ^ d;
      return n & mask_w();
    endfunction

    // Run the march on mem up to op_limit operations; return the mask of compares
    // whose closing read is below close_limit
    function obm_fail_mask_t run(ref word_t mem[], input int unsigned op_limit,
                                 input int unsigned close_limit, output int unsigned first);
      word_t sig_value[10];
      word_t misr;
      word_t fetched;
      obm_fail_mask_t mask;
      int unsigned cmp_of[10] = '{0, 0, 1, 2, 3, 0, 4, 5, 6, 7};
      int unsigned ref_of[10] = '{0, 0, 0, 2, 2, 0, 5, 5, 7, 7};
      bit compares[10] = '{0, 1, 1, 1, 1, 0, 1, 1, 1, 1};
      mask = '0;
      misr = word_t'(1);
      for (int unsigned k = 0; k < op_limit && k < ops.size(); k++) begin
        march_op_t op = ops[k];
        if (op.write) begin
          mem[op.addr] = stuck(op.addr, ~fetched & mask_w());
        end else begin
          word_t d = stuck(op.addr, mem[op.addr]);
          if (op.fetch) fetched = d;
          if (op.compress) begin
            misr = misr_step(misr, op.invert ? (~d & mask_w()) : d);
            if (op.last) begin
              sig_value[op.sig] = misr;
              misr = word_t'(1);
              if (compares[op.sig] && k < close_limit) begin
                if (sig_value[op.sig] != sig_value[ref_of[op.sig]]) mask[cmp_of[op.sig]] = 1'b1;
              end
            end
          end
        end
      end
      first = 0;
      for (int i = OBM_NUM_CMP - 1; i >= 0; i--) if (mask[i]) first = i;
      return mask;
    endfunction
  endclass

endpackage
