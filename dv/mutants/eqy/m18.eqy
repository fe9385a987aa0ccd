# M18 changes the cast width of MAX_GRANT in sat_grant from QPTR_W + 1 to QPTR_W - 1 bits
[gold]
read_slang --top m18_sat_grant gold/bnv_pkg.sv gold/bnv_arb_pkg.sv m18_wrap.sv
prep -top m18_sat_grant

[gate]
read_slang --top m18_sat_grant gate/bnv_pkg.sv gate/bnv_arb_pkg.sv m18_wrap.sv
prep -top m18_sat_grant

[strategy sat]
use sat
depth 1
