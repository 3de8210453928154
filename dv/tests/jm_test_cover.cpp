#include <string>

#include "jm_test_follow.h"
#include "jm_test_mm.h"

namespace jm {

// A load and a store of 1,024 one-line rows, one burst per row, side by side at 400 cycles of
// latency. The master must hold 64 reads and 32 writes outstanding in the same cycle.
JM_TEST(cover_reads_writes_at_limit) {
  start_engine(tb);
  steady_memory(tb, 400);
  MmSpace space(tb);
  uint32_t line = tb.cfg.line_bytes;
  uint32_t rows = 1024;
  uint64_t work = 2 * (uint64_t(rows) * line / tb.cfg.bus_bytes + rows);

  // store source
  uint64_t filled = space.mem_take(uint64_t(rows) * line);
  tb.mem_random(filled, uint64_t(rows) * line);
  uint32_t store_spad = space.spad_take(rows * line);
  mm_run(tb, {cmd_load_row(space.tag++, filled, store_spad, rows * line)}, work);

  // load and store together, rows two lines apart in memory
  uint64_t source = space.mem_take(2ull * rows * line);
  tb.mem_random(source, 2ull * rows * line);
  DmaArgs load = dma_rows(source, space.spad_take(rows * line), line, rows, line);
  load.mem_stride1 = 2 * line;
  DmaArgs store = dma_rows(space.dest_take(2ull * rows * line), store_spad, line, rows, line);
  store.mem_stride1 = 2 * line;
  tb.submit({cmd_load(space.tag++, load), cmd_store(space.tag++, store)});

  uint64_t both_cycles = 0;
  for (uint64_t cycle = 0; cycle < budget(work); cycle++) {
    tb.tick();
    if (tb.axi.outstanding_reads == 64 && tb.axi.outstanding_writes == 32) both_cycles++;
    if (both_cycles && tb.axi.outstanding_reads == 0 && tb.axi.outstanding_writes == 0) break;
  }
  mm_wait(tb, budget(work) + 400 * tb.axi.cfg.max_latency);
  tb.compare_with_model();

  tb.note("64 reads and 32 writes outstanding together in " + std::to_string(both_cycles) +
          " cycles");
  tb.check(both_cycles > 0, "the load and the store never held 64 reads and 32 writes at once");

  // the memory model checks the limits on the counts after each edge
  tb.note("at the limit, " + std::to_string(tb.axi.read_swaps_at_limit) +
          " edges took a last R beat and an AR, and " + std::to_string(tb.axi.write_swaps_at_limit) +
          " took a B response and an AW");
}

// a signal write answered with SLVERR, then CLEAR_ERROR and one more signal
JM_TEST(cover_signal_write_slverr) {
  start_engine(tb);
  signal_write_error(tb, kSlverr);
}

}  // namespace jm
