# M25 sets a transfer context's error flag at reset. The engine's own logic is compared with its
# submodules cut out: their outputs become shared inputs and their inputs become compared
# outputs, which is sound because the submodules are the same in both copies. The two copies run
# side by side from one zero state on the same inputs, resets included.
[tasks]
prove

[options]
mode prove
multiclock off

[engines]
abc pdr

[script]
read_slang --blackboxed-module bnv_fifo --blackboxed-module bnv_dma_queue --blackboxed-module bnv_dma_c2h --blackboxed-module bnv_dma_h2c --top bnv_dma -G NUM_FUNC=2 -G NUM_TAG=16 gold/bnv_pkg.sv gold/common/bnv_ram_1r1w.sv gold/common/bnv_fifo.sv gold/bnv_dma_queue.sv gold/bnv_dma_c2h.sv gold/bnv_dma_h2c.sv gold/bnv_dma.sv
expose -evert bnv_dma/c:*
rename bnv_dma gold
hierarchy -top gold
read_slang --blackboxed-module bnv_fifo --blackboxed-module bnv_dma_queue --blackboxed-module bnv_dma_c2h --blackboxed-module bnv_dma_h2c --top bnv_dma -G NUM_FUNC=2 -G NUM_TAG=16 gate/bnv_pkg.sv gate/common/bnv_ram_1r1w.sv gate/common/bnv_fifo.sv gate/bnv_dma_queue.sv gate/bnv_dma_c2h.sv gate/bnv_dma_h2c.sv gate/bnv_dma.sv
expose -evert bnv_dma/c:*
rename bnv_dma gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
prep -top miter
memory_map
setundef -zero -init
opt -fast

[files]
gold
gate
