// Gate-level testbench macro counters

package obm_gl_pkg;

  // Accesses at each fakeram7 macro, keyed by its geometry
  longint macro_reads[int];
  longint macro_writes[int];
  longint macro_unknown[int];
  int macro_instances[int];

  function automatic int macro_key(int unsigned words, int unsigned bits);
    return int'(words * 1000 + bits);
  endfunction

  function automatic int macro_register(int unsigned words, int unsigned bits);
    int key = macro_key(words, bits);
    if (!macro_instances.exists(key)) begin
      macro_instances[key] = 0;
      macro_reads[key] = 0;
      macro_writes[key] = 0;
      macro_unknown[key] = 0;
    end
    macro_instances[key]++;
    return key;
  endfunction

endpackage
