// Isolation, interrupt coalescing, firmware register and random tests

class tb_tests_iso extends tb_tests;
  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task run_named(string name, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
endclass
