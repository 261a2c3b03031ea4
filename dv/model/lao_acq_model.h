#ifndef LAO_ACQ_MODEL_H
#define LAO_ACQ_MODEL_H

#include <cstdint>
#include <vector>

namespace lao {

// One acquire command as control hands it to the engine
struct AcqRequest {
  unsigned chan = 0;
  uint8_t tag = 0;
  unsigned blocks_m1 = 0;
  unsigned bins_m1 = 0;
  unsigned tcoh_m1 = 0;
  unsigned nnc_m1 = 0;
  unsigned stages = 0;
  unsigned sideband = 0;             // 0 E5a, 1 E5b
  unsigned mode = 0;
  uint32_t start_chip = 0;
  int32_t carr_freq = 0;
  int32_t bin_step = 0;
  uint32_t code_rate = 0;
  uint8_t ratio = 0;                 // Q4.4
  bool sec_valid = false;
  uint32_t sec_phase = 0;            // pilot secondary index at the first capture
  uint32_t sec_len = 0;              // pilot secondary length
  uint32_t code_len = 0;

  // staging and configuration register words of the channel page
  static AcqRequest from_registers(unsigned chan, uint8_t tag, uint32_t search, uint32_t start,
                                   uint32_t carr_freq, uint32_t bin_step, uint32_t code_rate,
                                   uint32_t test, uint32_t flags, uint32_t sec_phase,
                                   uint32_t sec_len, uint32_t code_len);
  unsigned pilot_code() const { return sideband ? 3 : 1; }
};

// Pilot code bits as loaded by software, one chip per byte
struct AcqCodes {
  std::vector<uint8_t> primary;
  std::vector<uint8_t> secondary;
};

// 4-bit samples from the slot bus, indexed by receiver time
struct AcqSamples {
  const int8_t* i = nullptr;
  const int8_t* q = nullptr;
  uint64_t first = 0;
  uint64_t count = 0;
};

struct AcqResult {
  unsigned chan = 0;
  uint8_t tag = 0;
  bool range_err = false;
  bool detected = false;
  uint32_t code_chip = 0;
  uint32_t code_frac = 0;
  int32_t carr_freq = 0;
  uint32_t code_rate = 0;
  uint64_t time_at = 0;
  uint32_t peak = 0;
  uint32_t second = 0;
  unsigned peak_delay = 0;
  unsigned peak_bin = 0;
};

// Code phase with its secondary index, as the engine's code NCOs hold it
struct AcqPhase {
  int64_t chip = 0;
  uint32_t frac = 0;
  uint32_t sec = 0;
};

class AcqModel {
 public:
  AcqModel(const AcqRequest& request, unsigned num_channels);

  const AcqRequest& request() const { return request_; }
  bool range_error() const { return range_error_; }
  unsigned steps() const { return request_.nnc_m1 + 1; }
  unsigned bins() const { return request_.bins_m1 + 1; }
  unsigned blocks() const { return request_.blocks_m1 + 1; }
  unsigned group_delay() const;

  // Phase of the real-time code NCO on sample t, loaded on the first capture sample t0
  AcqPhase realtime_phase(uint64_t t) const;

  // Input samples that capture k holds when it starts on sample t_k
  uint64_t capture_length(uint64_t start) const;

  // Runs every capture and pass. captures[k] is t_k; samples must cover every capture.
  // Returns false when the samples do not cover them.
  bool search(const std::vector<uint64_t>& captures, const AcqSamples& samples);

  // Result record; the handoff phase is taken on time_at, which the engine chooses.
  AcqResult result(uint64_t time_at) const;

  uint64_t first_capture() const { return t0_; }
  uint64_t capture_end() const { return capture_end_; }
  uint32_t bin_rate(unsigned bin) const;
  int32_t bin_freq(unsigned bin) const;

  void set_codes(const AcqCodes& codes) { codes_ = codes; }

 private:
  AcqRequest request_;
  AcqCodes codes_;
  bool range_error_ = false;
  int32_t rate_step_ = 0;
  unsigned half_ = 0;
  uint32_t mix_word_ = 0;

  uint64_t t0_ = 0;
  uint64_t capture_end_ = 0;
  std::vector<uint32_t> grid_;       // bin-major, 256 * blocks delays per bin
  uint32_t peak_ = 0;
  uint32_t second_ = 0;
  unsigned peak_delay_ = 0;
  unsigned peak_bin_ = 0;
  bool detected_ = false;

  int32_t bin_rate_offset(unsigned bin) const;
  uint32_t bin_wipe_word(unsigned bin) const;
  void add(AcqPhase& phase, int64_t chips_2_32) const;
  void capture(uint64_t start, const AcqSamples& samples, std::vector<int8_t>& xi,
               std::vector<int8_t>& xq) const;
  void pass(unsigned step, uint64_t start, unsigned bin, unsigned block,
            const std::vector<int8_t>& xi, const std::vector<int8_t>& xq);
  void decide();
};

}  // namespace lao

#endif
