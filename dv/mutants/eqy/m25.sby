# M25 resets a DMA context's error flag to 1. The engine and its mutated copy start from one
# state with reset asserted and see the same inputs, resets included. The movers, the XFER queue and the
# park store are cut out: stubs with their ports take their place, whose outputs are flops with free inputs.
# These outputs are the same in both copies, and what each copy feeds the stubs must match. The miter's relation closes the induction.
[options]
mode prove
depth 1
multiclock off

[engines]
smtbmc bitwuzla

[script]
exec -- perl -ne 'if (/^\);/) {print;print $b;print "endmodule\n";exit} print;$b .= "  $1 $2_next;\n  always_ff \@(posedge clk) $2 <= $2_next;\n" if /^\s*output\s+(.*\S)\s+(\w+),?\s*$/' gold/bnv_dma_queue.sv > gold/stub_bnv_dma_queue.sv
exec -- perl -ne 'if (/^\);/) {print;print $b;print "endmodule\n";exit} print;$b .= "  $1 $2_next;\n  always_ff \@(posedge clk) $2 <= $2_next;\n" if /^\s*output\s+(.*\S)\s+(\w+),?\s*$/' gold/bnv_dma_c2h.sv > gold/stub_bnv_dma_c2h.sv
exec -- perl -ne 'if (/^\);/) {print;print $b;print "endmodule\n";exit} print;$b .= "  $1 $2_next;\n  always_ff \@(posedge clk) $2 <= $2_next;\n" if /^\s*output\s+(.*\S)\s+(\w+),?\s*$/' gold/bnv_dma_h2c.sv > gold/stub_bnv_dma_h2c.sv
exec -- perl -ne 'if (/^\);/) {print;print $b;print "endmodule\n";exit} print;$b .= "  $1 $2_next;\n  always_ff \@(posedge clk) $2 <= $2_next;\n" if /^\s*output\s+(.*\S)\s+(\w+),?\s*$/' gold/bnv_dma_park.sv > gold/stub_bnv_dma_park.sv
exec -- perl -ne 'if (/^\);/) {print;print $b;print "endmodule\n";exit} print;$b .= "  $1 $2_next;\n  always_ff \@(posedge clk) $2 <= $2_next;\n" if /^\s*output\s+(.*\S)\s+(\w+),?\s*$/' gate/bnv_dma_queue.sv > gate/stub_bnv_dma_queue.sv
exec -- perl -ne 'if (/^\);/) {print;print $b;print "endmodule\n";exit} print;$b .= "  $1 $2_next;\n  always_ff \@(posedge clk) $2 <= $2_next;\n" if /^\s*output\s+(.*\S)\s+(\w+),?\s*$/' gate/bnv_dma_c2h.sv > gate/stub_bnv_dma_c2h.sv
exec -- perl -ne 'if (/^\);/) {print;print $b;print "endmodule\n";exit} print;$b .= "  $1 $2_next;\n  always_ff \@(posedge clk) $2 <= $2_next;\n" if /^\s*output\s+(.*\S)\s+(\w+),?\s*$/' gate/bnv_dma_h2c.sv > gate/stub_bnv_dma_h2c.sv
exec -- perl -ne 'if (/^\);/) {print;print $b;print "endmodule\n";exit} print;$b .= "  $1 $2_next;\n  always_ff \@(posedge clk) $2 <= $2_next;\n" if /^\s*output\s+(.*\S)\s+(\w+),?\s*$/' gate/bnv_dma_park.sv > gate/stub_bnv_dma_park.sv
read_slang --top m25_miter gold/bnv_pkg.sv gold/common/bnv_fifo.sv gold/stub_bnv_dma_queue.sv gold/stub_bnv_dma_c2h.sv gold/stub_bnv_dma_h2c.sv gold/stub_bnv_dma_park.sv gold/bnv_dma.sv gate/common/bnv_fifo.sv gate/stub_bnv_dma_queue.sv gate/stub_bnv_dma_c2h.sv gate/stub_bnv_dma_h2c.sv gate/stub_bnv_dma_park.sv gate/bnv_dma.sv m25_miter.sv
prep -top m25_miter
setundef -undriven -anyseq

[files]
gold
gate
m25_miter.sv
