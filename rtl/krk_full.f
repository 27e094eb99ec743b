+incdir+rtl/include
rtl/pkg/krk_pkg.sv
rtl/common/krk_sync_cell.sv
rtl/common/krk_reset_sync.sv
rtl/common/krk_fifo.sv
rtl/common/krk_ram_sp.sv
rtl/common/krk_ram_1r1w.sv
