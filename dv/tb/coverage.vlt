`verilator_config
// Line and branch counters only where make coverage reports them. The testbench, the reference
// model package, the bound checkers and Verilator's own std package would otherwise count on every
// cycle for nothing. Covergroups and cover properties are not affected.
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/model/*"
coverage_off -file "*rtl/sva/*"
coverage_off -file "*verilated_std.sv"
