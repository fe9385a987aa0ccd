// Throughput, latency, fair-share and FLR containment tests

class tb_tests_perf extends tb_tests;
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
