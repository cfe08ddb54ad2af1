// Behavioural transmitter, channel, PI and ADC of the top-level testbench
#pragma once

#include <cstdint>
#include <map>
#include <random>
#include <string>
#include <vector>

namespace hrx_tb {

constexpr int kPiSteps = 128;
constexpr int kMaxSymbols = 144;
constexpr int kMaxSlices = 48;
constexpr int kHistoryBlocks = 1024;
constexpr int kControlHistory = 16;

enum Mode { kPam4Fast = 0, kPam4Slow = 1, kNrzSlow = 2 };

struct Prbs {
  int order = 0;
  uint32_t state = 1;
  void select(int kind, uint32_t seed);
  int next_bit();
};

// One pulse shape at a symbol rate, tabulated at 1/128 of a 53.125 GBd UI
struct Pulse {
  std::vector<double> table;
  int cursor = 0;
  double at(double time) const;
  double cursor_time() const { return double(cursor) / kPiSteps; }
};

// A run of transmitted symbols at one rate and format
struct Segment {
  double start = 0.0;
  double period = 1.0;
  int mode = kPam4Fast;
  bool gray = true;
  bool precode = false;
  int64_t end = INT64_MAX;
  std::vector<uint8_t> level;
  std::vector<uint8_t> bits;
};

// Truth kept for every sample
struct SampleTruth {
  double coordinate;
  int32_t segment;
};

// Truth kept for every block
struct BlockTruth {
  int64_t cycle = -1;
  double count = 0.0;
  int pi = 0;
  int rate = 0;
  bool signal = false;
};

struct Controls {
  int pi = 0;
  int rate = 0;
  int8_t offset[kMaxSlices] = {};
  int8_t gain[kMaxSlices] = {};
  int8_t skew[kMaxSlices] = {};
};

// FFE outputs of a simulated run at one sampling phase, with the level of
// each output's symbol and of the symbol before it
struct FfeRun {
  std::vector<int> output;
  std::vector<uint8_t> level;
  std::vector<uint8_t> previous;
};

class Lane {
 public:
  void init(int symbols, int slices, uint32_t seed);
  bool load_channel(const std::string &path, bool slow);
  void builtin_channel();
  void derive_slow_pulse();
  bool load_taps(const std::string &path, int main_position, int *taps);
  void solve_taps(int mode, int main_position, int *taps) const;

  void set_real(const std::string &name, double value);
  void start_segment(int mode, bool gray, bool precode, int prbs);

  void push_controls(int64_t cycle, const Controls &controls);
  void make_block(int64_t cycle, int8_t *samples);

  const SampleTruth *sample(int64_t index) const;
  const BlockTruth *block(int64_t cycle) const;
  const Segment &segment(int index) const { return segments_[index]; }
  int segment_count() const { return int(segments_.size()); }
  const Pulse &pulse_for(int mode) const;
  double instant(int64_t cycle, int position) const;
  double slice_offset(int slice) const { return slice_offset_[slice]; }

  void set_ffe_tap(int index, int value);
  const FfeRun &ffe_run(double phase);
  double ffe_level_mean(int level, double phase);
  double ffe_level_sigma(int level, double phase);
  double ffe_snr_db(double phase);
  double ffe_snr_mix_db(const std::vector<double> &phases);
  double eye_fraction(const int *thresholds, int lvl_offset, double phase);
  void chain_fractions(const int *thresholds, const int *targets, int magnitude, int lvl_offset,
                       double phase, double *large, double *eye);

  int symbols = kMaxSymbols;
  int slices = kMaxSlices;
  int pi_delay = 2;
  int pi_sign = 1;
  bool signal_on = false;

  double ppm = 0.0;
  double ramp_ui = 0.0;
  double ramp_peak = 0.0;
  double ramp_start = 0.0;
  double sj_uipp = 0.0;
  double sj_mhz = 0.0;
  double rj_ui = 0.0;
  double snr_db = 30.0;
  double compression = 0.0;
  double levels[4] = {-3.0, -1.0, 1.0, 3.0};
  bool file_levels = false;
  double offset_common = 0.0;
  double offset_spread = 0.0;
  double gain_spread = 0.0;
  double skew_spread = 0.0;
  std::string channel_name = "builtin";
  int ffe_main = 4;
  int ffe_taps[24] = {};

 private:
  uint8_t next_level(Segment &seg);
  void fill(Segment &seg, int64_t count);
  double waveform(double time);
  double level_value(int mode, int level) const;
  void retime(double new_ppm);
  void follow_ramp();
  double signal_power() const;
  double noise_sigma() const;
  const Controls &latest_controls() const;

  std::map<long, FfeRun> ffe_runs_;

  std::mt19937_64 rng_;
  std::normal_distribution<double> normal_{0.0, 1.0};
  Prbs prbs_;
  int prbs_kind_ = 0;
  uint8_t last_level_ = 0;

  Pulse fast_pulse_;
  Pulse slow_pulse_;
  std::vector<Segment> segments_;

  std::vector<Controls> controls_;
  std::vector<int64_t> control_cycle_;
  std::vector<SampleTruth> samples_;
  std::vector<BlockTruth> blocks_;

  double slice_offset_[kMaxSlices] = {};
  double slice_gain_[kMaxSlices] = {};
  double slice_skew_[kMaxSlices] = {};

  // Time keeping of the sampling clock, in 53.125 GBd UIs
  bool started_ = false;
  int last_pi_ = 0;
  int last_rate_ = 0;
  double base_ = 0.0;
  double wraps_ = 0.0;
};

Lane &lane();

}  // namespace hrx_tb
