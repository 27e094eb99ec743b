[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I include krk_pkg.sv krk_fifo.sv krk_ram_1r1w.sv krk_dma_engine.sv krk_dma_engine_formal.sv --top krk_dma_engine_formal
prep -top krk_dma_engine_formal

[files]
include/krk_assert.svh ../../../rtl/include/krk_assert.svh
krk_pkg.sv ../../../rtl/pkg/krk_pkg.sv
krk_fifo.sv ../../../rtl/common/krk_fifo.sv
krk_ram_1r1w.sv ../../../rtl/common/krk_ram_1r1w.sv
krk_dma_engine.sv ../../../rtl/host/krk_dma_engine.sv
krk_dma_engine_formal.sv krk_dma_engine_formal.sv
