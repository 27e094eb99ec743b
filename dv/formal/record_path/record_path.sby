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
read_slang -D FORMAL -D SYNTHESIS -I include krk_pkg.sv krk_fifo.sv krk_rr_pick.sv krk_record_path.sv krk_record_path_formal.sv --top krk_record_path_formal
prep -top krk_record_path_formal

[files]
include/krk_assert.svh ../../../rtl/include/krk_assert.svh
krk_pkg.sv ../../../rtl/pkg/krk_pkg.sv
krk_fifo.sv ../../../rtl/common/krk_fifo.sv
krk_rr_pick.sv ../../../rtl/common/krk_rr_pick.sv
krk_record_path.sv ../../../rtl/host/krk_record_path.sv
krk_record_path_formal.sv krk_record_path_formal.sv
