[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 10

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I include krk_pkg.sv krk_wait_unit.sv krk_parity_unit.sv krk_router_regs.sv krk_router.sv krk_router_check.sv krk_router_formal.sv --top krk_router_formal
prep -top krk_router_formal

[files]
include/krk_assert.svh ../../../rtl/include/krk_assert.svh
krk_pkg.sv ../../../rtl/pkg/krk_pkg.sv
krk_wait_unit.sv ../../../rtl/control/krk_wait_unit.sv
krk_parity_unit.sv ../../../rtl/control/krk_parity_unit.sv
krk_router_regs.sv ../../../rtl/control/krk_router_regs.sv
krk_router.sv ../../../rtl/control/krk_router.sv
krk_router_check.sv krk_router_check.sv
krk_router_formal.sv krk_router_formal.sv
