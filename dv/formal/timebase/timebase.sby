[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --single-unit -U SYNTHESIS -D FORMAL -I . --top krk_timebase_formal krk_formal_assert.svh krk_pkg.sv krk_timebase.sv krk_timebase_formal.sv
prep -top krk_timebase_formal

[files]
../event_queue/krk_formal_assert.svh
../../../rtl/include/krk_assert.svh
../../../rtl/pkg/krk_pkg.sv
../../../rtl/control/krk_timebase.sv
krk_timebase_formal.sv
