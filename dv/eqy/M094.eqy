# M094: the correction RAM of krk_decoder_table enabled with || in place of &&
#
# Run from a folder that holds the repository as root/ and the mutated file
# as gate/krk_decoder_table.sv (make mutant-equiv ID=M094 does this). The
# mutant reads the correction RAM in more cycles, never writes it in another,
# and every row that either design uses was read in the cycle before by both.
# The RAM wrapper is replaced by krk_ram_sp_eqy.sv, which keeps its read
# register and puts the array in a black box shared by both designs, and the
# slot and record are compared with their correction only while valid.

[gold]
read_slang -D SYNTHESIS -I root/rtl/include --top krk_decoder_eqy root/rtl/pkg/krk_pkg.sv root/rtl/control/krk_decoder_pkg.sv root/dv/eqy/krk_ram_array_eqy.sv root/dv/eqy/krk_ram_sp_eqy.sv root/rtl/control/krk_decoder_table.sv root/rtl/control/krk_decoder.sv root/dv/eqy/krk_decoder_eqy.sv
prep -top krk_decoder_eqy
flatten
check -assert

[gate]
read_slang -D SYNTHESIS -I root/rtl/include --top krk_decoder_eqy root/rtl/pkg/krk_pkg.sv root/rtl/control/krk_decoder_pkg.sv root/dv/eqy/krk_ram_array_eqy.sv root/dv/eqy/krk_ram_sp_eqy.sv gate/krk_decoder_table.sv root/rtl/control/krk_decoder.sv root/dv/eqy/krk_decoder_eqy.sv
prep -top krk_decoder_eqy
flatten
check -assert

# Leave unmatched the nets that differ between the designs while unused, and
# the table state and decode stages that decide their use, so that the proof
# follows them over several cycles
[match krk_decoder_eqy]
gold-nomatch *started_q
gold-nomatch *decoder_rst_n
gold-nomatch *correction_en
gold-nomatch *u_correction.rdata_*
gold-nomatch *u_correction.en_i
gold-nomatch *u_correction.wdata_i
gold-nomatch *correction_rdata
gold-nomatch *correction_wdata
gold-nomatch *request_entry
gold-nomatch *correction_o
gold-nomatch *correction_d
gold-nomatch *correction_q
gold-nomatch *lookup_valid_q
gold-nomatch *select_valid_q
gold-nomatch *slot_valid_q
gold-nomatch *u_table.state_q
gold-nomatch *u_table.request_q
gold-nomatch slot
gold-nomatch decode
gold-nomatch u_decoder.slot_o
gold-nomatch u_decoder.decode_o

# Prove the whole decoder as one partition, as most of it is plain logic
# between matched registers
[collect *]
group *

# Induction needs the steps from the row read to the bus slot
[strategy sat]
use sat
depth 5

# Fall back on an unbounded proof from the first-cycle reset
[strategy pdr]
use sby
engine abc pdr
