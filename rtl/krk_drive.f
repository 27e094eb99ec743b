+incdir+rtl/include
rtl/pkg/krk_pkg.sv
rtl/common/krk_sync_cell.sv
rtl/common/krk_reset_sync.sv
rtl/common/krk_fifo.sv
rtl/common/krk_rr_pick.sv
rtl/common/krk_ram_sp.sv
rtl/common/krk_ram_1r1w.sv
rtl/host/krk_host_pkg.sv
rtl/control/krk_event_queue_pkg.sv
rtl/control/krk_seq_pkg.sv
rtl/control/krk_decoder_pkg.sv
rtl/control/krk_timebase.sv
rtl/control/krk_time_copy.sv
rtl/control/krk_event_queue.sv
rtl/control/krk_seq_fetch.sv
rtl/control/krk_seq_alu.sv
rtl/control/krk_seq_timeline.sv
rtl/control/krk_seq_control.sv
rtl/control/krk_seq_regs.sv
rtl/control/krk_sequencer.sv
rtl/control/krk_barrier.sv
rtl/control/krk_wait_unit.sv
rtl/control/krk_parity_unit.sv
rtl/control/krk_decoder_table.sv
rtl/control/krk_decoder.sv
rtl/control/krk_router_regs.sv
rtl/control/krk_router.sv
rtl/host/krk_global_regs.sv
rtl/host/krk_error_collector.sv
rtl/host/krk_host.sv
rtl/link/krk_crc16.sv
rtl/link/krk_link_rx.sv
rtl/link/krk_link_regs.sv
rtl/host/krk_record_path.sv
rtl/host/krk_dma_engine.sv
rtl/host/krk_dma_regs.sv
rtl/host/krk_dma.sv
rtl/top/krk_control.sv
rtl/top/krk_qrs_drive_top.sv
