// AXI4 slave DRAM model for C++ testbenches
#ifndef THB_AXI_DRAM_H
#define THB_AXI_DRAM_H

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <unordered_map>
#include <vector>

namespace thb {

// AXI4 slave with a sparse byte store, for a 256-bit, 40-bit address, 6-bit ID
// master issuing INCR bursts.
//
// The harness calls step() once per clock cycle, after the rising edge has been
// evaluated and the model's outputs of the previous step() have been applied
// and settled (outputs of the DUT sampled just before the next rising edge):
//
//   for (;;) {
//     axi_drive(*top, slave);          // model outputs into the DUT
//     top->clk_i = 0; top->eval();
//     axi_sample(*top, master);        // DUT outputs, settled
//     dram.step(master, slave, !top->rst_ni);
//     top->clk_i = 1; top->eval();
//   }
//
// step() takes every handshake that happens at the coming edge (valid and
// ready both high in the sampled cycle), then fills in the slave outputs for
// the next cycle. The slave outputs never depend combinationally on the
// master's outputs of the same cycle.
//
// Latency N means the first R beat of a burst is offered N cycles after the
// cycle of its AR handshake (N >= 1), and a B response N cycles after the
// cycle in which both the AW and the last W beat have been taken. Reads take
// their data from the store at the AR handshake, and writes update the store
// once their AW and last W beat are in, unless the write is answered with an
// error, in which case the store is left alone.
//
// Checks on the master (each failure is appended to errors()):
//   AR, AW and W valid held and payload stable until the handshake,
//   WLAST on exactly the last beat of each burst,
//   ARLEN/AWLEN, ARSIZE/AWSIZE and ARBURST/AWBURST as configured,
//   address aligned to the burst when configured, no 4 KiB crossing,
//   no AR, AW or W valid while in reset,
//   and, with check_hazards, no read issued to a line with a write in flight,
//   no write to a line with a read in flight, and no two writes in flight to
//   one line with different IDs (AXI orders none of these).
class AxiDram {
 public:
  static constexpr unsigned kDataBytes = 32;
  static constexpr unsigned kDataWords = kDataBytes / 4;
  static constexpr unsigned kLineBytes = 64;
  static constexpr unsigned kIdBits = 6;
  static constexpr uint64_t kAddrMask = (uint64_t{1} << 40) - 1;

  enum Resp : uint8_t { kOkay = 0, kExOkay = 1, kSlvErr = 2, kDecErr = 3 };
  enum Fill : uint8_t { kFillZero, kFillPattern };
  enum Dir : uint8_t { kRead = 1, kWrite = 2, kBoth = 3 };

  // DUT outputs, sampled once per cycle
  struct MasterOut {
    bool awvalid = false;
    uint32_t awid = 0;
    uint64_t awaddr = 0;
    uint32_t awlen = 0;
    uint32_t awsize = 0;
    uint32_t awburst = 0;
    bool wvalid = false;
    uint32_t wdata[kDataWords] = {};
    uint32_t wstrb = 0;
    bool wlast = false;
    bool bready = false;
    bool arvalid = false;
    uint32_t arid = 0;
    uint64_t araddr = 0;
    uint32_t arlen = 0;
    uint32_t arsize = 0;
    uint32_t arburst = 0;
    bool rready = false;
  };

  // Model outputs, driven into the DUT for the next cycle
  struct SlaveOut {
    bool awready = false;
    bool wready = false;
    bool bvalid = false;
    uint32_t bid = 0;
    uint32_t bresp = 0;
    bool arready = false;
    bool rvalid = false;
    uint32_t rid = 0;
    uint32_t rdata[kDataWords] = {};
    uint32_t rresp = 0;
    bool rlast = false;
  };

  struct Config {
    uint64_t seed = 1;

    // Latency in cycles, uniform over [min, max]; min == max is fixed latency
    unsigned read_latency_min = 20;
    unsigned read_latency_max = 20;
    unsigned write_latency_min = 20;
    unsigned write_latency_max = 20;

    // Backpressure: probability per cycle that a ready is high, or that a
    // due R beat or B response is offered
    double ar_ready = 1.0;
    double aw_ready = 1.0;
    double w_ready = 1.0;
    double r_valid = 1.0;
    double b_valid = 1.0;

    // Slots for accepted but unanswered bursts (0 means no limit)
    unsigned max_reads = 0;
    unsigned max_writes = 0;

    // Return due bursts of different IDs in random order, and interleave
    // their beats, rather than oldest first and whole
    bool reorder = true;
    bool interleave = false;

    // Expected burst shape (-1 accepts any) and alignment to the burst size
    int expect_len = 1;
    int expect_size = 5;
    int expect_burst = 1;
    bool expect_aligned = true;

    bool check_hazards = true;

    // Content of bytes never written
    Fill fill = kFillZero;

    // Random error responses: probability per burst, SLVERR or DECERR with
    // equal odds; on reads the error goes on every beat, or with
    // error_one_beat on one random beat only
    double read_error = 0.0;
    double write_error = 0.0;
    bool error_one_beat = false;
    Resp error_resp = kOkay;  // anything but kOkay replaces the random choice
  };

  struct Stats {
    uint64_t cycles = 0;
    uint64_t reads = 0;
    uint64_t writes = 0;
    uint64_t read_beats = 0;
    uint64_t write_beats = 0;
    uint64_t read_errors = 0;
    uint64_t write_errors = 0;
    unsigned outstanding_reads = 0;
    unsigned outstanding_writes = 0;
    unsigned max_outstanding_reads = 0;
    unsigned max_outstanding_writes = 0;
    uint64_t read_latency_sum = 0;  // AR handshake to last R beat, in cycles
  };

  AxiDram();
  explicit AxiDram(const Config& config);

  // Per-cycle update; in_reset drops every burst in flight (the store keeps
  // its contents) and drives every valid and ready low
  void step(const MasterOut& master, SlaveOut& slave, bool in_reset = false);

  // Settings may change between steps (backpressure, latency, errors)
  Config& config() { return config_; }
  void set_fixed_latency(unsigned cycles);
  void set_variable_latency(unsigned min_cycles, unsigned max_cycles);
  void set_backpressure(double ready, double valid);

  // Backing store, byte addressed
  uint8_t read_byte(uint64_t addr) const;
  void write_byte(uint64_t addr, uint8_t value);
  void read_bytes(uint64_t addr, uint8_t* data, size_t count) const;
  void write_bytes(uint64_t addr, const uint8_t* data, size_t count);
  uint32_t read_word(uint64_t addr) const;
  void write_word(uint64_t addr, uint32_t value);
  bool line_present(uint64_t addr) const;
  std::vector<uint64_t> lines_present() const;  // line addresses (byte address / 64)
  void clear_memory() { lines_.clear(); }
  uint8_t fill_byte(uint64_t addr) const;

  // Errors on one line (any address in it): the next count accesses in the
  // given direction get resp; count < 0 keeps it for good
  void inject_error(uint64_t addr, Resp resp, Dir dir = kBoth, int count = -1);
  void clear_injected_errors() { injected_.clear(); }
  void clear_injected_error(uint64_t addr) { injected_.erase((addr & kAddrMask) / kLineBytes); }

  const Stats& stats() const { return stats_; }
  void clear_stats();
  const std::vector<std::string>& errors() const { return errors_; }
  bool ok() const { return errors_.empty(); }
  bool idle() const;
  uint64_t cycle() const { return stats_.cycles; }

 private:
  using Line = std::array<uint8_t, kLineBytes>;

  struct ReadBurst {
    uint32_t id;
    uint64_t addr;
    unsigned len;
    unsigned size;
    uint64_t due;
    uint64_t start;
    unsigned beat;
    uint64_t serial;
    std::vector<std::array<uint32_t, kDataWords>> data;
    std::vector<uint8_t> resp;
  };

  struct WriteBurst {
    uint32_t id;
    uint64_t addr;
    unsigned len;
    unsigned size;
    bool have_aw;
    std::vector<std::array<uint32_t, kDataWords>> data;
    std::vector<uint32_t> strb;
    bool complete;
    uint64_t due;
    uint8_t resp;
  };

  struct Injected {
    Resp resp;
    Dir dir;
    int count;
  };

  uint64_t next_random();
  bool chance(double probability);
  unsigned uniform(unsigned low, unsigned high);
  void error(const std::string& text);

  void check_address(const char* channel, uint64_t addr, unsigned len, unsigned size,
                     unsigned burst);
  void check_hold(const MasterOut& master);
  uint8_t pick_error(uint64_t addr, Dir dir);
  uint64_t beat_address(uint64_t addr, unsigned size, unsigned beat) const;
  void take_ar(const MasterOut& master);
  void take_aw(const MasterOut& master);
  void take_w(const MasterOut& master);
  void finish_write(WriteBurst& burst);
  void choose_read(SlaveOut& slave);
  void choose_write_response(SlaveOut& slave);
  void span_lines(uint64_t addr, unsigned len, unsigned size, std::vector<uint64_t>& lines) const;
  bool read_in_flight(uint64_t line) const;
  bool write_in_flight(uint64_t line, bool any_id, uint32_t id) const;
  void drop_all();

  Config config_;
  Stats stats_;
  uint64_t random_state_;
  std::vector<std::string> errors_;
  std::unordered_map<uint64_t, Line> lines_;
  std::unordered_map<uint64_t, Injected> injected_;

  std::deque<ReadBurst> reads_;
  std::deque<WriteBurst> writes_;  // in AW order, W data may come first
  std::deque<WriteBurst> responses_;
  uint64_t next_serial_ = 0;
  int64_t read_active_ = -1;   // burst with beats returned, none left to others
  int64_t read_offered_ = -1;  // burst of the beat on R
  int write_offered_ = -1;     // response on B

  SlaveOut out_;
  SlaveOut last_out_;
  MasterOut last_;
  bool last_valid_ = false;
};

// Pin helpers for a Verilated model whose AXI ports are named as on thb_top
// (m_axi_awvalid_o, m_axi_rdata_i, ...)
template <typename Top>
void axi_sample(const Top& top, AxiDram::MasterOut& master) {
  master.awvalid = top.m_axi_awvalid_o;
  master.awid = top.m_axi_awid_o;
  master.awaddr = top.m_axi_awaddr_o;
  master.awlen = top.m_axi_awlen_o;
  master.awsize = top.m_axi_awsize_o;
  master.awburst = top.m_axi_awburst_o;
  master.wvalid = top.m_axi_wvalid_o;
  for (unsigned word = 0; word < AxiDram::kDataWords; ++word) {
    master.wdata[word] = top.m_axi_wdata_o[word];
  }
  master.wstrb = top.m_axi_wstrb_o;
  master.wlast = top.m_axi_wlast_o;
  master.bready = top.m_axi_bready_o;
  master.arvalid = top.m_axi_arvalid_o;
  master.arid = top.m_axi_arid_o;
  master.araddr = top.m_axi_araddr_o;
  master.arlen = top.m_axi_arlen_o;
  master.arsize = top.m_axi_arsize_o;
  master.arburst = top.m_axi_arburst_o;
  master.rready = top.m_axi_rready_o;
}

template <typename Top>
void axi_drive(Top& top, const AxiDram::SlaveOut& slave) {
  top.m_axi_awready_i = slave.awready;
  top.m_axi_wready_i = slave.wready;
  top.m_axi_bvalid_i = slave.bvalid;
  top.m_axi_bid_i = slave.bid;
  top.m_axi_bresp_i = slave.bresp;
  top.m_axi_arready_i = slave.arready;
  top.m_axi_rvalid_i = slave.rvalid;
  top.m_axi_rid_i = slave.rid;
  for (unsigned word = 0; word < AxiDram::kDataWords; ++word) {
    top.m_axi_rdata_i[word] = slave.rdata[word];
  }
  top.m_axi_rresp_i = slave.rresp;
  top.m_axi_rlast_i = slave.rlast;
}

}  // namespace thb

#endif  // THB_AXI_DRAM_H
