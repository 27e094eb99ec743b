// Drive-only chip: error records on the host ring

#include "../ring.h"
#include "../ring_traffic.h"
#include "common.h"

namespace krk::tests {

namespace {

constexpr uint64_t kIllegalWord = uint64_t{0x3f} << 58;

}  // namespace

KRK_TEST(record_drive, false) {
  tb.set_watchdog(300000);
  RingReader ring(tb);
  align(tb);
  tb.dma_memory.set_stall(0.3, 0.3);
  tb.dma_memory.set_response_delay(0, 20);
  RingSetup setup;
  setup.size = 256;
  setup.coalesce_count = 3;
  setup.coalesce_timer = 60;
  ring.setup(setup);

  // Eight sequencers halt on an illegal word, four play late triggers
  for (unsigned s = 0; s < 8; ++s) {
    as::Program program;
    program << as::advance(100 + 7 * s) << as::nop() << kIllegalWord;
    tb.load_program(s, program.words());
  }
  for (unsigned s = 8; s < 12; ++s) {
    as::Program program;
    program << as::li(1, 150 + 20 * s);
    program.label("spin");
    program.emit(as::dbnz(1, 0), "spin");
    for (unsigned k = 0; k < 4; ++k) program << as::play(0x100 + k, 0x1000, 0, 0, 16 + k);
    program << as::halt();
    tb.load_program(s, program.words());
  }
  // A peer sends results of eight channels, four of them recorded
  tb.write(KRK_WIN_ROUTER + KRK_RT_REMOTE_RECORD_ENABLE, 0x0033);
  LinkPeer peer(tb, ring);
  peer.set_recorded(0x0033);

  tb.progress("illegal words on sequencers 0 to 7, late triggers on 8 to 11");
  start(tb, 0x0fff, 200);
  ring.run(3000);
  tb.progress("remote results of channels 0 to 7");
  peer.send(0x00ff, 40);
  for (unsigned round = 0; round < 20; ++round) ring.run(250);
  ring.drain(600, 20000);

  // A late trigger's error comes when the sequencer issues the PLAY, and
  // the issue rate is bounded only from above
  model::RecordModel::Rules rules;
  rules.remote_may_drop = false;
  rules.timestamp_late_slack = 2000;
  model::RecordModel::Counts counts = ring.check("drive-only records", rules);
  tb.check(counts.remote_matched == 40 * 4, "drive-only: %llu remote results on the ring, expected 160",
           static_cast<unsigned long long>(counts.remote_matched));
  tb.expect_read(KRK_WIN_LINK + KRK_LK_RX_PACKET_COUNT, 40, 0xffffffff, "drive-only: RX_PACKET_COUNT");
  tb.expect_read(KRK_WIN_DMA + KRK_DMA_RECORD_DROP_COUNT, 0, 0xffffffff, "drive-only: RECORD_DROP_COUNT");
  tb.expect_read(KRK_WIN_GLOBAL + KRK_ERROR_DROP_COUNT, 0, 0xffffffff, "drive-only: ERROR_DROP_COUNT");
  tb.check(counts.error_matched == 8 + 16, "drive-only: %llu error records on the ring, expected 24",
           static_cast<unsigned long long>(counts.error_matched));
  tb.check(counts.local_expected == 0, "drive-only: the model made %llu local results",
           static_cast<unsigned long long>(counts.local_expected));
  ring.check_registers("drive-only");
}

}  // namespace krk::tests
