[tasks]
prove two default
prove_three three default
cover two default

[options]
prove: mode prove
prove: depth 4
prove_three: mode prove
prove_three: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
two: read_slang -D FORMAL -D SYNTHESIS -I include krk_pkg.sv krk_fifo.sv krk_rr_pick.sv krk_record_path.sv krk_record_path_formal.sv --top krk_record_path_formal
three: read_slang -D FORMAL -D SYNTHESIS -I include krk_pkg.sv krk_fifo.sv krk_rr_pick.sv krk_record_path.sv krk_record_path_formal.sv --top krk_record_path_formal -G NumChannels=3
prep -top krk_record_path_formal

[files]
include/krk_assert.svh ../../../rtl/include/krk_assert.svh
krk_pkg.sv ../../../rtl/pkg/krk_pkg.sv
krk_fifo.sv ../../../rtl/common/krk_fifo.sv
krk_rr_pick.sv ../../../rtl/common/krk_rr_pick.sv
krk_record_path.sv ../../../rtl/host/krk_record_path.sv
krk_record_path_formal.sv krk_record_path_formal.sv
