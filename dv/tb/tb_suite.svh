// Test selection by name across the test classes

task automatic run_test(tb_env env, string name);
  tb_tests classes[$];
  tb_tests_err err_tests = new(env);
  tb_tests_reset reset_tests = new(env);
  tb_tests_perf perf_tests = new(env);
  tb_tests_share share_tests = new(env);
  tb_tests_iso iso_tests = new(env);
  tb_tests_path path_tests = new(env);
  tb_tests_cov cov_tests = new(env);
  tb_tests_state state_tests = new(env);
  tb_tests_window window_tests = new(env);
  tb_tests_rules rules_tests = new(env);
  tb_tests_atc atc_tests = new(env);
  tb_tests_vatc vatc_tests = new(env);
  tb_tests_vprp vprp_tests = new(env);
  tb_tests_vtx vtx_tests = new(env);
  tb_tests_vxlat vxlat_tests = new(env);
  tb_tests_vh2c vh2c_tests = new(env);
  tb_tests_vlost vlost_tests = new(env);
  tb_tests_vpark vpark_tests = new(env);
  tb_tests_vshare vshare_tests = new(env);
  tb_tests_vshare2 vshare2_tests = new(env);
  tb_tests_vexpr vexpr_tests = new(env);
  tb_tests main_tests = new(env);
  bit found = 0;
  classes = '{main_tests, err_tests, reset_tests, perf_tests, share_tests, iso_tests, path_tests,
               cov_tests, state_tests, window_tests, rules_tests, atc_tests, vatc_tests, vprp_tests,
               vtx_tests,
               vxlat_tests, vh2c_tests, vlost_tests, vpark_tests, vshare_tests,
               vshare2_tests, vexpr_tests};
  foreach (classes[i]) begin
    classes[i].run_named(name, found);
    if (found) return;
  end
  tb_fail($sformatf("no test named %s", name));
endtask
