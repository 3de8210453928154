#pragma once

#include <algorithm>
#include <map>
#include <string>
#include <vector>

#include "jm_test_order.h"

namespace jm {

// a register read while a ring runs, with the cycles at which it was started and answered
struct Poll {
  uint32_t offset;
  uint64_t start;
  uint64_t end;
  uint32_t value;
};

// Reads the offsets in turn, and RING_HEAD after each round, until RING_HEAD reaches head.
inline std::vector<Poll> poll_until_head(Tb& tb, const std::vector<uint32_t>& offsets, uint32_t head,
                                         uint64_t max_cycles) {
  std::vector<Poll> polls;
  uint64_t begin = tb.cycle;
  for (;;) {
    for (uint32_t offset : offsets) {
      uint64_t start = tb.cycle;
      uint32_t value = tb.read_reg(offset);
      polls.push_back(Poll{offset, start, tb.cycle, value});
    }
    uint64_t start = tb.cycle;
    uint32_t value = tb.read_reg(reg::kRingHead);
    polls.push_back(Poll{reg::kRingHead, start, tb.cycle, value});
    if (value == head) return polls;
    if (tb.cycle - begin > max_cycles)
      tb.fatal("RING_HEAD did not reach " + std::to_string(head) + " within " +
               std::to_string(max_cycles) + " cycles while polling");
  }
}

// Memory transfers of one ring, taken from the transfer log and the address watches of the
// memory model and assigned to the commands of the ring by address and ID. Within one ring every
// memory byte may be read by one command, and written by one store or matmul and one signal at
// most, and the ranges of different commands lie at least one bus width apart, so that every
// burst has one owner.
class OrderLog {
 public:
  explicit OrderLog(Tb& test_bench) : tb_(test_bench) { tb_.axi.log_transfers = true; }

  void begin() {
    tb_.axi.transfers.clear();
    tb_.axi.watches.clear();
    commands_.clear();
    releases_.clear();
    polls_.clear();
  }

  // the commands of one submission, from the slot of the first
  void add(const std::vector<Cmd>& cmds, uint32_t first_slot) {
    for (size_t i = 0; i < cmds.size(); i++) {
      Entry entry;
      entry.slot = uint32_t((first_slot + i) % tb_.slots);
      entry.cmd = cmds[i];
      entry.opcode = cmds[i].bytes[0];
      entry.write_id = entry.opcode == kOpSignal ? kIdRecord : kIdDmaWrite;
      std::vector<Extent> extents;
      if (command_extents(tb_.cfg, cmds[i], &extents)) {
        for (const Extent& extent : extents)
          if (extent.memory) entry.memory.push_back(extent);
      } else if (entry.opcode == kOpSignal && (cmds[i].bytes[1] & 1)) {
        uint64_t addr = cmd_bytes(cmds[i], 16, 8);
        entry.memory.push_back(Extent{true, true, addr, addr + 4});
      }
      for (Extent& extent : entry.memory) {
        extent.low = extent.low / tb_.cfg.bus_bytes * tb_.cfg.bus_bytes;
        if (!extent.write) entry.watches.push_back(tb_.axi.watch(extent.low, extent.high));
      }
      commands_.push_back(entry);
    }
  }

  // a blocked wait released by a software SEM write that started at this cycle
  void release(uint32_t wait_slot, uint64_t cycle) { releases_.push_back({wait_slot, cycle}); }
  void polls(const std::vector<Poll>& polls, const std::map<uint32_t, uint32_t>& sem_before) {
    polls_ = polls;
    sem_before_ = sem_before;
  }

  // Checks the ring once the engine is idle. With records_complete, every command must have
  // exactly one record write in the log.
  void check(bool records_complete = true) {
    gather();
    check_records(records_complete);
    check_own_accesses();
    check_ordering_points();
    check_signal_writes();
    check_releases();
    check_polls();
    check_fence_records();
  }

  // write bursts whose responses came back in another order than their AWs across IDs
  uint64_t cross_id_inversions() const { return inversions_; }

 private:
  struct Entry {
    uint32_t slot = 0;
    uint8_t opcode = 0;
    uint8_t write_id = 0;
    Cmd cmd;
    std::vector<Extent> memory;
    std::vector<size_t> watches;
    // from the log
    bool accessed = false;
    uint64_t first_access = 0;
    uint64_t last_done = 0;
    uint32_t write_bursts = 0;
    uint32_t write_responses = 0;
    bool record_seen = false;
    uint64_t record_aw = 0;
    // the OKAY response of its record
    bool retired = false;
    uint64_t retire_cycle = 0;
    uint32_t record_writes = 0;
    Record record{};
  };
  struct Release {
    uint32_t slot;
    uint64_t cycle;
  };

  std::string name(const Entry& entry) const {
    return "slot " + std::to_string(entry.slot) + " (" + op_name(entry.opcode) + ")";
  }

  static std::string op_name(uint8_t opcode) {
    static const char* names[] = {"?",      "load",   "store", "matmul",   "post-process",
                                  "wait",   "signal", "fence", "interrupt"};
    return opcode <= kOpInterrupt ? names[opcode] : "opcode " + std::to_string(opcode);
  }

  bool is_record(const Transfer& transfer) const {
    uint64_t low = tb_.model.cq_base();
    return transfer.id == kIdRecord && transfer.addr >= low && transfer.addr < low + 8ull * tb_.slots;
  }

  Entry* owner(uint64_t addr, bool write, uint8_t id) {
    for (Entry& entry : commands_) {
      if (write && entry.write_id != id) continue;
      for (const Extent& extent : entry.memory)
        if (extent.write == write && addr >= extent.low && addr < extent.high) return &entry;
    }
    return nullptr;
  }

  Entry* by_slot(uint32_t slot) {
    for (Entry& entry : commands_)
      if (entry.slot == slot) return &entry;
    return nullptr;
  }

  size_t index_of(uint32_t slot) const {
    for (size_t i = 0; i < commands_.size(); i++)
      if (commands_[i].slot == slot) return i;
    return commands_.size();
  }

  void touch(Entry& entry, uint64_t cycle) {
    if (!entry.accessed || cycle < entry.first_access) entry.first_access = cycle;
    entry.accessed = true;
  }

  void gather() {
    record_order_.clear();
    record_events_.clear();
    inversions_ = 0;
    struct Write {
      uint8_t id;
      uint64_t aw;
      uint64_t b;
      bool answered;
    };
    std::vector<Write> writes;
    std::map<uint8_t, std::vector<size_t>> pending;

    for (const Transfer& transfer : tb_.axi.transfers) {
      if (transfer.kind == Transfer::kAw) {
        pending[transfer.id].push_back(writes.size());
        writes.push_back(Write{transfer.id, transfer.cycle, 0, false});
      } else if (transfer.kind == Transfer::kB) {
        auto& queue = pending[transfer.id];
        if (!queue.empty()) {
          writes[queue.front()].b = transfer.cycle;
          writes[queue.front()].answered = true;
          queue.erase(queue.begin());
        }
      }
      if (transfer.kind == Transfer::kAr && transfer.id == kIdFetch) continue;

      if (is_record(transfer)) {
        if (transfer.kind == Transfer::kAr) continue;
        record_events_.push_back(&transfer);
        uint32_t slot = uint32_t((transfer.addr - tb_.model.cq_base()) / 8);
        Entry* entry = by_slot(slot);
        if (transfer.kind == Transfer::kAw) {
          record_order_.push_back(slot);
          if (!entry) {
            tb_.check(false, "record write for slot " + std::to_string(slot) +
                                 ", which is not part of the ring under test, at cycle " +
                                 std::to_string(transfer.cycle));
            continue;
          }
          entry->record_writes++;
          if (!entry->record_seen) entry->record_aw = transfer.cycle;
          entry->record_seen = true;
        } else if (entry && !entry->retired && transfer.resp == kOkay) {
          entry->retired = true;
          entry->retire_cycle = transfer.cycle;
        }
        continue;
      }

      bool write = transfer.kind != Transfer::kAr;
      Entry* entry = owner(transfer.addr, write, transfer.id);
      if (!entry) {
        static const char* kinds[] = {"AR", "AW", "B"};
        tb_.check(false, std::string(kinds[transfer.kind]) + " id " + hex(transfer.id) + " at " +
                             hex(transfer.addr) + " in cycle " + std::to_string(transfer.cycle) +
                             " belongs to no command of the ring");
        continue;
      }
      if (transfer.kind == Transfer::kB) {
        entry->write_responses++;
        entry->last_done = std::max(entry->last_done, transfer.cycle);
      } else {
        touch(*entry, transfer.cycle);
        entry->write_bursts += write;
      }
    }

    for (Entry& entry : commands_) {
      for (size_t watch : entry.watches) {
        const AddrWatch& seen = tb_.axi.watches[watch];
        if (seen.read_seen) entry.last_done = std::max(entry.last_done, seen.last_r);
      }
      if (entry.record_seen) entry.record = tb_.dut_records(entry.slot, 1)[0];
    }

    for (size_t i = 0; i < writes.size(); i++)
      for (size_t j = i + 1; j < writes.size(); j++)
        inversions_ += writes[i].id != writes[j].id && writes[i].answered && writes[j].answered &&
                       writes[i].b > writes[j].b;
  }

  bool done(const Entry& entry) const { return entry.record_seen && entry.record.status == kDone; }

  void check_records(bool records_complete) {
    // ring order of the record AWs, which is also the order in which their data lands
    for (size_t i = 1; i < record_order_.size(); i++) {
      uint32_t want = (record_order_[i - 1] + 1) % tb_.slots;
      tb_.check(record_order_[i] == want, "record of slot " + std::to_string(record_order_[i]) +
                                              " written after that of slot " +
                                              std::to_string(record_order_[i - 1]) + ", expected slot " +
                                              std::to_string(want));
    }
    if (records_complete) {
      for (const Entry& entry : commands_)
        tb_.check(entry.record_writes == 1, name(entry) + " has " + std::to_string(entry.record_writes) +
                                                " record writes");
    }

    // a response taken on the edge of a new AW has left by then
    std::vector<const Transfer*> events = record_events_;
    std::stable_sort(events.begin(), events.end(), [](const Transfer* a, const Transfer* b) {
      return a->cycle != b->cycle ? a->cycle < b->cycle : a->kind > b->kind;
    });
    int level = 0;
    for (const Transfer* event : events) {
      level += event->kind == Transfer::kAw ? 1 : -1;
      if (level > kRecordsInFlight) {
        tb_.check(false, std::to_string(level) + " record writes outstanding at cycle " +
                             std::to_string(event->cycle) + ", limit 4");
        break;
      }
    }
  }

  // a retired load, store, matmul or signal has received every read beat and write response
  void check_own_accesses() {
    for (const Entry& entry : commands_) {
      if (!done(entry) || !entry.accessed) continue;
      tb_.check(entry.write_responses == entry.write_bursts,
                name(entry) + " is DONE with " + std::to_string(entry.write_bursts) + " write bursts and " +
                    std::to_string(entry.write_responses) + " responses");
      tb_.check(entry.record_aw > entry.last_done,
                name(entry) + " record AW at cycle " + std::to_string(entry.record_aw) +
                    ", its last read beat or write response at cycle " + std::to_string(entry.last_done));
    }
  }

  static bool ordering_point(uint8_t opcode) {
    return opcode == kOpFence || opcode == kOpSignal || opcode == kOpInterrupt;
  }

  // Every access of a command before a fence, signal or interrupt ends before any access of a
  // command after it starts. A fence's own record follows every earlier access as well.
  void check_ordering_points() {
    size_t count = commands_.size();
    for (size_t point = 0; point < count; point++) {
      const Entry& sync = commands_[point];
      if (!ordering_point(sync.opcode)) continue;
      const Entry* last = nullptr;
      for (size_t i = 0; i < point; i++)
        if (commands_[i].accessed && (!last || commands_[i].last_done > last->last_done)) last = &commands_[i];
      if (!last) continue;
      for (size_t i = point + 1; i < count; i++) {
        const Entry& later = commands_[i];
        if (!later.accessed) continue;
        tb_.check(later.first_access > last->last_done,
                  name(later) + " issued its first burst at cycle " + std::to_string(later.first_access) +
                      " across the " + op_name(sync.opcode) + " at slot " + std::to_string(sync.slot) +
                      ", while " + name(*last) + " had a transfer until cycle " +
                      std::to_string(last->last_done));
      }
      if (sync.opcode == kOpFence && sync.record_seen)
        tb_.check(sync.record_aw > last->last_done,
                  name(sync) + " record AW at cycle " + std::to_string(sync.record_aw) + " before " +
                      name(*last) + " ended its transfers at cycle " + std::to_string(last->last_done));
    }
  }

  // a signal writes memory only once every earlier command has retired
  void check_signal_writes() {
    for (size_t point = 0; point < commands_.size(); point++) {
      const Entry& signal = commands_[point];
      if (signal.opcode != kOpSignal || !signal.accessed) continue;
      for (size_t i = 0; i < point; i++) {
        const Entry& earlier = commands_[i];
        tb_.check(earlier.retired && earlier.retire_cycle < signal.first_access,
                  name(signal) + " wrote memory at cycle " + std::to_string(signal.first_access) +
                      " before " + name(earlier) + " retired (record response " +
                      (earlier.retired ? "at cycle " + std::to_string(earlier.retire_cycle) : "never") + ")");
      }
    }
  }

  // no command after a blocked wait touches memory or retires before the SEM write that frees it
  void check_releases() {
    for (const Release& release : releases_) {
      size_t point = index_of(release.slot);
      for (size_t i = point; i < commands_.size(); i++) {
        const Entry& later = commands_[i];
        if (i > point && later.accessed)
          tb_.check(later.first_access > release.cycle,
                    name(later) + " issued a burst at cycle " + std::to_string(later.first_access) +
                        " behind the wait at slot " + std::to_string(release.slot) +
                        ", whose SEM write started at cycle " + std::to_string(release.cycle));
        if (later.record_seen)
          tb_.check(later.record_aw > release.cycle,
                    name(later) + " record AW at cycle " + std::to_string(later.record_aw) +
                        " behind the wait at slot " + std::to_string(release.slot) +
                        ", whose SEM write started at cycle " + std::to_string(release.cycle));
      }
    }
  }

  // The first read that shows an interrupt bit or a signal's add must end after every earlier
  // record response, and a read started after the command's own record response must show it.
  // RING_HEAD must not pass a command before its record response.
  void check_polls() {
    if (polls_.empty()) return;
    for (size_t point = 0; point < commands_.size(); point++) {
      const Entry& sync = commands_[point];
      uint32_t offset = 0;
      uint32_t before = 0;
      if (sync.opcode == kOpInterrupt) {
        offset = reg::kIntStatus;
      } else if (sync.opcode == kOpSignal && !(sync.cmd.bytes[1] & 1)) {
        offset = reg::kSem0 + 4 * (sync.cmd.bytes[4] & 0xF);
        auto found = sem_before_.find(offset);
        if (found == sem_before_.end()) continue;
        before = found->second;
      } else {
        continue;
      }
      uint32_t bit = 1u << (sync.cmd.bytes[4] & 7);
      auto shows = [&](const Poll& poll) {
        return sync.opcode == kOpInterrupt ? (poll.value & bit) != 0 : poll.value != before;
      };
      const Poll* first = nullptr;
      for (const Poll& poll : polls_)
        if (poll.offset == offset && shows(poll)) {
          first = &poll;
          break;
        }
      std::string what = sync.opcode == kOpInterrupt ? "INT_STATUS bit " + std::to_string(sync.cmd.bytes[4] & 7)
                                                     : "the add to SEM" + std::to_string(sync.cmd.bytes[4] & 0xF);
      if (first) {
        for (size_t i = 0; i < point; i++) {
          const Entry& earlier = commands_[i];
          tb_.check(earlier.retired && earlier.retire_cycle < first->end,
                    what + " of " + name(sync) + " read back at cycle " + std::to_string(first->end) +
                        " before " + name(earlier) + " retired (record response " +
                        (earlier.retired ? "at cycle " + std::to_string(earlier.retire_cycle) : "never") +
                        ")");
        }
      }
      if (!sync.retired) continue;
      for (const Poll& poll : polls_)
        if (poll.offset == offset && poll.start > sync.retire_cycle) {
          tb_.check(shows(poll), what + " not shown at cycle " + std::to_string(poll.end) + " after " +
                                     name(sync) + " retired at cycle " + std::to_string(sync.retire_cycle));
          break;
        }
    }

    uint32_t first_slot = commands_.empty() ? 0 : commands_.front().slot;
    for (const Poll& poll : polls_) {
      if (poll.offset != reg::kRingHead) continue;
      uint32_t passed = (poll.value + tb_.slots - first_slot) % tb_.slots;
      for (uint32_t i = 0; i < passed && i < commands_.size(); i++) {
        const Entry& entry = commands_[i];
        if (!(entry.retired && entry.retire_cycle < poll.end)) {
          tb_.check(false, "RING_HEAD read " + std::to_string(poll.value) + " at cycle " +
                               std::to_string(poll.end) + ", past " + name(entry) +
                               " whose record response came " +
                               (entry.retired ? "at cycle " + std::to_string(entry.retire_cycle) : "never"));
          break;
        }
      }
    }
  }

  // A load, store or matmul behind a fence is dispatched only once every command ahead of the
  // fence has retired, while the fence's own record may go out before their responses.
  void check_fence_records() {
    uint32_t fences = 0;
    for (size_t point = 0; point < commands_.size(); point++) {
      if (commands_[point].opcode != kOpFence) continue;
      fences++;
      for (size_t i = point + 1; i < commands_.size(); i++) {
        const Entry& later = commands_[i];
        if (!later.accessed || later.opcode == kOpSignal) continue;
        for (size_t j = 0; j < point; j++) {
          const Entry& earlier = commands_[j];
          if (earlier.retired && earlier.retire_cycle < later.first_access) continue;
          tb_.check(false, name(later) + " issued its first burst at cycle " + std::to_string(later.first_access) +
                               " behind the fence at slot " + std::to_string(commands_[point].slot) + ", before " +
                               name(earlier) + " retired (record response " +
                               (earlier.retired ? "at cycle " + std::to_string(earlier.retire_cycle) : "never") + ")");
          break;
        }
      }
    }
    tb_.note("ring of " + std::to_string(commands_.size()) + " commands, " + std::to_string(fences) + " fences, " +
             std::to_string(inversions_) + " write responses out of AW order across IDs");
  }

  Tb& tb_;
  std::vector<Entry> commands_;
  std::vector<Release> releases_;
  std::vector<Poll> polls_;
  std::map<uint32_t, uint32_t> sem_before_;
  std::vector<uint32_t> record_order_;
  std::vector<const Transfer*> record_events_;
  uint64_t inversions_ = 0;
};

}  // namespace jm
