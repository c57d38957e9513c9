// Logic BIST probe tests

task automatic obl_run_probe(string name);
  /* verilator no_inline_task */
  case (name)
    default: error($sformatf("unknown probe %s", name));
  endcase
endtask
