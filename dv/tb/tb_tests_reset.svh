// Reset, shutdown and mode-change tests

class tb_tests_reset extends tb_tests;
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
