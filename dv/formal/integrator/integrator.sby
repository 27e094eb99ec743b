[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
# The limit is wall time, which a shared two-core machine stretches to
# several times the proof's 25 s of processor time
prove: timeout 600
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I include krk_pkg.sv krk_integrator_pkg.sv krk_ram_sp.sv krk_integrator_weights.sv krk_integrator_context.sv krk_integrator.sv krk_integrator_formal.sv --top krk_integrator_formal
hierarchy -top krk_integrator_formal
cutpoint t:$mul
cutpoint t:$memrd t:$memrd_v2
cutpoint w:*first_valid_q w:*next_valid_q w:*fetch_addr_q w:*fetch_left_q w:dut.stream_slot w:dut.first_slot w:dut.stream_return w:dut.first_return w:dut.rdata
cutpoint w:*acc_i_q w:*acc_q_q w:*prod_ii_q w:*prod_qq_q w:*prod_iq_q w:*prod_qi_q w:*word_q w:*mult_i_q w:*mult_q_q
prep -top krk_integrator_formal

[files]
include/krk_assert.svh ../../../rtl/include/krk_assert.svh
krk_pkg.sv ../../../rtl/pkg/krk_pkg.sv
krk_ram_sp.sv ../../../rtl/common/krk_ram_sp.sv
krk_integrator_pkg.sv ../../../rtl/readout/krk_integrator_pkg.sv
krk_integrator_weights.sv ../../../rtl/readout/krk_integrator_weights.sv
krk_integrator_context.sv ../../../rtl/readout/krk_integrator_context.sv
krk_integrator.sv ../../../rtl/readout/krk_integrator.sv
krk_integrator_formal.sv krk_integrator_formal.sv
