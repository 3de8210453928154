#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_dma.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#ifdef JM_BUILD_SMALL
static constexpr int kBusBytes = 16;
static constexpr int kLineBytes = 32;
static constexpr uint32_t kSpadBytes = 1u << 18;
static const char *kBuildName = "small";
#else
static constexpr int kBusBytes = 64;
static constexpr int kLineBytes = 64;
static constexpr uint32_t kSpadBytes = 1u << 20;
static const char *kBuildName = "large";
#endif

static constexpr int kReadBurstBytes = 1024;
static constexpr int kWriteBurstBytes = 512;
static constexpr int kSpadReadLatency = 4;
static constexpr int kMaxReads = 64;
static constexpr int kMaxWrites = 32;
static constexpr uint64_t kStallCycles = 20000;
static constexpr uint64_t kDoneGapCycles = 100000;
static constexpr uint64_t kMemBase = 0xFFE00000ull;  // window crosses 4 GiB
static constexpr uint64_t kMemBytes = 1ull << 22;
static constexpr uint64_t kMemHalf = kMemBytes / 2;
static constexpr uint32_t kSpadHalf = kSpadBytes / 2;
static constexpr uint8_t kRespOkay = 0;
static constexpr uint8_t kRespSlverr = 2;
static constexpr uint8_t kRespDecerr = 3;
static constexpr uint8_t kCauseReadSlverr = 4;
static constexpr uint8_t kCauseReadDecerr = 5;
static constexpr uint8_t kCauseWriteSlverr = 6;
static constexpr uint8_t kCauseWriteDecerr = 7;
// cycles a burst adds to the memory latency between its request and the reuse of its credit
static constexpr uint64_t kRoundTrip = 8;
static constexpr double kRateFloor = 0.95;
// sequencer descriptors granted ahead of a waiting command descriptor
static constexpr int kSeqRun = 4;

struct Desc {
  uint16_t slot = 0;
  bool store = false;
  uint64_t mem = 0;
  uint32_t spad = 0;
  uint32_t row = 0;
  uint32_t count1 = 1;
  uint32_t count2 = 1;
  int64_t mem_stride1 = 0;
  int64_t mem_stride2 = 0;
  int64_t spad_stride1 = 0;
  int64_t spad_stride2 = 0;
  bool error = false;
  uint8_t cause = 0;
  uint64_t addr = 0;
};

struct ReadBurst {
  uint64_t addr;
  int beats;
  int sent;
  uint64_t due;
  uint8_t resp;
};

struct WriteBurst {
  uint64_t addr;
  int beats;
  int received;
  uint8_t resp;
};

struct Response {
  uint64_t due;
  uint8_t resp;
  uint64_t addr;
};

struct SpadReturn {
  uint64_t due;
  uint32_t line;
};

struct Knobs {
  int ar_ready = 70;
  int r_valid = 80;
  int aw_ready = 70;
  int w_ready = 80;
  int b_valid = 80;
  int spad_wr_ready = 80;
  int spad_rd_ready = 80;
  int desc_valid = 60;
  int latency_min = 10;
  int latency_max = 300;
  int error_pages = 0;
};

// beats of one channel between its first and last beat
struct BeatWindow {
  uint64_t first = 0;
  uint64_t last = 0;
  uint64_t beats = 0;
  void add(uint64_t cycle) {
    if (beats == 0) first = cycle;
    last = cycle;
    beats++;
  }
  double rate() const { return beats ? static_cast<double>(beats) / static_cast<double>(last - first + 1) : 0.0; }
};

struct RateCase {
  const char *name;
  int queue;
  bool store;
  bool mix;
  uint32_t row;
  uint32_t count1;
  uint64_t mem_stride;
  uint64_t mem_gap;
  uint64_t mem_offset;
  uint32_t spad_offset;
  int descriptors;
  uint64_t latency;
  int spad_ready = 100;
  // every other descriptor, from the first, is one row of this many bytes instead
  uint32_t lead_row = 0;
};

enum class Abort { kNone, kAtCycle, kWhenBusy };

// address range of one descriptor, and whether a burst of it has been seen
struct Watch {
  uint64_t low;
  uint64_t high;
  int queue;
  bool seen;
};

// port_bound is the rate allowed by one bus beat per cycle and by the scratchpad lines that
// a port accepting spad_ready percent of its requests can take
struct RateResult {
  double read;
  double write;
  uint64_t cycles;
  double port_bound;
};

class Bench {
 public:
  Bench(uint64_t seed, const std::string &coverage_suffix = "")
      : rng_(seed), coverage_suffix_(coverage_suffix) {
    top_ = std::make_unique<Vtb_dma>();
    mem_.resize(kMemBytes);
    ref_mem_.resize(kMemBytes);
    mem_dc_.assign(kMemBytes, 0);
    spad_.resize(kSpadBytes);
    ref_spad_.resize(kSpadBytes);
    spad_dc_.assign(kSpadBytes, 0);
    for (auto &b : mem_) b = static_cast<uint8_t>(rng_());
    for (auto &b : spad_) b = static_cast<uint8_t>(rng_());
    ref_mem_ = mem_;
    ref_spad_ = spad_;
    page_resp_.assign(kMemBytes / 4096, kRespOkay);
  }

  // The coverage counters belong to the model, so every bench writes its own file and clears
  // the points before the model is freed.
  ~Bench() {
#if VM_COVERAGE
    VerilatedCovContext *coverage = Verilated::threadContextp()->coveragep();
    std::string file = coverage->defaultFilename();
    if (!coverage_suffix_.empty()) file = file.substr(0, file.rfind(".dat")) + coverage_suffix_ + ".dat";
    coverage->write(file);
    coverage->clear();
#endif
  }

  int failures() const { return failures_; }
  void print_stats() const {
    std::printf("  %llu descriptors (%llu failing, %llu of them stores), %llu bytes, %llu aborts\n",
                static_cast<unsigned long long>(stats_descriptors_), static_cast<unsigned long long>(stats_failing_),
                static_cast<unsigned long long>(stats_store_failing_),
                static_cast<unsigned long long>(stats_bytes_), static_cast<unsigned long long>(stats_aborts_));
    std::printf("  %llu cycles with a descriptor offered during an abort, %llu aborts with both engines busy\n",
                static_cast<unsigned long long>(stats_offered_in_abort_),
                static_cast<unsigned long long>(stats_busy_aborts_));
  }
  uint64_t cycle() const { return cycle_; }
  uint64_t write_beats() const { return write_window_.beats; }

  void fail(const std::string &what) {
    if (failures_ < 20) {
      std::printf("ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what.c_str());
    }
    failures_++;
  }

  // rst_n is raised for one evaluation first, so that its fall is an edge for the asynchronous flops
  void reset() {
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->engine_abort = 0;
    clear_inputs();
    for (int i = 0; i < 5; i++) tick();
    top_->rst_n = 1;
    for (int i = 0; i < 2; i++) tick();
  }

  // random traffic phases against the reference images
  void run_random_phase(const Knobs &knobs, int descriptors, bool with_abort) {
    knobs_ = knobs;
    set_error_pages(knobs.error_pages);
    uint64_t load_next = 0;
    uint64_t store_next = 0;
    int made = 0;
    int failing = 0;
    uint64_t bytes = 0;
    for (int i = 0; i < descriptors; i++) {
      Desc desc;
      bool store = (rng_() % 2) == 1;
      if (!make_desc(store, store ? store_next : load_next, desc)) continue;
      if (rng_() % 16 == 0) {
        int field = static_cast<int>(rng_() % 3);
        if (field == 0) desc.row = 0;
        if (field == 1) desc.count1 = 0;
        if (field == 2) desc.count2 = 0;
      }
      apply_reference(desc);
      made++;
      failing += desc.error;
      stats_store_failing_ += desc.error && desc.store;
      bytes += static_cast<uint64_t>(desc.row) * desc.count1 * desc.count2;
      pending_[rng_() % 2].push_back(desc);
    }
    stats_descriptors_ += made;
    stats_failing_ += failing;
    stats_bytes_ += bytes;
    run_pending(with_abort ? Abort::kAtCycle : Abort::kNone);
  }

  // large loads and stores on both queues, aborted once both engines have bursts outstanding
  void run_abort_busy_phase() {
    Knobs knobs;
    knobs.latency_min = 150;
    knobs.latency_max = 250;
    knobs_ = knobs;
    set_error_pages(0);
    uint64_t load_next = 0;
    uint64_t store_next = 0;
    for (int i = 0; i < 8; i++) {
      Desc desc;
      desc.slot = next_slot_++;
      desc.store = (i % 2) == 1;
      desc.row = 16384 + static_cast<uint32_t>(rng_() % 4096);
      uint64_t &next = desc.store ? store_next : load_next;
      desc.mem = kMemBase + (desc.store ? kMemHalf : 0) + next + rng_() % 64;
      desc.spad = static_cast<uint32_t>((desc.store ? kSpadHalf : 0) + next / 4 + rng_() % 64);
      next += 4 * (desc.row + 128);
      apply_reference(desc);
      stats_descriptors_++;
      pending_[(i / 2) % 2].push_back(desc);
    }
    uint64_t before = stats_busy_aborts_;
    run_pending(Abort::kWhenBusy);
    if (stats_busy_aborts_ == before) fail("abort phase never saw both engines busy");
  }

  // one long store ahead of many short loads in the sequencer queue, so the loads finish first
  // and their dones wait for the store
  void run_held_phase() {
    Knobs knobs;
    knobs.latency_min = 200;
    knobs.latency_max = 300;
    knobs.desc_valid = 100;
    knobs_ = knobs;
    set_error_pages(0);
    for (int i = 0; i < 26; i++) {
      Desc desc;
      desc.slot = next_slot_++;
      desc.store = (i % 13) == 0;
      desc.row = desc.store ? 65536 : 64 + static_cast<uint32_t>(rng_() % 200);
      desc.mem = kMemBase + (desc.store ? kMemHalf : 0) + static_cast<uint64_t>(i) * 65536 + rng_() % 64;
      desc.spad = (desc.store ? kSpadHalf : 0) + static_cast<uint32_t>(i) * 512 + rng_() % 64;
      apply_reference(desc);
      stats_descriptors_++;
      pending_[1].push_back(desc);
    }
    run_pending(Abort::kNone);
  }

  // both queues full of one direction, checking the order in which their first bursts leave
  void run_priority_phase(bool store) {
    Knobs knobs;
    knobs.ar_ready = knobs.r_valid = knobs.aw_ready = knobs.w_ready = knobs.b_valid = 100;
    knobs.spad_wr_ready = knobs.spad_rd_ready = knobs.desc_valid = 100;
    knobs.latency_min = knobs.latency_max = 100;
    knobs_ = knobs;
    set_error_pages(0);
    watch_.clear();
    first_order_.clear();
    for (int i = 0; i < 25; i++) {
      Desc desc;
      desc.slot = next_slot_++;
      desc.store = store;
      desc.row = 2048;
      desc.mem = kMemBase + (store ? kMemHalf : 0) + static_cast<uint64_t>(i) * 8192;
      desc.spad = (store ? kSpadHalf : 0) + static_cast<uint32_t>(i) * 2048;
      apply_reference(desc);
      stats_descriptors_++;
      int queue = (i % 5 == 4) ? 0 : 1;
      pending_[queue].push_back(desc);
      watch_.push_back({desc.mem & ~static_cast<uint64_t>(kBusBytes - 1), desc.mem + desc.row, queue, false});
    }
    run_pending(Abort::kNone);
    int run = 0;
    int longest = 0;
    for (size_t i = 0; i < first_order_.size(); i++) {
      if (first_order_[i] == 1) {
        run++;
        longest = std::max(longest, run);
      } else {
        run = 0;
      }
    }
    if (first_order_.size() != watch_.size()) fail("priority phase lost a descriptor");
    if (first_order_.empty() || first_order_[0] != 1) fail("sequencer queue not served first");
    if (longest != kSeqRun) {
      fail("sequencer run of " + std::to_string(longest) + " ahead of a waiting command, expected " +
           std::to_string(kSeqRun));
    }
    watch_.clear();
  }

  // A sequencer job of twelve loads whose first one reads an error page while the others wait
  // behind it. No burst of the job may follow the failing done, the last load must be dropped
  // whole, and no burst of the job may be outstanding at the job's last done.
  void run_failed_job_phase() {
    Knobs knobs;
    knobs.ar_ready = knobs.r_valid = knobs.aw_ready = knobs.w_ready = knobs.b_valid = 100;
    knobs.spad_wr_ready = knobs.spad_rd_ready = knobs.desc_valid = 100;
    knobs.latency_min = knobs.latency_max = 200;
    knobs_ = knobs;
    set_error_pages(0);
    constexpr int kLoads = 12;
    constexpr uint32_t kLoadBytes = 8192;
    uint16_t slot = next_slot_++;
    page_resp_[0] = kRespSlverr;
    job_ = FailedJob();
    job_.active = true;
    job_.slot = slot;
    job_.low = kMemBase;
    job_.high = kMemBase + kLoads * kLoadBytes;
    job_.last_low = kMemBase + (kLoads - 1) * kLoadBytes;
    job_.left = kLoads;
    for (int i = 0; i < kLoads; i++) {
      Desc desc;
      desc.slot = slot;
      desc.row = kLoadBytes;
      desc.mem = kMemBase + static_cast<uint64_t>(i) * kLoadBytes;
      desc.spad = static_cast<uint32_t>(i) * kLoadBytes;
      apply_reference(desc);
      if (i != 0) mark_undefined(desc);
      stats_descriptors_++;
      pending_[1].push_back(desc);
    }
    if (!pending_[1].front().error) fail("failed job phase: first load does not fail");
    run_pending(Abort::kNone);
    if (!job_.reported) fail("failed job phase: no failing done");
    if (job_.last_bursts != 0)
      fail("failed job phase: last load issued " + std::to_string(job_.last_bursts) + " bursts after its job failed");
    std::printf("  failed job: %llu bursts issued, %llu of them after the first error response\n",
                static_cast<unsigned long long>(job_.bursts), static_cast<unsigned long long>(job_.bursts_late));
    job_ = FailedJob();
    set_error_pages(0);
  }

  void watch_job_burst(uint64_t addr) {
    if (!job_.active || addr < job_.low || addr >= job_.high) return;
    job_.bursts++;
    if (job_.errored) job_.bursts_late++;
    if (addr >= job_.last_low) job_.last_bursts++;
    if (job_.reported && cycle_ > job_.reported_cycle)
      fail("burst 0x" + hex(addr) + " of a failed job issued after its failing done");
  }

  void watch_job_done(int queue, bool valid, uint16_t slot, bool error) {
    if (!valid || queue != 1 || !job_.active || slot != job_.slot) return;
    if (error && !job_.reported) {
      job_.reported = true;
      job_.reported_cycle = cycle_;
    }
    if (--job_.left == 0) {
      for (const auto &burst : read_bursts_) {
        if (burst.addr >= job_.low && burst.addr < job_.high)
          fail("last done of a failed job with its burst 0x" + hex(burst.addr) + " outstanding");
      }
    }
  }

  static std::string hex(uint64_t value) {
    char text[24];
    std::snprintf(text, sizeof(text), "%llx", static_cast<unsigned long long>(value));
    return text;
  }

  void watch_burst(uint64_t addr) {
    for (auto &watch : watch_) {
      if (!watch.seen && addr >= watch.low && addr < watch.high) {
        watch.seen = true;
        first_order_.push_back(watch.queue);
      }
    }
  }

  // descriptors are offered until every one is done, or dropped by an abort
  void run_pending(Abort mode) {
    b_seen_.clear();
    uint64_t abort_at = mode == Abort::kAtCycle ? cycle_ + 20 + rng_() % 1500 : ~0ull;
    bool armed = mode == Abort::kWhenBusy;
    uint64_t start = cycle_;
    bool aborting = false;
    int idle_cycles = 0;
    while (true) {
      bool both_busy = reads_outstanding_ >= 4 && writes_outstanding_ >= 2 && !expected_[0].empty() &&
                       !expected_[1].empty();
      if (cycle_ == abort_at || (armed && both_busy)) {
        if (both_busy) stats_busy_aborts_++;
        armed = false;
        aborting = true;
        stats_aborts_++;
        top_->engine_abort = 1;
        drop_all();
      }
      tick();
      bool work = !pending_[0].empty() || !pending_[1].empty() || !expected_[0].empty() ||
                  !expected_[1].empty();
      if (aborting && (top_->cmd_valid || top_->seq_valid)) stats_offered_in_abort_++;
      if (aborting) {
        idle_cycles = top_->idle ? idle_cycles + 1 : 0;
        if (idle_cycles > 4) {
          if (!read_bursts_.empty() || !write_bursts_.empty() || !b_queue_.empty()) {
            fail("idle during abort with transfers outstanding");
          }
          top_->engine_abort = 0;
          aborting = false;
        }
      } else if (!work && top_->idle && quiet()) {
        break;
      }
      if (cycle_ - start > 3000000) {
        fail("watchdog: phase did not finish");
        dump_state();
        break;
      }
    }
    for (int i = 0; i < 10; i++) tick();
    compare_images();
  }

  // back-to-back descriptors at fixed latency with no backpressure
  RateResult run_rate(const RateCase &rate) {
    Knobs knobs;
    knobs.ar_ready = knobs.r_valid = knobs.aw_ready = knobs.w_ready = knobs.b_valid = 100;
    knobs.spad_wr_ready = knobs.spad_rd_ready = rate.spad_ready;
    knobs.desc_valid = 100;
    knobs.latency_min = knobs.latency_max = static_cast<int>(rate.latency);
    knobs_ = knobs;
    set_error_pages(0);
    b_seen_.clear();
    uint64_t mem_next[2] = {0, 0};
    uint32_t spad_next[2] = {0, 0};
    uint64_t port_beats = 0;
    double port_cycles = 0;
    for (int i = 0; i < rate.descriptors; i++) {
      Desc desc;
      desc.slot = next_slot_++;
      desc.store = rate.mix ? (i % 2 == 1) : rate.store;
      bool lead = rate.lead_row != 0 && i % 2 == 0;
      desc.row = lead ? rate.lead_row : rate.row;
      desc.count1 = lead ? 1 : rate.count1;
      desc.mem_stride1 = rate.mem_stride;
      desc.spad_stride1 = desc.row;
      uint64_t mem_span = static_cast<uint64_t>(desc.count1 - 1) * rate.mem_stride + desc.row;
      uint32_t spad_span = desc.count1 * desc.row;
      int side = desc.store ? 1 : 0;
      desc.mem = kMemBase + (desc.store ? kMemHalf : 0) + rate.mem_offset + mem_next[side];
      desc.spad = (desc.store ? kSpadHalf : 0) + rate.spad_offset + spad_next[side];
      mem_next[side] += (mem_span + rate.mem_gap + 1023) / 1024 * 1024;
      spad_next[side] += spad_span;
      if (mem_next[side] > kMemHalf || spad_next[side] + rate.spad_offset > kSpadHalf) {
        fail(std::string("rate case ") + rate.name + " does not fit the memory window");
        break;
      }
      apply_reference(desc);
      pending_[rate.queue].push_back(desc);
      for (uint32_t i1 = 0; i1 < desc.count1; i1++) {
        uint64_t mem = desc.mem + i1 * desc.mem_stride1;
        uint64_t spad = desc.spad + i1 * desc.spad_stride1;
        uint64_t beats = (mem % kBusBytes + desc.row + kBusBytes - 1) / kBusBytes;
        uint64_t lines = (spad % kLineBytes + desc.row + kLineBytes - 1) / kLineBytes;
        port_beats += beats;
        port_cycles += std::max<double>(beats, lines * 100.0 / rate.spad_ready);
      }
    }
    read_window_ = BeatWindow();
    write_window_ = BeatWindow();
    uint64_t start = cycle_;
    while (!pending_[0].empty() || !pending_[1].empty() || !expected_[0].empty() || !expected_[1].empty() ||
           !top_->idle) {
      tick();
      if (cycle_ - start > 1000000) {
        fail("watchdog: rate run did not finish");
        dump_state();
        break;
      }
    }
    compare_images();
    double port_bound = static_cast<double>(port_beats) / std::max(1.0, port_cycles);
    return {read_window_.rate(), write_window_.rate(), cycle_ - start, port_bound};
  }

 private:
  uint64_t rand_range(uint64_t low, uint64_t high) { return low + rng_() % (high - low + 1); }

  uint32_t rand_size(uint32_t max) {
    int bits = 0;
    while ((1u << bits) < max) bits++;
    uint32_t limit = 1u << rand_range(0, bits);
    return static_cast<uint32_t>(std::min<uint64_t>(max, rand_range(1, limit)));
  }

  static void extent(int64_t stride, uint32_t count, int64_t &low, int64_t &high) {
    int64_t last = stride * (static_cast<int64_t>(count) - 1);
    low += std::min<int64_t>(0, last);
    high += std::max<int64_t>(0, last);
  }

  // destination rows never overlap, sources may
  bool make_desc(bool store, uint64_t &next, Desc &desc) {
    desc.store = store;
    desc.slot = next_slot_++;
    int shape = static_cast<int>(rng_() % 10);
    if (shape < 3) {
      desc.row = rand_size(65536);
    } else if (shape < 7) {
      desc.row = rand_size(1024);
      desc.count1 = rand_size(std::max<uint32_t>(1, std::min<uint32_t>(256, 65536 / desc.row)));
    } else {
      desc.row = rand_size(300);
      desc.count1 = rand_size(16);
      desc.count2 = rand_size(std::max<uint32_t>(1, std::min<uint32_t>(16, 65536 / (desc.row * desc.count1))));
    }
    int64_t dst1 = desc.row + (rng_() % 2 ? 0 : rand_range(0, 100));
    int64_t dst2 = dst1 * desc.count1 + (rng_() % 2 ? 0 : rand_range(0, 200));
    if (rng_() % 2) dst1 = -dst1;
    if (rng_() % 2) dst2 = -dst2;
    if (desc.count1 == 1) dst1 = static_cast<int64_t>(rng_() % 4096) - 2048;
    if (desc.count2 == 1) dst2 = static_cast<int64_t>(rng_() % 65536) - 32768;
    int64_t src1 = static_cast<int64_t>(rand_range(0, 2 * desc.row + 64)) - desc.row - 32;
    int64_t src2 = static_cast<int64_t>(rand_range(0, 2 * desc.row * desc.count1 + 64)) -
                   desc.row * desc.count1 - 32;
    if (rng_() % 3 == 0) {
      src1 = desc.row;
      src2 = desc.row * desc.count1;
    }

    // memory strides are unsigned, scratchpad strides wrap and may step backwards
    if (store) {
      dst1 = std::abs(dst1);
      dst2 = std::abs(dst2);
    } else {
      src1 = std::abs(src1);
      src2 = std::abs(src2);
    }

    int64_t dst_low = 0, dst_high = desc.row;
    extent(dst1, desc.count1, dst_low, dst_high);
    extent(dst2, desc.count2, dst_low, dst_high);
    int64_t src_low = 0, src_high = desc.row;
    extent(src1, desc.count1, src_low, src_high);
    extent(src2, desc.count2, src_low, src_high);

    uint64_t dst_region = store ? kMemHalf : kSpadHalf;
    uint64_t src_region = store ? kSpadHalf : kMemHalf;
    uint64_t slack = rand_range(0, 2 * kBusBytes);
    uint64_t dst_span = static_cast<uint64_t>(dst_high - dst_low);
    uint64_t src_span = static_cast<uint64_t>(src_high - src_low);
    if (next + slack + dst_span > dst_region || src_span > src_region) return false;
    uint64_t dst_base = next + slack - dst_low;
    next += slack + dst_span;
    uint64_t src_base = rand_range(0, src_region - src_span) - src_low;

    if (store) {
      desc.mem = kMemBase + kMemHalf + dst_base;
      desc.mem_stride1 = dst1;
      desc.mem_stride2 = dst2;
      desc.spad = static_cast<uint32_t>(kSpadHalf + src_base);
      desc.spad_stride1 = src1;
      desc.spad_stride2 = src2;
    } else {
      desc.spad = static_cast<uint32_t>(dst_base);
      desc.spad_stride1 = dst1;
      desc.spad_stride2 = dst2;
      desc.mem = kMemBase + src_base;
      desc.mem_stride1 = src1;
      desc.mem_stride2 = src2;
    }
    return true;
  }

  uint8_t page_of(uint64_t addr) const {
    if (addr < kMemBase || addr >= kMemBase + kMemBytes) return kRespDecerr;
    return page_resp_[(addr - kMemBase) / 4096];
  }

  void set_error_pages(int count) {
    page_resp_.assign(kMemBytes / 4096, kRespOkay);
    for (int i = 0; i < count; i++) {
      page_resp_[rng_() % page_resp_.size()] = (rng_() % 2) ? kRespSlverr : kRespDecerr;
    }
  }

  // expected error from the burst split, then the image update
  void apply_reference(Desc &desc) {
    int burst = desc.store ? kWriteBurstBytes : kReadBurstBytes;
    for (uint32_t i2 = 0; i2 < desc.count2 && !desc.error; i2++) {
      for (uint32_t i1 = 0; i1 < desc.count1 && !desc.error; i1++) {
        uint64_t addr = desc.mem + desc.mem_stride2 * i2 + desc.mem_stride1 * i1;
        uint64_t remain = desc.row;
        while (remain > 0) {
          uint64_t chunk = std::min<uint64_t>(remain, burst - (addr % burst));
          uint8_t resp = page_of(addr);
          if (resp != kRespOkay) {
            desc.error = true;
            bool slverr = resp == kRespSlverr;
            desc.cause = desc.store ? (slverr ? kCauseWriteSlverr : kCauseWriteDecerr)
                                    : (slverr ? kCauseReadSlverr : kCauseReadDecerr);
            desc.addr = addr & ~static_cast<uint64_t>(kBusBytes - 1);
            break;
          }
          addr += chunk;
          remain -= chunk;
        }
      }
    }
    for (uint32_t i2 = 0; i2 < desc.count2; i2++) {
      for (uint32_t i1 = 0; i1 < desc.count1; i1++) {
        uint64_t mem = desc.mem + desc.mem_stride2 * i2 + desc.mem_stride1 * i1 - kMemBase;
        uint32_t spad = static_cast<uint32_t>(desc.spad + desc.spad_stride2 * i2 + desc.spad_stride1 * i1);
        for (uint32_t k = 0; k < desc.row; k++) {
          uint32_t s = (spad + k) % kSpadBytes;
          uint64_t m = mem + k;
          if (m >= kMemBytes) {
            fail("test generated an address outside the memory window");
            return;
          }
          if (desc.store) {
            if (desc.error) mem_dc_[m] = 1;
            else ref_mem_[m] = ref_spad_[s];
          } else {
            if (desc.error) spad_dc_[s] = 1;
            else ref_spad_[s] = ref_mem_[m];
          }
        }
      }
    }
  }

  void mark_undefined(const Desc &desc) {
    for (uint32_t i2 = 0; i2 < desc.count2; i2++) {
      for (uint32_t i1 = 0; i1 < desc.count1; i1++) {
        uint64_t mem = desc.mem + desc.mem_stride2 * i2 + desc.mem_stride1 * i1 - kMemBase;
        uint32_t spad = static_cast<uint32_t>(desc.spad + desc.spad_stride2 * i2 + desc.spad_stride1 * i1);
        for (uint32_t k = 0; k < desc.row; k++) {
          if (desc.store) mem_dc_[mem + k] = 1;
          else spad_dc_[(spad + k) % kSpadBytes] = 1;
        }
      }
    }
  }

  // accepted work is lost, descriptors offered during the abort are dropped by the monitor
  void drop_all() {
    for (int q = 0; q < 2; q++) {
      for (auto &desc : expected_[q]) mark_undefined(desc);
      expected_[q].clear();
    }
  }

  void compare_images() {
    int reported = 0;
    for (uint32_t s = 0; s < kSpadBytes; s++) {
      if (spad_dc_[s]) {
        ref_spad_[s] = spad_[s];
        spad_dc_[s] = 0;
      } else if (ref_spad_[s] != spad_[s]) {
        if (reported++ < 8) {
          char text[128];
          std::snprintf(text, sizeof(text), "scratchpad byte 0x%05x is 0x%02x, expected 0x%02x", s,
                        spad_[s], ref_spad_[s]);
          fail(text);
        } else {
          failures_++;
        }
      }
    }
    for (uint64_t m = 0; m < kMemBytes; m++) {
      if (mem_dc_[m]) {
        ref_mem_[m] = mem_[m];
        mem_dc_[m] = 0;
      } else if (ref_mem_[m] != mem_[m]) {
        if (reported++ < 8) {
          char text[128];
          std::snprintf(text, sizeof(text), "memory byte 0x%llx is 0x%02x, expected 0x%02x",
                        static_cast<unsigned long long>(m + kMemBase), mem_[m], ref_mem_[m]);
          fail(text);
        } else {
          failures_++;
        }
      }
    }
  }

  void dump_state() {
    std::printf("  pending %zu/%zu expected %zu/%zu reads %d writes %d aw-waiting %zu b %zu spad %zu beats %llu idle %d\n",
                pending_[0].size(), pending_[1].size(), expected_[0].size(), expected_[1].size(),
                reads_outstanding_, writes_outstanding_, write_bursts_.size(), b_queue_.size(),
                spad_returns_.size(), static_cast<unsigned long long>(read_window_.beats + write_window_.beats), top_->idle);
    std::printf("  spad reads %llu aw %llu\n", static_cast<unsigned long long>(spad_reads_),
                static_cast<unsigned long long>(aw_count_));
  }

  bool quiet() const {
    return read_bursts_.empty() && write_bursts_.empty() && b_queue_.empty() && spad_returns_.empty();
  }

  bool chance(int percent) { return static_cast<int>(rng_() % 100) < percent; }

  void clear_inputs() {
    top_->cmd_valid = 0;
    top_->seq_valid = 0;
    top_->ar_ready = 0;
    top_->r_valid = 0;
    top_->aw_ready = 0;
    top_->w_ready = 0;
    top_->b_valid = 0;
    top_->spad_wr_ready = 0;
    top_->spad_rd_ready = 0;
    top_->spad_data_valid = 0;
  }

  template <class Wide>
  static void put_bytes(Wide &wide, const uint8_t *bytes, int count) {
    for (int word = 0; word < count / 4; word++) {
      wide[word] = static_cast<uint32_t>(bytes[4 * word]) | (static_cast<uint32_t>(bytes[4 * word + 1]) << 8) |
                   (static_cast<uint32_t>(bytes[4 * word + 2]) << 16) |
                   (static_cast<uint32_t>(bytes[4 * word + 3]) << 24);
    }
  }

  template <class Wide>
  static uint8_t get_byte(const Wide &wide, int index) {
    return static_cast<uint8_t>(wide[index / 4] >> (8 * (index % 4)));
  }

  void drive_desc(int queue) {
    if (!driving_[queue] && !pending_[queue].empty() && chance(knobs_.desc_valid)) driving_[queue] = true;
    const Desc &desc = pending_[queue].empty() ? blank_ : pending_[queue].front();
    bool valid = driving_[queue];
    if (queue == 0) {
      top_->cmd_valid = valid;
      top_->cmd_slot = desc.slot;
      top_->cmd_store = desc.store;
      top_->cmd_mem_addr = desc.mem;
      top_->cmd_spad_addr = desc.spad & 0xFFFFF;
      top_->cmd_row_bytes = desc.row;
      top_->cmd_count1 = desc.count1;
      top_->cmd_count2 = desc.count2;
      top_->cmd_mem_stride1 = static_cast<uint32_t>(desc.mem_stride1);
      top_->cmd_mem_stride2 = static_cast<uint32_t>(desc.mem_stride2);
      top_->cmd_spad_stride1 = static_cast<uint32_t>(desc.spad_stride1) & 0xFFFFF;
      top_->cmd_spad_stride2 = static_cast<uint32_t>(desc.spad_stride2) & 0xFFFFF;
    } else {
      top_->seq_valid = valid;
      top_->seq_slot = desc.slot;
      top_->seq_store = desc.store;
      top_->seq_mem_addr = desc.mem;
      top_->seq_spad_addr = desc.spad & 0xFFFFF;
      top_->seq_row_bytes = desc.row;
      top_->seq_count1 = desc.count1;
      top_->seq_count2 = desc.count2;
      top_->seq_mem_stride1 = static_cast<uint32_t>(desc.mem_stride1);
      top_->seq_mem_stride2 = static_cast<uint32_t>(desc.mem_stride2);
      top_->seq_spad_stride1 = static_cast<uint32_t>(desc.spad_stride1) & 0xFFFFF;
      top_->seq_spad_stride2 = static_cast<uint32_t>(desc.spad_stride2) & 0xFFFFF;
    }
  }

  void drive() {
    drive_desc(0);
    drive_desc(1);
    top_->ar_ready = chance(knobs_.ar_ready);
    top_->aw_ready = chance(knobs_.aw_ready);
    top_->w_ready = chance(knobs_.w_ready);
    top_->spad_wr_ready = chance(knobs_.spad_wr_ready);
    top_->spad_rd_ready = chance(knobs_.spad_rd_ready);

    // read data, held until accepted
    if (!r_active_ && !read_bursts_.empty() && read_bursts_.front().due <= cycle_ && chance(knobs_.r_valid)) {
      r_active_ = true;
    }
    top_->r_valid = r_active_;
    if (r_active_) {
      ReadBurst &burst = read_bursts_.front();
      uint8_t bytes[kBusBytes];
      uint64_t addr = burst.addr + static_cast<uint64_t>(burst.sent) * kBusBytes;
      for (int i = 0; i < kBusBytes; i++) {
        uint64_t a = addr + i;
        bytes[i] = (a >= kMemBase && a < kMemBase + kMemBytes) ? mem_[a - kMemBase] : 0;
      }
      put_bytes(top_->r_data, bytes, kBusBytes);
      top_->r_resp = burst.resp;
      top_->r_last = (burst.sent + 1 == burst.beats);
    }

    if (!b_active_ && !b_queue_.empty() && b_queue_.front().due <= cycle_ && chance(knobs_.b_valid)) {
      b_active_ = true;
    }
    top_->b_valid = b_active_;
    top_->b_resp = b_active_ ? b_queue_.front().resp : 0;

    // scratchpad read data, fixed latency
    top_->spad_data_valid = 0;
    if (!spad_returns_.empty() && spad_returns_.front().due == cycle_) {
      uint8_t bytes[kLineBytes];
      uint32_t base = spad_returns_.front().line * kLineBytes;
      for (int i = 0; i < kLineBytes; i++) bytes[i] = spad_[base + i];
      put_bytes(top_->spad_data, bytes, kLineBytes);
      top_->spad_data_valid = 1;
      spad_returns_.pop_front();
    }
  }

  void check_addr(uint64_t addr, int len, int size, int burst_limit, const char *channel) {
    uint64_t bytes = static_cast<uint64_t>(len + 1) * kBusBytes;
    if ((1 << size) != kBusBytes) fail(std::string(channel) + " size is not the bus width");
    if (addr % kBusBytes) fail(std::string(channel) + " address not aligned to the bus");
    if (bytes > static_cast<uint64_t>(burst_limit)) fail(std::string(channel) + " burst longer than allowed");
    if ((addr / 4096) != ((addr + bytes - 1) / 4096)) fail(std::string(channel) + " burst crosses 4 KiB");
    if (addr < kMemBase || addr + bytes > kMemBase + kMemBytes) fail(std::string(channel) + " outside memory");
  }

  void check_done(int queue, bool valid, uint16_t slot, bool error, uint8_t cause, uint64_t addr) {
    if (!valid) return;
    if (top_->engine_abort) {
      fail("done while aborting");
      return;
    }
    if (expected_[queue].empty()) {
      fail("unexpected done on queue " + std::to_string(queue));
      return;
    }
    Desc desc = expected_[queue].front();
    expected_[queue].pop_front();
    if (slot != desc.slot || error != desc.error || (desc.error && (cause != desc.cause || addr != desc.addr))) {
      char text[200];
      std::snprintf(text, sizeof(text),
                    "queue %d done slot %u error %d cause %u addr 0x%llx, expected slot %u error %d cause %u "
                    "addr 0x%llx",
                    queue, slot, error, cause, static_cast<unsigned long long>(addr), desc.slot, desc.error,
                    desc.cause, static_cast<unsigned long long>(desc.addr));
      fail(text);
    } else if (!desc.store && !desc.error) {
      check_load_landed(desc);
    } else if (desc.store && !desc.error) {
      check_store_answered(desc);
    }
  }

  // a store reports done only after the write responses of all its bursts, counted by address
  // because a neighbouring descriptor may issue a burst at the same address
  void check_store_answered(const Desc &desc) {
    std::map<uint64_t, int> bursts;
    for (uint32_t i2 = 0; i2 < desc.count2; i2++) {
      for (uint32_t i1 = 0; i1 < desc.count1; i1++) {
        uint64_t addr = desc.mem + desc.mem_stride2 * i2 + desc.mem_stride1 * i1;
        uint64_t remain = desc.row;
        while (remain > 0) {
          uint64_t chunk = std::min<uint64_t>(remain, kWriteBurstBytes - (addr % kWriteBurstBytes));
          bursts[addr & ~static_cast<uint64_t>(kBusBytes - 1)]++;
          addr += chunk;
          remain -= chunk;
        }
      }
    }
    for (const auto &burst : bursts) {
      int &seen = b_seen_[burst.first];
      if (seen < burst.second) {
        char text[96];
        std::snprintf(text, sizeof(text), " (burst 0x%llx)", static_cast<unsigned long long>(burst.first));
        fail("store slot " + std::to_string(desc.slot) + " done before its write response" + text);
      }
      seen = std::max(0, seen - burst.second);
    }
  }

  // a load reports done only after its last scratchpad write
  void check_load_landed(const Desc &desc) {
    for (uint32_t i2 = 0; i2 < desc.count2; i2++) {
      for (uint32_t i1 = 0; i1 < desc.count1; i1++) {
        uint32_t spad = static_cast<uint32_t>(desc.spad + desc.spad_stride2 * i2 + desc.spad_stride1 * i1);
        for (uint32_t k = 0; k < desc.row; k++) {
          uint32_t s = (spad + k) % kSpadBytes;
          if (!spad_dc_[s] && spad_[s] != ref_spad_[s]) {
            fail("load slot " + std::to_string(desc.slot) + " reported done before its data landed");
            return;
          }
        }
      }
    }
  }

  void monitor() {
    // descriptor handshakes
    bool cmd_take = top_->cmd_valid && top_->cmd_ready;
    bool seq_take = top_->seq_valid && top_->seq_ready;
    if (cmd_take || seq_take || top_->cmd_done_valid || top_->seq_done_valid ||
        (top_->ar_valid && top_->ar_ready) || (top_->r_valid && top_->r_ready) ||
        (top_->aw_valid && top_->aw_ready) || (top_->w_valid && top_->w_ready) ||
        (top_->b_valid && top_->b_ready) || (top_->spad_wr_valid && top_->spad_wr_ready) ||
        (top_->spad_rd_valid && top_->spad_rd_ready)) {
      last_progress_ = cycle_;
    }
    if (top_->cmd_done_valid || top_->seq_done_valid) last_done_ = cycle_;
    for (int q = 0; q < 2; q++) {
      bool take = q == 0 ? cmd_take : seq_take;
      if (!take) continue;
      Desc desc = pending_[q].front();
      pending_[q].pop_front();
      driving_[q] = false;
      if (top_->engine_abort) mark_undefined(desc);
      else expected_[q].push_back(desc);
    }

    watch_job_done(1, top_->seq_done_valid, top_->seq_done_slot, top_->seq_done_error);
    check_done(0, top_->cmd_done_valid, top_->cmd_done_slot, top_->cmd_done_error, top_->cmd_done_cause,
               top_->cmd_done_addr);
    check_done(1, top_->seq_done_valid, top_->seq_done_slot, top_->seq_done_error, top_->seq_done_cause,
               top_->seq_done_addr);

    if (top_->ar_valid && top_->ar_ready) {
      check_addr(top_->ar_addr, top_->ar_len, top_->ar_size, kReadBurstBytes, "AR");
      watch_burst(top_->ar_addr);
      watch_job_burst(top_->ar_addr);
      reads_outstanding_++;
      if (reads_outstanding_ > kMaxReads) fail("more than 64 reads outstanding");
      uint64_t latency = rand_range(knobs_.latency_min, knobs_.latency_max);
      read_bursts_.push_back({top_->ar_addr, top_->ar_len + 1, 0, cycle_ + latency, page_of(top_->ar_addr)});
    }
    if (top_->r_valid && top_->r_ready) {
      ReadBurst &burst = read_bursts_.front();
      read_window_.add(cycle_);
      if (job_.active && burst.resp != kRespOkay) job_.errored = true;
      burst.sent++;
      r_active_ = false;
      if (burst.sent == burst.beats) {
        read_bursts_.pop_front();
        reads_outstanding_--;
      }
    }

    if (top_->aw_valid && top_->aw_ready) {
      check_addr(top_->aw_addr, top_->aw_len, top_->aw_size, 1024, "AW");
      watch_burst(top_->aw_addr);
      writes_outstanding_++;
      aw_count_++;
      if (writes_outstanding_ > kMaxWrites) fail("more than 32 writes outstanding");
      write_bursts_.push_back({top_->aw_addr, top_->aw_len + 1, 0, page_of(top_->aw_addr)});
    }
    if (top_->w_valid && top_->w_ready) {
      if (write_bursts_.empty()) {
        fail("W beat without an AW");
      } else {
        WriteBurst &burst = write_bursts_.front();
        uint64_t strb = top_->w_strb;
        uint64_t addr = burst.addr + static_cast<uint64_t>(burst.received) * kBusBytes;
        if (burst.resp == kRespOkay) {
          for (int i = 0; i < kBusBytes; i++) {
            if ((strb >> i) & 1) mem_[addr + i - kMemBase] = get_byte(top_->w_data, i);
          }
        }
        write_window_.add(cycle_);
        burst.received++;
        bool last = burst.received == burst.beats;
        if (last != static_cast<bool>(top_->w_last)) fail("WLAST does not match AWLEN");
        if (last) {
          uint64_t latency = rand_range(knobs_.latency_min, knobs_.latency_max);
          b_queue_.push_back({cycle_ + latency, burst.resp, burst.addr});
          write_bursts_.pop_front();
        }
      }
    }
    if (top_->b_valid && top_->b_ready) {
      b_seen_[b_queue_.front().addr]++;
      b_queue_.pop_front();
      b_active_ = false;
      writes_outstanding_--;
    }

    // scratchpad model
    if (top_->spad_wr_valid && top_->spad_wr_ready) {
      if (!top_->spad_wr_write) fail("scratchpad write port carries a read");
      uint64_t mask = top_->spad_wr_mask;
      uint32_t base = top_->spad_wr_line * kLineBytes;
      if (mask == 0) fail("scratchpad write with an empty mask");
      for (int i = 0; i < kLineBytes; i++) {
        if ((mask >> i) & 1) spad_[base + i] = get_byte(top_->spad_wr_data, i);
      }
    }
    if (top_->spad_rd_valid && top_->spad_rd_ready) {
      if (top_->spad_rd_write) fail("scratchpad read port carries a write");
      spad_returns_.push_back({cycle_ + kSpadReadLatency, top_->spad_rd_line});
      spad_reads_++;
    }
  }

  void tick() {
    if (top_->rst_n) drive();
    top_->clk = 0;
    top_->eval();
    if (top_->rst_n) monitor();
    top_->clk = 1;
    top_->eval();
    cycle_++;

    // A hung or looping engine ends the run here, because the phase watchdog would let every
    // later phase wait out its own limit as well.
    bool waiting = !pending_[0].empty() || !pending_[1].empty() || !expected_[0].empty() ||
                   !expected_[1].empty();
    if (!waiting) {
      last_progress_ = cycle_;
      last_done_ = cycle_;
    }
    if (cycle_ - last_progress_ > kStallCycles || cycle_ - last_done_ > kDoneGapCycles) {
      fail("watchdog: no handshake for " + std::to_string(cycle_ - last_progress_) +
           " cycles, no done for " + std::to_string(cycle_ - last_done_));
      dump_state();
      std::printf("dma %s: FAIL\n", kBuildName);
      std::exit(1);
    }
  }

  std::mt19937_64 rng_;
  std::unique_ptr<Vtb_dma> top_;
  std::string coverage_suffix_;
  Knobs knobs_;
  std::vector<uint8_t> mem_, ref_mem_, mem_dc_;
  std::vector<uint8_t> spad_, ref_spad_, spad_dc_;
  std::vector<uint8_t> page_resp_;
  std::deque<Desc> pending_[2];
  std::deque<Desc> expected_[2];
  bool driving_[2] = {false, false};
  Desc blank_;
  std::deque<ReadBurst> read_bursts_;
  std::deque<WriteBurst> write_bursts_;
  std::deque<Response> b_queue_;
  std::map<uint64_t, int> b_seen_;
  std::deque<SpadReturn> spad_returns_;
  bool r_active_ = false;
  bool b_active_ = false;
  int reads_outstanding_ = 0;
  int writes_outstanding_ = 0;
  uint16_t next_slot_ = 1;
  struct FailedJob {
    bool active = false;
    uint16_t slot = 0;
    uint64_t low = 0;
    uint64_t high = 0;
    uint64_t last_low = 0;
    int left = 0;
    bool errored = false;
    bool reported = false;
    uint64_t reported_cycle = 0;
    uint64_t bursts = 0;
    uint64_t bursts_late = 0;
    int last_bursts = 0;
  } job_;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t last_done_ = 0;
  BeatWindow read_window_;
  BeatWindow write_window_;
  uint64_t spad_reads_ = 0;
  uint64_t aw_count_ = 0;
  int failures_ = 0;
  uint64_t stats_descriptors_ = 0;
  uint64_t stats_failing_ = 0;
  uint64_t stats_store_failing_ = 0;
  uint64_t stats_bytes_ = 0;
  uint64_t stats_aborts_ = 0;
  uint64_t stats_busy_aborts_ = 0;
  std::vector<Watch> watch_;
  std::vector<int> first_order_;
  uint64_t stats_offered_in_abort_ = 0;
};

#include "row_rates.h"

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::vector<uint64_t> seeds = {1, 2, 3};
  int phases = 40;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seeds = {std::strtoull(arg.c_str() + 6, nullptr, 0)};
    if (arg.rfind("+phases=", 0) == 0) phases = std::atoi(arg.c_str() + 8);
  }

  // Every bench constructs its own model, and the model takes its initial state from the
  // context seed, so the seed is set again before each bench.
  auto start_state = [](uint64_t seed) {
    Verilated::threadContextp()->randSeed(static_cast<int>(seed & 0x7FFFFFFF));
  };

  int failures = 0;
  for (uint64_t seed : seeds) {
    std::printf("dma %s seed %llu\n", kBuildName, static_cast<unsigned long long>(seed));
    start_state(seed);
    Bench bench(seed);
    bench.reset();
    for (int phase = 0; phase < phases; phase++) {
      Knobs knobs;
      int kind = phase % 7;
      if (kind == 1) knobs.error_pages = 150;
      if (kind == 2) {
        knobs.ar_ready = knobs.r_valid = knobs.aw_ready = knobs.w_ready = knobs.b_valid = 30;
        knobs.spad_wr_ready = knobs.spad_rd_ready = 40;
        knobs.latency_min = 1;
        knobs.latency_max = 20;
      }
      if (kind == 3) knobs.error_pages = 10;
      if (kind == 4) {
        bench.run_abort_busy_phase();
      } else if (kind == 5) {
        bench.run_priority_phase(phase % 14 == 12);
      } else if (kind == 6) {
        bench.run_held_phase();
      } else {
        bench.run_random_phase(knobs, 24, kind == 3);
      }
    }
    bench.run_failed_job_phase();
    std::printf("dma %s seed %llu: %llu cycles, %d failures\n", kBuildName,
                static_cast<unsigned long long>(seed), static_cast<unsigned long long>(bench.cycle()),
                bench.failures());
    bench.print_stats();
    failures += bench.failures();
  }

  // rates at 0 and 200 cycles of memory latency
  {
    start_state(seeds.front());
    Bench bench(7, "-rate");
    bench.reset();
    uint32_t long_bytes = 4096u * kBusBytes;
    uint32_t row_beats = (64 + kBusBytes - 1) / kBusBytes;
    std::printf("dma %s rate: case, latency, R beats/cycle, W beats/cycle, bound, cycles\n", kBuildName);
    for (uint64_t latency : {0ull, 200ull}) {
      std::vector<RateCase> cases = {
          {"long load", 0, false, false, long_bytes, 1, 0, 0, 0, 0, 1, latency},
          {"long store", 0, true, false, long_bytes, 1, 0, 0, 0, 0, 1, latency},
          {"2 KiB loads", 0, false, false, 2048, 1, 0, 0, 0, 0, 32, latency},
          {"2 KiB stores", 0, true, false, 2048, 1, 0, 0, 0, 0, 32, latency},
          {"unaligned loads", 0, false, false, 2001, 1, 0, 0, 13, 7, 32, latency},
          {"unaligned stores", 0, true, false, 2001, 1, 0, 0, 13, 7, 32, latency},
          {"mixed 2 KiB", 1, false, true, 2048, 1, 0, 0, 0, 0, 64, latency},
          {"64 B loads", 1, false, false, 64, 1, 0, 0, 0, 0, 1024, latency},
          {"64 B stores", 1, true, false, 64, 1, 0, 0, 0, 0, 1024, latency},
          {"16 x 64 B loads", 1, false, false, 64, 16, 1024, 0, 0, 0, 64, latency},
          {"16 x 64 B stores", 1, true, false, 64, 16, 1024, 0, 0, 0, 64, latency},
          {"2 KiB loads, spad 90%", 0, false, false, 2048, 1, 0, 0, 0, 0, 32, latency, 90},
          {"2 KiB stores, spad 90%", 0, true, false, 2048, 1, 0, 0, 0, 0, 32, latency, 90},
      };
      for (const RateCase &rate : cases) {
        RateResult result = bench.run_rate(rate);
        bool small_bursts = rate.row == 64;
        int limit = rate.store ? kMaxWrites : kMaxReads;
        double beats = small_bursts ? row_beats : 1e9;
        double bound = std::min(1.0, limit * beats / static_cast<double>(latency + kRoundTrip));
        bound = std::min(bound, result.port_bound);
        double read_bound = (rate.store && !rate.mix) ? 0.0 : bound;
        double write_bound = (!rate.store || rate.mix) ? (rate.mix ? bound : 0.0) : bound;
        std::printf("dma %s rate: %-22s %3llu  %.3f  %.3f  %.3f  %llu\n", kBuildName, rate.name,
                    static_cast<unsigned long long>(latency), result.read, result.write, bound,
                    static_cast<unsigned long long>(result.cycles));
        if (result.read < kRateFloor * read_bound || result.write < kRateFloor * write_bound) {
          std::printf("ERROR: %s at latency %llu below %.2f of the AXI bound\n", rate.name,
                      static_cast<unsigned long long>(latency), kRateFloor);
          failures++;
        }
      }
    }
    failures += run_row_store_rates(bench);
    failures += bench.failures();
  }

  std::printf("dma %s: %s\n", kBuildName, failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
