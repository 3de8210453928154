// 2-D stores of short rows at a short write response, included by tb_dma.cpp after Bench

struct RowStoreCase {
  std::string name;
  uint32_t row;
  uint32_t rows;
  uint64_t mem_stride;
  int descriptors;
  uint32_t lead_row;
};

static constexpr uint64_t kRowStoreLatency = 8;

struct BurstTally {
  uint64_t beats = 0;
  uint64_t longest = 0;
};

// W beats and longest write burst of a store, with rows split at row ends and burst boundaries
static void tally_store(BurstTally &tally, uint64_t mem, uint32_t row, uint32_t rows, uint64_t stride) {
  for (uint32_t index = 0; index < rows; index++) {
    uint64_t addr = mem + index * stride;
    uint64_t remain = row;
    while (remain > 0) {
      uint64_t chunk = std::min<uint64_t>(remain, kWriteBurstBytes - (addr % kWriteBurstBytes));
      uint64_t beats = (addr % kBusBytes + chunk + kBusBytes - 1) / kBusBytes;
      tally.beats += beats;
      tally.longest = std::max(tally.longest, beats);
      addr += chunk;
      remain -= chunk;
    }
  }
}

// descriptors are placed as Bench::run_rate places them, each at the next 1 KiB of memory
static BurstTally tally_case(const RowStoreCase &row_case) {
  BurstTally tally;
  uint64_t next = 0;
  for (int index = 0; index < row_case.descriptors; index++) {
    bool lead = row_case.lead_row != 0 && index % 2 == 0;
    uint32_t row = lead ? row_case.lead_row : row_case.row;
    uint32_t rows = lead ? 1 : row_case.rows;
    tally_store(tally, kMemBase + kMemHalf + next, row, rows, row_case.mem_stride);
    next += ((rows - 1) * row_case.mem_stride + row + 1023) / 1024 * 1024;
  }
  return tally;
}

// The window from the first to the last W beat leaves out the start-up and the final
// responses. A burst starts only once all its beats are buffered, so W loses a cycle for each
// beat by which a burst is longer than every burst before it, at most the longest burst less
// one over a run. The bound allows exactly that.
static int run_row_store_rates(Bench &bench) {
  const uint32_t line = kLineBytes;
  const std::vector<RowStoreCase> cases = {
      {"100 x 2 lines, stride 303", 2 * line, 100, 303, 1, 0},
      {"100 x 1 line, stride 303", line, 100, 303, 1, 0},
      {"100 x 3 lines, stride 1000", 3 * line, 100, 1000, 1, 0},
      {"100 x 4 lines, stride 777", 4 * line, 100, 777, 1, 0},
      {"100 x 5 lines, stride 4100", 5 * line, 100, 4100, 1, 0},
      {"100 x 6 lines, stride 517", 6 * line, 100, 517, 1, 0},
      {"24 x (4 beats, 8 x 1 beat)", kBusBytes, 8, 128, 48, 4 * kBusBytes},
  };
  int failures = 0;
  std::printf("dma %s row store rate: case, W beats, W beats/cycle, bound, cycles\n", kBuildName);
  for (const RowStoreCase &row_case : cases) {
    RateCase rate = {row_case.name.c_str(), 0, true, false, row_case.row, row_case.rows, row_case.mem_stride, 0, 0,
                     0, row_case.descriptors, kRowStoreLatency};
    rate.lead_row = row_case.lead_row;
    BurstTally tally = tally_case(row_case);
    RateResult result = bench.run_rate(rate);
    uint64_t seen = bench.write_beats();
    double bound = static_cast<double>(tally.beats) / static_cast<double>(tally.beats + tally.longest - 1);
    std::printf("dma %s row store rate: %-28s %5llu  %.3f  %.3f  %llu\n", kBuildName, row_case.name.c_str(),
                static_cast<unsigned long long>(seen), result.write, bound,
                static_cast<unsigned long long>(result.cycles));
    if (seen != tally.beats) {
      std::printf("ERROR: %s sent %llu W beats, expected %llu\n", row_case.name.c_str(),
                  static_cast<unsigned long long>(seen), static_cast<unsigned long long>(tally.beats));
      failures++;
    }
    if (result.write < bound) {
      std::printf("ERROR: %s at %.3f W beats per cycle, below %.3f\n", row_case.name.c_str(), result.write, bound);
      failures++;
    }
  }
  return failures;
}
