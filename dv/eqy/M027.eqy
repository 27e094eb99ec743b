# M027: reset value of book_sync_q in krk_integrator_context
#
# Run from a folder that holds the repository as root/ and the mutated file
# as gate/krk_integrator_context.sv (make mutant-equiv ID=M027 does this).

[gold]
read_slang -D SYNTHESIS -I root/rtl/include --top krk_integrator_context_eqy root/rtl/pkg/krk_pkg.sv root/rtl/readout/krk_integrator_pkg.sv root/rtl/readout/krk_integrator_context.sv root/dv/eqy/krk_integrator_context_eqy.sv
prep -top krk_integrator_context_eqy
flatten
check -assert

[gate]
read_slang -D SYNTHESIS -I root/rtl/include --top krk_integrator_context_eqy root/rtl/pkg/krk_pkg.sv root/rtl/readout/krk_integrator_pkg.sv gate/krk_integrator_context.sv root/dv/eqy/krk_integrator_context_eqy.sv
prep -top krk_integrator_context_eqy
flatten
check -assert

# Keep the sync flags, the valid bits that guard them, the nets that read
# them and the first-cycle reset in one partition, so that its proof starts
# from reset and the valid bits are never free inputs there
[match *]
gold-nomatch *started_q
gold-nomatch *context_rst_n
gold-nomatch *book_sync_*
gold-nomatch *run_sync_*
gold-nomatch *book_valid_*
gold-nomatch *run_valid_*
gold-nomatch *run_waiting
gold-nomatch *open_allowed
gold-nomatch *open_now
gold-nomatch *take
gold-nomatch *last
gold-nomatch *enter_run
gold-nomatch *first_target_valid
gold-nomatch *next_word_use
gold-nomatch *retire_run*
gold-nomatch *retire_book*
gold-nomatch *status
gold-nomatch *u_context.status_o

# Most partitions are plain logic between matched nets
[strategy sat]
use sat
depth 2

# The partition with the sync flags needs an unbounded proof
[strategy pdr]
use sby
engine abc pdr
