[tasks]
bound
cover

[options]
bound: mode bmc
bound: depth 20
cover: mode cover
cover: depth 16

[engines]
bound: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I include krk_pkg.sv krk_decoder_pkg.sv krk_ram_sp.sv krk_decoder.sv krk_decoder_check.sv krk_decoder_formal.sv --top krk_decoder_formal
prep -top krk_decoder_formal

[files]
include/krk_assert.svh ../../../rtl/include/krk_assert.svh
krk_pkg.sv ../../../rtl/pkg/krk_pkg.sv
krk_decoder_pkg.sv ../../../rtl/control/krk_decoder_pkg.sv
krk_ram_sp.sv ../../../rtl/common/krk_ram_sp.sv
krk_decoder.sv ../../../rtl/control/krk_decoder.sv
krk_decoder_check.sv krk_decoder_check.sv
krk_decoder_formal.sv krk_decoder_formal.sv
