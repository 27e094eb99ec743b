[tasks]
trigger_prove trigger prove
acquire_prove acquire prove
trigger_bound trigger wait
acquire_bound acquire bound
trigger_cover trigger cover
acquire_cover acquire cover

[options]
prove: mode prove
prove: depth 3
wait: mode prove
wait: depth 4
bound: mode bmc
bound: depth 18
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
wait: smtbmc bitwuzla
bound: smtbmc yices
cover: smtbmc yices

[script]
trigger_prove: read_slang --single-unit -U SYNTHESIS -D FORMAL -I . --top krk_event_queue_formal -G ACQUIRE=0 -G LOADS=1 krk_formal_assert.svh krk_pkg.sv krk_event_queue_pkg.sv krk_event_queue.sv krk_event_queue_checker.sv krk_event_queue_formal.sv
acquire_prove: read_slang --single-unit -U SYNTHESIS -D FORMAL -I . --top krk_event_queue_formal -G ACQUIRE=1 -G LOADS=1 krk_formal_assert.svh krk_pkg.sv krk_event_queue_pkg.sv krk_event_queue.sv krk_event_queue_checker.sv krk_event_queue_formal.sv
trigger_bound: read_slang --single-unit -U SYNTHESIS -D FORMAL -I . --top krk_event_queue_formal -G ACQUIRE=0 -G LOADS=0 -G LOSS_BOUND=12 krk_formal_assert.svh krk_pkg.sv krk_event_queue_pkg.sv krk_event_queue.sv krk_event_queue_checker.sv krk_event_queue_formal.sv
acquire_bound: read_slang --single-unit -U SYNTHESIS -D FORMAL -I . --top krk_event_queue_formal -G ACQUIRE=1 -G LOADS=0 -G LOSS_BOUND=12 -G READY_GAP=0 krk_formal_assert.svh krk_pkg.sv krk_event_queue_pkg.sv krk_event_queue.sv krk_event_queue_checker.sv krk_event_queue_formal.sv
trigger_cover: read_slang --single-unit -U SYNTHESIS -D FORMAL -I . --top krk_event_queue_formal -G ACQUIRE=0 -G LOADS=1 krk_formal_assert.svh krk_pkg.sv krk_event_queue_pkg.sv krk_event_queue.sv krk_event_queue_checker.sv krk_event_queue_formal.sv
acquire_cover: read_slang --single-unit -U SYNTHESIS -D FORMAL -I . --top krk_event_queue_formal -G ACQUIRE=1 -G LOADS=1 krk_formal_assert.svh krk_pkg.sv krk_event_queue_pkg.sv krk_event_queue.sv krk_event_queue_checker.sv krk_event_queue_formal.sv
prove: chformal -remove c:*resolved_within_bound*
bound: chformal -remove c:*lemma_wait_*
bound: chformal -assert2assume c:* c:*resolved_within_bound* %d
wait: chformal -assert2assume c:* c:*resolved_within_bound* c:*lemma_wait_* %u %d
prep -top krk_event_queue_formal

[files]
krk_formal_assert.svh
../../../rtl/include/krk_assert.svh
../../../rtl/pkg/krk_pkg.sv
../../../rtl/control/krk_event_queue_pkg.sv
../../../rtl/control/krk_event_queue.sv
krk_event_queue_checker.sv
krk_event_queue_formal.sv
