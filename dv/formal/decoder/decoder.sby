[tasks]
fields
control
syndrome
cover

[options]
fields: mode bmc
fields: depth 11
control: mode bmc
control: depth 12
syndrome: mode bmc
syndrome: depth 12
cover: mode cover
cover: depth 16

[engines]
fields: smtbmc bitwuzla
control: smtbmc bitwuzla
syndrome: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I include krk_pkg.sv krk_decoder_pkg.sv krk_ram_sp.sv krk_decoder_table.sv krk_decoder.sv krk_decoder_check.sv krk_decoder_formal.sv --top krk_decoder_formal
prep -top krk_decoder_formal
fields: chformal -remove -assert krk_decoder_formal/u_check.one_slot_per_arm krk_decoder_formal/u_check.slot_only_when_due krk_decoder_formal/u_check.slot_when_due krk_decoder_formal/u_check.armed_while_collecting krk_decoder_formal/u_check.syndrome_of_first_results krk_decoder_formal/u_check.slot_after_delivery krk_decoder_formal/u_check.address_of_syndrome krk_decoder_formal/u_check.reference_held
control: chformal -remove -assert krk_decoder_formal/u_check.syndrome_of_first_results krk_decoder_formal/u_check.slot_after_delivery krk_decoder_formal/u_check.address_of_syndrome krk_decoder_formal/u_check.reference_held krk_decoder_formal/u_check.slot_fields krk_decoder_formal/u_check.event_with_slot krk_decoder_formal/u_check.absent_pairs_zero krk_decoder_formal/u_check.table_done_once krk_decoder_formal/u_check.table_ready_held krk_decoder_formal/u_check.table_answer_zero
syndrome: chformal -remove -assert krk_decoder_formal/u_check.one_slot_per_arm krk_decoder_formal/u_check.slot_only_when_due krk_decoder_formal/u_check.slot_when_due krk_decoder_formal/u_check.armed_while_collecting krk_decoder_formal/u_check.slot_fields krk_decoder_formal/u_check.event_with_slot krk_decoder_formal/u_check.absent_pairs_zero krk_decoder_formal/u_check.table_done_once krk_decoder_formal/u_check.table_ready_held krk_decoder_formal/u_check.table_answer_zero
cover: chformal -remove -assert

[files]
include/krk_assert.svh ../../../rtl/include/krk_assert.svh
krk_pkg.sv ../../../rtl/pkg/krk_pkg.sv
krk_decoder_pkg.sv ../../../rtl/control/krk_decoder_pkg.sv
krk_ram_sp.sv ../../../rtl/common/krk_ram_sp.sv
krk_decoder_table.sv ../../../rtl/control/krk_decoder_table.sv
krk_decoder.sv ../../../rtl/control/krk_decoder.sv
krk_decoder_check.sv krk_decoder_check.sv
krk_decoder_formal.sv krk_decoder_formal.sv
