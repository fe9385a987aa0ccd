// The arbiter package's grant saturation as a module, for the M18 equivalence check
module m18_sat_grant
  import bnv_pkg::*;
  import bnv_arb_pkg::*;
(
    input  logic [  QPTR_W:0] value,
    output logic [BUDGET_W-1:0] grant
);
  assign grant = sat_grant(value);
endmodule
