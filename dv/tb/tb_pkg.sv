// Top-level testbench models, scoreboards and tests
package tb_pkg;
  import bnv_pkg::*;
  import tb_cfg_pkg::*;
  import bnv_model_pkg::*;

  `include "tb_base.svh"
  `include "tb_model.svh"

  // Cover points, sampled by the port monitors
  typedef class tb_cover;
  tb_cover cov;

  `include "tb_mem.svh"
  `include "tb_pcie.svh"
  `include "tb_ats.svh"
  `include "tb_be.svh"
  `include "tb_host.svh"
  `include "tb_cov.svh"
  `include "tb_env.svh"
  `include "tb_tests.svh"
  `include "tb_tests_err.svh"
  `include "tb_tests_reset.svh"
  `include "tb_tests_perf.svh"
  `include "tb_tests_share.svh"
  `include "tb_tests_iso.svh"
  `include "tb_tests_path.svh"
  `include "tb_tests_cov.svh"
  `include "tb_tests_state.svh"
  `include "tb_tests_window.svh"
  `include "tb_tests_rules.svh"
  `include "tb_tests_atc.svh"
  `include "tb_tests_vatc.svh"
  `include "tb_tests_vprp.svh"
  `include "tb_tests_vtx.svh"
  `include "tb_tests_vxlat.svh"
  `include "tb_tests_vh2c.svh"
  `include "tb_tests_vlost.svh"
  `include "tb_tests_vpark.svh"
  `include "tb_tests_vshare.svh"
  `include "tb_tests_vshare2.svh"
  `include "tb_tests_vexpr.svh"
  `include "tb_suite.svh"
endpackage
