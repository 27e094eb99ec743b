[tasks]
prove full unbounded default
prove_small unbounded default
deliver small quiet_path default
cover full unbounded default
deliver_cover small quiet_path default
deliver_path_drops small

[options]
prove: mode prove
prove: depth 4
prove_small: mode prove
prove_small: depth 4
deliver: mode prove
deliver: depth 20
deliver_path_drops: mode prove
deliver_path_drops: depth 26
cover: mode cover
cover: depth 16
deliver_cover: mode cover
deliver_cover: depth 16

[engines]
smtbmc yices

[script]
full: read_slang -D FORMAL -D SYNTHESIS -I include krk_pkg.sv krk_fifo.sv krk_ram_1r1w.sv krk_dma_engine.sv krk_dma_engine_formal.sv --top krk_dma_engine_formal
prove_small: read_slang -D FORMAL -D SYNTHESIS -I include krk_pkg.sv krk_fifo.sv krk_ram_1r1w.sv krk_dma_engine.sv krk_dma_engine_formal.sv --top krk_dma_engine_formal -G BufferDepth=2
unbounded: chformal -remove c:delivered_within_bound c:soft_reset_held c:tail_from_reset c:*_in_time
quiet_path: read_slang -D FORMAL -D SYNTHESIS -I include krk_pkg.sv krk_fifo.sv krk_ram_1r1w.sv krk_dma_engine.sv krk_dma_engine_formal.sv --top krk_dma_engine_formal -G BufferDepth=2 -G PathDrops=0
deliver_path_drops: read_slang -D FORMAL -D SYNTHESIS -I include krk_pkg.sv krk_fifo.sv krk_ram_1r1w.sv krk_dma_engine.sv krk_dma_engine_formal.sv --top krk_dma_engine_formal -G BufferDepth=2 -G DeliveryBound=24
small: chformal -remove c:record_in_order c:overflow_record_counts c:aw_at_issue_position c:lemma_buffer_serials c:lemma_flight_data
small: chformal -assert2assume c:* c:delivered_within_bound c:lemma_watch_placed %u %d
prep -top krk_dma_engine_formal
deliver_cover: chformal -remove c:cover_overflow_after_setup c:cover_overflow_held c:cover_turn_with_overflow_pending
small: flatten
small: splitcells
small: opt_clean

[files]
include/krk_assert.svh ../../../rtl/include/krk_assert.svh
krk_pkg.sv ../../../rtl/pkg/krk_pkg.sv
krk_fifo.sv ../../../rtl/common/krk_fifo.sv
krk_ram_1r1w.sv ../../../rtl/common/krk_ram_1r1w.sv
krk_dma_engine.sv ../../../rtl/host/krk_dma_engine.sv
krk_dma_engine_formal.sv krk_dma_engine_formal.sv
