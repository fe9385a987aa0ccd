// Run state, failure reporting, random numbers and knobs

string test_name = "unknown";
bit test_failed;
longint unsigned cyc;

function automatic void tb_fail(string reason);
  if (!test_failed) begin
    test_failed = 1;
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1, "stopping at first failure (cycle %0d)", cyc);
  end
endfunction

function automatic void tb_check(bit cond, string reason);
  if (!cond) tb_fail(reason);
endfunction

function automatic void tb_info(string msg);
  $display("[%0d] %s", cyc, msg);
  $fflush();
endfunction

// A name seed hashes with FNV-1a, a decimal seed is used as given
function automatic bit [63:0] seed_from_string(string s);
  bit [63:0] h = 64'hcbf29ce484222325;
  bit digits = (s.len() > 0);
  for (int i = 0; i < s.len(); i++) begin
    if (s[i] < "0" || s[i] > "9") digits = 0;
    h = (h ^ 64'(s[i])) * 64'h100000001b3;
  end
  if (digits) return 64'(s.atoi());
  return h;
endfunction

class tb_rng;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'h9e3779b97f4a7c15;
    if (state == 0) state = 64'h1;
  endfunction

  function bit [63:0] next64();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545f4914f6cdd1d;
  endfunction

  function int unsigned next32();
    bit [63:0] v = next64();
    return v[63:32];
  endfunction

  // Inclusive range
  function longint unsigned range(longint unsigned lo, longint unsigned hi);
    if (hi <= lo) return lo;
    return lo + (next64() % (hi - lo + 1));
  endfunction

  function bit chance(int unsigned percent);
    return (next32() % 100) < percent;
  endfunction
endclass

// Knobs every model reads; tests change them before or during traffic
class tb_knobs;
  // PCIe link and host
  int unsigned host_rt = 400;
  int unsigned host_rt_jitter = 40;
  int unsigned cpl_max_bytes = 64;
  int unsigned link_rate_x8 = 315;
  int unsigned tx_stall_pct = 0;
  int unsigned rx_gap_pct = 0;
  bit link_limit = 1;
  // ATS agent
  int unsigned ats_latency = 60;
  int unsigned ats_req_stall_pct = 0;
  int unsigned ats_cpl_stall_pct = 0;
  // Answer delay drawn from ats_latency to ats_latency_max when the latter is set. An answer is
  // worked out when its request is taken and may then be overtaken by an invalidation, so a test
  // that moves pages leaves this at 0.
  int unsigned ats_latency_max = 0;
  // Invalidations of pages in use, one per ats_inval_period cycles on average, with this share of
  // ranges of 2 to 256 pages and of whole functions
  int unsigned ats_inval_period = 0;
  int unsigned ats_inval_limit = 30;
  int unsigned ats_inval_range_pct = 0;
  int unsigned ats_inval_all_pct = 0;
  // Checks of invalidation completion order and of one outstanding request per page
  bit ats_check_order = 0;
  bit ats_check_one_request = 0;
  // Back end
  int unsigned be_latency = 20;
  int unsigned be_xfer_chunk = 0;
  int unsigned be_cmd_stall_pct = 0;
  int unsigned be_rsp_gap_pct = 0;
  // Share of data commands whose transfer is split in two XFERs at a 64-byte boundary
  int unsigned be_split_pct = 0;
  int unsigned lba_size = 512;
  // AXI buffer
  int unsigned axi_latency = 8;
  int unsigned axi_stall_pct = 0;
  // Host software
  int unsigned host_cq_delay = 0;
endclass
