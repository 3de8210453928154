#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "jm_model.h"
#include "jm_sparse_mem.h"

namespace jm {

constexpr int kMaxBusBytes = 64;

// master outputs sampled before the clock edge
struct AxiMasterOut {
  bool awvalid;
  uint8_t awid;
  uint64_t awaddr;
  uint8_t awlen;
  uint8_t awsize;
  uint8_t awburst;
  uint8_t awcache;
  uint8_t awprot;
  bool wvalid;
  uint8_t wdata[kMaxBusBytes];
  uint64_t wstrb;
  bool wlast;
  bool bready;
  bool arvalid;
  uint8_t arid;
  uint64_t araddr;
  uint8_t arlen;
  uint8_t arsize;
  uint8_t arburst;
  uint8_t arcache;
  uint8_t arprot;
  bool rready;
};

// slave outputs driven for the coming clock edge
struct AxiMasterIn {
  bool awready;
  bool wready;
  bool arready;
  bool bvalid;
  uint8_t bid;
  uint8_t bresp;
  bool rvalid;
  uint8_t rid;
  uint8_t rdata[kMaxBusBytes];
  uint8_t rresp;
  bool rlast;
};

// channels that pauses apply to
constexpr uint8_t kPauseAr = 0x01;
constexpr uint8_t kPauseR = 0x02;
constexpr uint8_t kPauseAw = 0x04;
constexpr uint8_t kPauseW = 0x08;
constexpr uint8_t kPauseB = 0x10;

struct AxiMemCfg {
  uint32_t min_latency = 1;
  uint32_t max_latency = 20;
  double arready_rate = 0.7;
  double awready_rate = 0.7;
  double wready_rate = 0.7;
  double rvalid_rate = 0.8;
  double bvalid_rate = 0.8;
  bool reorder = true;
  double random_error_rate = 0.0;
  uint8_t random_error_id = 0xFF;
  uint8_t random_error_resp = kSlverr;
  // A pause of pause_min to pause_max cycles starts on each channel of pause_channels with
  // pause_rate per cycle. It holds the ready of AR, AW and W low and starts no R beat or B
  // response, while a valid already shown stays.
  uint8_t pause_channels = 0;
  double pause_rate = 0.0;
  uint32_t pause_min = 50;
  uint32_t pause_max = 400;
};

struct ErrorEvent {
  uint8_t id;
  uint64_t burst_addr;
  uint64_t beat_addr;
  uint8_t resp;
  uint64_t cycle = 0;
};

// read traffic of one ID since the counters were last cleared
struct IdTraffic {
  bool seen = false;
  uint64_t first_ar = 0;
  uint64_t first_r = 0;
  uint64_t last_r = 0;
  uint64_t beats = 0;
};

// write traffic of one ID, with W beats matched to their AW in order
struct IdWriteTraffic {
  bool seen = false;
  uint64_t first_aw = 0;
  uint64_t first_w = 0;
  uint64_t last_w = 0;
  uint64_t beats = 0;
};

// first and last AR, R and AW cycles of the bursts that start in [low, high)
struct AddrWatch {
  uint64_t low;
  uint64_t high;
  bool read_seen = false;
  uint64_t first_ar = 0;
  uint64_t last_r = 0;
  bool write_seen = false;
  uint64_t first_aw = 0;
};

// an accepted AR or AW, or a B response taken by the master
struct Transfer {
  enum Kind : uint8_t { kAr, kAw, kB } kind;
  uint8_t id;
  uint64_t addr;
  uint8_t len;
  uint8_t resp;
  uint64_t cycle;
  // first cycle of VALID for an AR or AW
  uint64_t valid_cycle = 0;
};

// Bursts of the IDs in id_mask around the AW of the completion record at record_addr, the
// first one accepted after the watch was made. A burst counts as open when it was still
// outstanding in the cycle in which that AWVALID rose, and as late when it was accepted in
// that cycle or after it.
struct RecordWatch {
  uint64_t record_addr;
  uint16_t id_mask;
  bool seen = false;
  uint64_t record_valid = 0;
  uint64_t record_cycle = 0;
  std::vector<std::string> open;
  std::vector<Transfer> late;
};

struct WriteEvent {
  uint8_t id;
  uint64_t addr;
  uint8_t len;
  uint8_t size;
  uint64_t first_strobe;
  uint8_t resp;
};

class AxiMem {
 public:
  AxiMem(uint32_t bus_bytes, uint64_t seed);

  void drive(AxiMasterIn& in);
  void clock(const AxiMasterOut& out, const AxiMasterIn& in, uint64_t cycle);
  void reset();
  std::string state() const;
  // bursts issued and not yet answered whose start address lies in [low, high)
  uint32_t reads_in(uint64_t low, uint64_t high) const;
  uint32_t writes_in(uint64_t low, uint64_t high) const;
  // index of a new watch on bursts that start in [low, high)
  size_t watch(uint64_t low, uint64_t high);
  // index of a new watch on the record write at record_addr, see RecordWatch
  size_t watch_record(uint64_t record_addr, uint16_t id_mask);
  void clear_peaks() { peak_reads = outstanding_reads; peak_writes = outstanding_writes; }
  // an AR or AW shown in the last cycle and not accepted
  bool ar_waiting() const { return prev_ar_pending_; }
  bool aw_waiting() const { return prev_aw_pending_; }
  const AxiMasterOut& last_out() const { return prev_; }
  // starts a pause now on the given channels, which must be in pause_channels
  void pause(uint8_t channels, uint32_t cycles) {
    for (int channel = 0; channel < 5; channel++)
      if (channels >> channel & 1) pause_left_[channel] = cycles;
  }

  SparseMem mem;
  AxiMemCfg cfg;
  std::vector<ErrRange> errors;
  std::vector<std::string> violations;
  std::vector<ErrorEvent> error_events;
  std::vector<WriteEvent> small_writes;
  std::vector<AddrWatch> watches;
  std::vector<RecordWatch> record_watches;
  bool log_transfers = false;
  std::vector<Transfer> transfers;
  uint64_t read_bursts = 0;
  uint64_t write_bursts = 0;
  uint32_t outstanding_reads = 0;
  uint32_t outstanding_writes = 0;
  uint32_t peak_reads = 0;
  uint32_t peak_writes = 0;
  // edges at the limit on which one burst ended and another was accepted
  uint64_t read_swaps_at_limit = 0;
  uint64_t write_swaps_at_limit = 0;
  // bursts accepted, by length in beats
  std::map<uint32_t, uint64_t> read_lengths;
  std::map<uint32_t, uint64_t> write_lengths;
  IdTraffic traffic[16];
  IdWriteTraffic write_traffic[16];
  uint64_t last_b = 0;
  // cycles spent in pauses, per channel in the order of the kPause bits
  uint64_t pause_cycles[5] = {};

 private:
  struct Burst {
    uint8_t id;
    uint64_t addr;
    uint32_t beats;
    uint32_t size;
    uint64_t ready_cycle;
    uint32_t beat;
    bool random_error;
  };
  struct WriteBeat {
    uint8_t data[kMaxBusBytes];
    uint64_t strobe;
    bool last;
  };
  struct Response {
    uint8_t id;
    uint8_t resp;
    uint64_t ready_cycle;
    uint64_t addr;
  };

  uint64_t beat_addr(const Burst& burst, uint32_t beat) const;
  uint64_t lane_mask(const Burst& burst, uint32_t beat) const;
  bool range_error(uint8_t id, uint64_t low, uint64_t high, uint8_t* resp) const;
  bool check_burst(const char* channel, uint8_t id, uint64_t addr, uint8_t len, uint8_t size,
                   uint8_t burst, uint8_t cache, uint8_t prot);
  void finish_write(uint64_t cycle);
  void open_record_watches(uint64_t addr);
  void late_burst(Transfer::Kind kind, uint8_t id, uint64_t addr, uint8_t len, uint64_t since);
  void check_stable(const AxiMasterOut& out);
  uint32_t latency();
  bool chance(double rate);
  bool paused(int channel);
  void violation(const std::string& text);

  uint32_t bus_bytes_;
  std::mt19937_64 rng_;
  uint64_t now_ = 0;

  std::vector<std::deque<Burst>> reads_;
  std::deque<Burst> aw_queue_;
  std::deque<WriteBeat> w_queue_;
  std::vector<std::deque<Response>> b_queues_;

  bool r_held_ = false;
  uint8_t r_id_ = 0;
  AxiMasterIn r_beat_{};
  bool b_held_ = false;
  Response b_resp_{};

  uint32_t pause_left_[5] = {};
  bool ready_ar_ = false;
  bool ready_aw_ = false;
  bool ready_w_ = false;
  bool prev_ar_pending_ = false;
  bool prev_aw_pending_ = false;
  bool prev_w_pending_ = false;
  uint64_t ar_since_ = 0;
  uint64_t aw_since_ = 0;
  // cycle of the edge that ended the last read and the last write burst of each ID
  bool read_ended_[16] = {};
  bool write_ended_[16] = {};
  uint64_t read_end_[16] = {};
  uint64_t write_end_[16] = {};
  AxiMasterOut prev_{};
};

}  // namespace jm
