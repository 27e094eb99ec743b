# M069: the lowest dropped channel kept with <= in place of < in krk_link_rx
#
# Run from a folder that holds the repository as root/ and the mutated file
# as gate/krk_link_rx.sv (make mutant-equiv ID=M069 does this). An equal
# channel writes the value the register already takes, so every register
# matches by name, and the whole receiver is proved as one partition of plain
# logic, which is much faster than one partition per output bit.

[gold]
read_slang -D SYNTHESIS -I root/rtl/include --top krk_link_rx_eqy root/rtl/pkg/krk_pkg.sv root/rtl/link/krk_crc16.sv root/rtl/link/krk_link_rx.sv root/dv/eqy/krk_link_rx_eqy.sv
prep -top krk_link_rx_eqy
flatten
check -assert

[gate]
read_slang -D SYNTHESIS -I root/rtl/include --top krk_link_rx_eqy root/rtl/pkg/krk_pkg.sv root/rtl/link/krk_crc16.sv gate/krk_link_rx.sv root/dv/eqy/krk_link_rx_eqy.sv
prep -top krk_link_rx_eqy
flatten
check -assert

[collect *]
group *

[strategy sat]
use sat
depth 2
