#include "jm_axi_mem.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

namespace jm {

namespace {

constexpr uint32_t kMaxOutstandingReads = 64;
constexpr uint32_t kMaxOutstandingWrites = 32;
constexpr uint64_t kBurstLimit = 1024;
constexpr uint64_t kPageLimit = 4096;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

}  // namespace

AxiMem::AxiMem(uint32_t bus_bytes, uint64_t seed)
    : bus_bytes_(bus_bytes), rng_(seed), reads_(16), b_queues_(16) {}

std::string AxiMem::state() const {
  std::string text = "memory: " + std::to_string(read_bursts) + " read and " +
                     std::to_string(write_bursts) + " write bursts accepted, " +
                     std::to_string(outstanding_reads) + " reads and " +
                     std::to_string(outstanding_writes) + " writes outstanding, " +
                     std::to_string(aw_queue_.size()) + " AW waiting for data, " +
                     std::to_string(w_queue_.size()) + " W beats waiting";
  if (!aw_queue_.empty())
    text += ", oldest AW id " + hex(aw_queue_.front().id) + " addr " + hex(aw_queue_.front().addr) +
            " beats " + std::to_string(aw_queue_.front().beats);
  return text;
}

void AxiMem::reset() {
  for (auto& queue : reads_) queue.clear();
  for (auto& queue : b_queues_) queue.clear();
  aw_queue_.clear();
  w_queue_.clear();
  r_held_ = false;
  b_held_ = false;
  for (auto& left : pause_left_) left = 0;
  outstanding_reads = 0;
  outstanding_writes = 0;
  prev_ar_pending_ = false;
  prev_aw_pending_ = false;
  prev_w_pending_ = false;
  for (int id = 0; id < 16; id++) read_ended_[id] = write_ended_[id] = false;
}

size_t AxiMem::watch(uint64_t low, uint64_t high) {
  watches.push_back(AddrWatch{low, high});
  return watches.size() - 1;
}

size_t AxiMem::watch_record(uint64_t record_addr, uint16_t id_mask) {
  record_watches.push_back(RecordWatch{record_addr, id_mask});
  return record_watches.size() - 1;
}

void AxiMem::late_burst(Transfer::Kind kind, uint8_t id, uint64_t addr, uint8_t len, uint64_t since) {
  for (RecordWatch& watch : record_watches)
    if (watch.seen && (watch.id_mask >> (id & 15) & 1))
      watch.late.push_back(Transfer{kind, id, addr, len, 0, now_, since});
}

// called after the R beat of this edge and before its W and B are taken
void AxiMem::open_record_watches(uint64_t addr) {
  for (RecordWatch& watch : record_watches) {
    if (watch.seen || watch.record_addr != addr) continue;
    watch.seen = true;
    watch.record_valid = aw_since_;
    watch.record_cycle = now_;
    auto open = [&](const char* kind, uint8_t id, uint64_t burst_addr, const std::string& state) {
      watch.open.push_back(std::string(kind) + " id " + hex(id) + " addr " + hex(burst_addr) + " " + state);
    };
    for (int id = 0; id < 16; id++) {
      if (!(watch.id_mask >> id & 1)) continue;
      for (const Burst& burst : reads_[id]) open("AR", burst.id, burst.addr, "still reading");
      for (const Response& response : b_queues_[id]) open("AW", response.id, response.addr, "without its B");
      if (read_ended_[id] && read_end_[id] >= watch.record_valid)
        watch.open.push_back("a read of id " + hex(id) + " ended in cycle " + std::to_string(read_end_[id]));
      if (write_ended_[id] && write_end_[id] >= watch.record_valid)
        watch.open.push_back("a write of id " + hex(id) + " took its B in cycle " + std::to_string(write_end_[id]));
    }
    for (const Burst& burst : aw_queue_)
      if (watch.id_mask >> (burst.id & 15) & 1) open("AW", burst.id, burst.addr, "without all its W beats");
  }
}

uint32_t AxiMem::reads_in(uint64_t low, uint64_t high) const {
  uint32_t count = 0;
  for (const auto& queue : reads_)
    for (const Burst& burst : queue) count += burst.addr >= low && burst.addr < high;
  return count;
}

uint32_t AxiMem::writes_in(uint64_t low, uint64_t high) const {
  uint32_t count = 0;
  for (const Burst& burst : aw_queue_) count += burst.addr >= low && burst.addr < high;
  for (const auto& queue : b_queues_)
    for (const Response& response : queue) count += response.addr >= low && response.addr < high;
  return count;
}

bool AxiMem::chance(double rate) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < rate;
}

// draws nothing from the generator unless pauses are set, so other tests keep their sequence
bool AxiMem::paused(int channel) {
  if (!(cfg.pause_channels >> channel & 1)) {
    pause_left_[channel] = 0;
    return false;
  }
  if (pause_left_[channel] == 0 && chance(cfg.pause_rate))
    pause_left_[channel] = std::uniform_int_distribution<uint32_t>(
        cfg.pause_min, std::max(cfg.pause_min, cfg.pause_max))(rng_);
  if (pause_left_[channel] == 0) return false;
  pause_left_[channel]--;
  pause_cycles[channel]++;
  return true;
}

uint32_t AxiMem::latency() {
  if (cfg.max_latency <= cfg.min_latency) return cfg.min_latency;
  return std::uniform_int_distribution<uint32_t>(cfg.min_latency, cfg.max_latency)(rng_);
}

void AxiMem::violation(const std::string& text) {
  if (violations.size() < 50) violations.push_back("cycle " + std::to_string(now_) + ": " + text);
}

uint64_t AxiMem::beat_addr(const Burst& burst, uint32_t beat) const {
  if (beat == 0) return burst.addr;
  return (burst.addr & ~uint64_t(burst.size - 1)) + uint64_t(beat) * burst.size;
}

uint64_t AxiMem::lane_mask(const Burst& burst, uint32_t beat) const {
  uint64_t addr = beat_addr(burst, beat);
  uint32_t lower = uint32_t(addr % bus_bytes_);
  uint32_t upper = uint32_t((addr & ~uint64_t(burst.size - 1)) % bus_bytes_) + burst.size;
  uint64_t mask = 0;
  for (uint32_t lane = lower; lane < upper; lane++) mask |= 1ull << lane;
  return mask;
}

bool AxiMem::range_error(uint8_t id, uint64_t low, uint64_t high, uint8_t* resp) const {
  for (const auto& range : errors) {
    if (range.id == id && low < range.high && high > range.low) {
      *resp = range.resp;
      return true;
    }
  }
  return false;
}

bool AxiMem::check_burst(const char* channel, uint8_t id, uint64_t addr, uint8_t len, uint8_t size,
                         uint8_t burst, uint8_t cache, uint8_t prot) {
  std::string name = std::string(channel) + " id " + hex(id) + " addr " + hex(addr);
  bool good = true;
  if (burst != 1) {
    violation(name + ": burst type " + std::to_string(burst) + ", only INCR is allowed");
    good = false;
  }
  if (cache != 3 || prot != 0) {
    violation(name + ": cache " + hex(cache) + " prot " + hex(prot) + ", expected 0x3 and 0x0");
  }
  uint64_t bytes = 1ull << size;
  if (bytes > bus_bytes_) {
    violation(name + ": size " + std::to_string(bytes) + " above the bus width");
    good = false;
  }
  bool record_id = std::string(channel) == "AW" && id == kIdRecord;
  if (!record_id && bytes != bus_bytes_)
    violation(name + ": size " + std::to_string(bytes) + " is not the bus width");
  uint64_t aligned = addr & ~(bytes - 1);
  uint64_t total = uint64_t(len + 1) * bytes;
  if (total > kBurstLimit) violation(name + ": burst of " + std::to_string(total) + " bytes");
  if ((aligned + total - 1) / kPageLimit != addr / kPageLimit)
    violation(name + ": burst of " + std::to_string(len + 1) + " beats crosses 4 KiB");
  if (addr >> 48) violation(name + ": address beyond 48 bits");
  return good;
}

void AxiMem::drive(AxiMasterIn& in) {
  bool pause_ar = paused(0);
  bool pause_r = paused(1);
  bool pause_aw = paused(2);
  bool pause_w = paused(3);
  bool pause_b = paused(4);
  ready_ar_ = chance(cfg.arready_rate) && !pause_ar;
  ready_aw_ = chance(cfg.awready_rate) && !pause_aw;
  ready_w_ = chance(cfg.wready_rate) && !pause_w;
  in.arready = ready_ar_;
  in.awready = ready_aw_;
  in.wready = ready_w_;

  if (!r_held_ && !pause_r && chance(cfg.rvalid_rate)) {
    int pick = -1;
    uint64_t oldest = ~0ull;
    int ready_count = 0;
    for (int id = 0; id < 16; id++) {
      if (reads_[id].empty() || reads_[id].front().ready_cycle > now_) continue;
      ready_count++;
      if (cfg.reorder) {
        if (std::uniform_int_distribution<int>(1, ready_count)(rng_) == 1) pick = id;
      } else if (reads_[id].front().ready_cycle < oldest) {
        oldest = reads_[id].front().ready_cycle;
        pick = id;
      }
    }
    if (pick >= 0) {
      Burst& burst = reads_[pick].front();
      uint64_t addr = beat_addr(burst, burst.beat);
      uint64_t window = addr & ~uint64_t(burst.size - 1);
      uint64_t bus_base = addr / bus_bytes_ * bus_bytes_;
      uint8_t resp = kOkay;
      if (burst.random_error) resp = cfg.random_error_resp;
      range_error(burst.id, window, window + burst.size, &resp);
      r_beat_.rid = burst.id;
      r_beat_.rresp = resp;
      r_beat_.rlast = burst.beat + 1 == burst.beats;
      if (resp == kOkay) {
        mem.read(bus_base, r_beat_.rdata, bus_bytes_);
      } else {
        std::memset(r_beat_.rdata, 0, sizeof r_beat_.rdata);
        error_events.push_back(ErrorEvent{burst.id, burst.addr, window, resp, now_});
      }
      r_id_ = uint8_t(pick);
      r_held_ = true;
    }
  }
  in.rvalid = r_held_;
  in.rid = r_beat_.rid;
  in.rresp = r_beat_.rresp;
  in.rlast = r_beat_.rlast;
  std::memcpy(in.rdata, r_beat_.rdata, sizeof in.rdata);

  if (!b_held_ && !pause_b && chance(cfg.bvalid_rate)) {
    int pick = -1;
    int ready_count = 0;
    uint64_t oldest = ~0ull;
    for (int id = 0; id < 16; id++) {
      if (b_queues_[id].empty() || b_queues_[id].front().ready_cycle > now_) continue;
      ready_count++;
      if (cfg.reorder) {
        if (std::uniform_int_distribution<int>(1, ready_count)(rng_) == 1) pick = id;
      } else if (b_queues_[id].front().ready_cycle < oldest) {
        oldest = b_queues_[id].front().ready_cycle;
        pick = id;
      }
    }
    if (pick >= 0) {
      b_resp_ = b_queues_[pick].front();
      b_held_ = true;
    }
  }
  in.bvalid = b_held_;
  in.bid = b_resp_.id;
  in.bresp = b_resp_.resp;
}

void AxiMem::check_stable(const AxiMasterOut& out) {
  if (prev_ar_pending_) {
    if (!out.arvalid)
      violation("ARVALID dropped before ARREADY");
    else if (out.araddr != prev_.araddr || out.arid != prev_.arid || out.arlen != prev_.arlen ||
             out.arsize != prev_.arsize)
      violation("AR payload changed while waiting for ARREADY");
  }
  if (prev_aw_pending_) {
    if (!out.awvalid)
      violation("AWVALID dropped before AWREADY");
    else if (out.awaddr != prev_.awaddr || out.awid != prev_.awid || out.awlen != prev_.awlen ||
             out.awsize != prev_.awsize)
      violation("AW payload changed while waiting for AWREADY");
  }
  if (prev_w_pending_) {
    if (!out.wvalid)
      violation("WVALID dropped before WREADY");
    else if (out.wstrb != prev_.wstrb || out.wlast != prev_.wlast ||
             std::memcmp(out.wdata, prev_.wdata, bus_bytes_) != 0)
      violation("W payload changed while waiting for WREADY");
  }
}

void AxiMem::clock(const AxiMasterOut& out, const AxiMasterIn& in, uint64_t cycle) {
  now_ = cycle;
  check_stable(out);
  if (out.arvalid && !prev_ar_pending_) ar_since_ = now_;
  if (out.awvalid && !prev_aw_pending_) aw_since_ = now_;
  uint32_t reads_before = outstanding_reads;
  uint32_t writes_before = outstanding_writes;
  bool read_ended = false;

  if (out.arvalid && in.arready) {
    check_burst("AR", out.arid, out.araddr, out.arlen, out.arsize, out.arburst, out.arcache,
                out.arprot);
    if (out.arid != kIdFetch && out.arid != kIdDmaRead)
      violation("AR with unexpected id " + hex(out.arid));
    Burst burst{out.arid, out.araddr, uint32_t(out.arlen) + 1, 1u << out.arsize,
                now_ + latency(), 0, false};
    if (out.arid == cfg.random_error_id) burst.random_error = chance(cfg.random_error_rate);
    reads_[out.arid & 15].push_back(burst);
    if (log_transfers)
      transfers.push_back(Transfer{Transfer::kAr, out.arid, out.araddr, out.arlen, 0, now_, ar_since_});
    late_burst(Transfer::kAr, out.arid, out.araddr, out.arlen, ar_since_);
    read_bursts++;
    read_lengths[burst.beats]++;
    IdTraffic& traffic_of_id = traffic[out.arid & 15];
    if (!traffic_of_id.seen) traffic_of_id.first_ar = now_;
    traffic_of_id.seen = true;
    outstanding_reads++;
    for (AddrWatch& watch : watches) {
      if (out.araddr < watch.low || out.araddr >= watch.high || watch.read_seen) continue;
      watch.read_seen = true;
      watch.first_ar = now_;
    }
  }

  if (in.rvalid && out.rready) {
    if (traffic[r_id_].beats == 0) traffic[r_id_].first_r = now_;
    traffic[r_id_].beats++;
    traffic[r_id_].last_r = now_;
    auto& queue = reads_[r_id_];
    if (!queue.empty()) {
      Burst& burst = queue.front();
      for (AddrWatch& watch : watches)
        if (burst.addr >= watch.low && burst.addr < watch.high) watch.last_r = now_;
      if (++burst.beat == burst.beats) {
        queue.pop_front();
        outstanding_reads--;
        read_ended = true;
        read_end_[r_id_] = now_;
        read_ended_[r_id_] = true;
      }
    }
    r_held_ = false;
  }

  if (out.awvalid && in.awready) {
    check_burst("AW", out.awid, out.awaddr, out.awlen, out.awsize, out.awburst, out.awcache,
                out.awprot);
    if (out.awid != kIdRecord && out.awid != kIdDmaWrite)
      violation("AW with unexpected id " + hex(out.awid));
    Burst burst{out.awid, out.awaddr, uint32_t(out.awlen) + 1, 1u << out.awsize, 0, 0, false};
    if (out.awid == cfg.random_error_id) burst.random_error = chance(cfg.random_error_rate);
    aw_queue_.push_back(burst);
    if (log_transfers)
      transfers.push_back(Transfer{Transfer::kAw, out.awid, out.awaddr, out.awlen, 0, now_, aw_since_});
    if (out.awid == kIdRecord) open_record_watches(out.awaddr);
    late_burst(Transfer::kAw, out.awid, out.awaddr, out.awlen, aw_since_);
    write_bursts++;
    write_lengths[uint32_t(out.awlen) + 1]++;
    IdWriteTraffic& writes_of_id = write_traffic[out.awid & 15];
    if (!writes_of_id.seen) writes_of_id.first_aw = now_;
    writes_of_id.seen = true;
    outstanding_writes++;
    for (AddrWatch& watch : watches) {
      if (out.awaddr < watch.low || out.awaddr >= watch.high || watch.write_seen) continue;
      watch.write_seen = true;
      watch.first_aw = now_;
    }
  }

  if (out.wvalid && in.wready) {
    size_t ahead = w_queue_.size();
    for (const Burst& burst : aw_queue_) {
      if (ahead >= burst.beats) {
        ahead -= burst.beats;
        continue;
      }
      IdWriteTraffic& writes_of_id = write_traffic[burst.id & 15];
      if (writes_of_id.beats == 0) writes_of_id.first_w = now_;
      writes_of_id.beats++;
      writes_of_id.last_w = now_;
      break;
    }
    WriteBeat beat;
    std::memcpy(beat.data, out.wdata, sizeof beat.data);
    beat.strobe = out.wstrb;
    beat.last = out.wlast;
    w_queue_.push_back(beat);
  }
  finish_write(cycle);

  if (in.bvalid && out.bready) {
    auto& queue = b_queues_[b_resp_.id & 15];
    if (!queue.empty()) queue.pop_front();
    if (log_transfers)
      transfers.push_back(Transfer{Transfer::kB, b_resp_.id, b_resp_.addr, 0, b_resp_.resp, now_});
    outstanding_writes--;
    last_b = now_;
    write_end_[b_resp_.id & 15] = now_;
    write_ended_[b_resp_.id & 15] = true;
    b_held_ = false;
  }

  // A burst that ends on the edge on which another is issued has left by then, so the limits
  // are checked on the counts after the edge.
  if (reads_before == kMaxOutstandingReads && read_ended && out.arvalid && in.arready)
    read_swaps_at_limit++;
  if (writes_before == kMaxOutstandingWrites && in.bvalid && out.bready && out.awvalid && in.awready)
    write_swaps_at_limit++;
  if (outstanding_reads > kMaxOutstandingReads)
    violation(std::to_string(outstanding_reads) + " reads outstanding, limit 64");
  if (outstanding_writes > kMaxOutstandingWrites)
    violation(std::to_string(outstanding_writes) + " writes outstanding, limit 32");
  peak_reads = std::max(peak_reads, outstanding_reads);
  peak_writes = std::max(peak_writes, outstanding_writes);

  prev_ = out;
  prev_ar_pending_ = out.arvalid && !in.arready;
  prev_aw_pending_ = out.awvalid && !in.awready;
  prev_w_pending_ = out.wvalid && !in.wready;
}

void AxiMem::finish_write(uint64_t cycle) {
  (void)cycle;
  while (!aw_queue_.empty()) {
    Burst& burst = aw_queue_.front();
    // a beat flagged last ends the burst early, and the error is reported below
    size_t have = 0;
    bool early_last = false;
    for (; have < w_queue_.size() && have < burst.beats; have++) {
      if (w_queue_[have].last && have + 1 < burst.beats) {
        early_last = true;
        have++;
        break;
      }
    }
    if (!early_last && have < burst.beats) return;

    std::string name = "W burst id " + hex(burst.id) + " addr " + hex(burst.addr);
    if (early_last) violation(name + ": WLAST on beat " + std::to_string(have - 1));
    else if (!w_queue_[burst.beats - 1].last) violation(name + ": no WLAST on the last beat");

    uint8_t resp = burst.random_error ? cfg.random_error_resp : uint8_t(kOkay);
    for (uint32_t beat = 0; beat < have; beat++) {
      uint64_t addr = beat_addr(burst, beat);
      uint64_t window = addr & ~uint64_t(burst.size - 1);
      range_error(burst.id, window, window + burst.size, &resp);
      uint64_t stray = w_queue_[beat].strobe & ~lane_mask(burst, beat);
      if (stray) violation(name + ": WSTRB " + hex(w_queue_[beat].strobe) + " outside beat " +
                           std::to_string(beat) + " lanes");
    }
    if (resp == kOkay) {
      for (uint32_t beat = 0; beat < have; beat++) {
        uint64_t bus_base = beat_addr(burst, beat) / bus_bytes_ * bus_bytes_;
        for (uint32_t lane = 0; lane < bus_bytes_; lane++)
          if (w_queue_[beat].strobe >> lane & 1) mem.write8(bus_base + lane, w_queue_[beat].data[lane]);
      }
    } else {
      error_events.push_back(ErrorEvent{burst.id, burst.addr, burst.addr, resp, now_});
    }
    if (burst.id == kIdRecord)
      small_writes.push_back(WriteEvent{burst.id, burst.addr, uint8_t(burst.beats - 1),
                                        uint8_t(__builtin_ctz(burst.size)), w_queue_[0].strobe,
                                        resp});
    b_queues_[burst.id & 15].push_back(Response{burst.id, resp, now_ + latency(), burst.addr});
    w_queue_.erase(w_queue_.begin(), w_queue_.begin() + have);
    aw_queue_.pop_front();
  }
}

}  // namespace jm
