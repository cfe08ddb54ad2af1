// Transmitter, channel, phase interpolator and TI-ADC model
#include "hrx_tb_model.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>

namespace hrx_tb {

namespace {

constexpr double kBaudFast = 53.125e9;
constexpr double kPi = 3.14159265358979323846;
constexpr int kFfeTaps = 24;
constexpr int kTapMin = -256;
constexpr int kTapMax = 255;
constexpr double kQuantizationPower = 1.0 / 12.0;
constexpr double kNoNoiseSnrDb = 200.0;

// FFE output LSBs per unit level (the targets are +/-128 and +/-384 in
// quarter LSBs) divided by the FFE gain of 2 at a main tap of 128
constexpr double kUnitLevelAtInput = 16.0;

int ui_steps(int mode) { return mode == kPam4Fast ? 1 : 2; }

}  // namespace

Lane &lane() {
  static Lane instance;
  return instance;
}

// PRBS generators, Fibonacci form with the standard taps
void Prbs::select(int kind, uint32_t seed) {
  order = kind == 1 ? 7 : kind == 2 ? 15 : kind == 3 ? 31 : 0;
  uint32_t mask = order ? uint32_t((uint64_t(1) << order) - 1) : 0;
  state = order ? (seed & mask) : 0;
  if (order && state == 0) state = 1;
}

int Prbs::next_bit() {
  int tap = order == 7 ? 6 : order == 15 ? 14 : 28;
  int bit = ((state >> (order - 1)) ^ (state >> (tap - 1))) & 1;
  state = ((state << 1) | bit) & uint32_t((uint64_t(1) << order) - 1);
  return bit;
}

double Pulse::at(double time) const {
  double position = time * kPiSteps;
  if (position < 0.0) return 0.0;
  size_t index = size_t(position);
  if (index + 1 >= table.size()) return 0.0;
  double fraction = position - double(index);
  return table[index] * (1.0 - fraction) + table[index + 1] * fraction;
}

void Lane::init(int symbol_count, int slice_count, uint32_t seed) {
  symbols = symbol_count;
  slices = slice_count;
  rng_.seed(seed * 0x9E3779B97F4A7C15ull + 1);
  samples_.assign(size_t(kHistoryBlocks) * symbols, SampleTruth{0.0, -1});
  blocks_.assign(kHistoryBlocks, BlockTruth{});
  controls_.assign(kControlHistory, Controls{});
  control_cycle_.assign(kControlHistory, -1);
  segments_.clear();
  started_ = false;
  base_ = 0.0;
  wraps_ = 0.0;
  if (fast_pulse_.table.empty()) builtin_channel();
}

// Mild ISI on a smooth band-limited pulse, used until the model's channels exist
void Lane::builtin_channel() {
  const double cursors[] = {0.0, -1.0, 16.0, 5.0, 1.5, 0.5, 0.2};
  const int first = -2;
  const int span = 40;
  const int pre = 8;
  fast_pulse_.table.assign(span * kPiSteps, 0.0);
  fast_pulse_.cursor = pre * kPiSteps;
  for (int step = 0; step < span * kPiSteps; step++) {
    double time = double(step) / kPiSteps - pre;
    double value = 0.0;
    for (int k = 0; k < 7; k++) {
      double x = time - (first + k);
      double sinc = std::fabs(x) < 1e-9 ? 1.0 : std::sin(kPi * x) / (kPi * x);
      value += cursors[k] * sinc;
    }
    double edge = std::min(double(step), double(span * kPiSteps - 1 - step)) / (4.0 * kPiSteps);
    double window = edge >= 1.0 ? 1.0 : 0.5 - 0.5 * std::cos(kPi * edge);
    fast_pulse_.table[step] = value * window;
  }
  compression = 0.03;
  file_levels = false;
  channel_name = "builtin";
  derive_slow_pulse();
}

// A 26.5625 GBd symbol holds for two fast UIs, so its pulse is the fast
// pulse plus itself one fast UI later
void Lane::derive_slow_pulse() {
  slow_pulse_.table.assign(fast_pulse_.table.size() + kPiSteps, 0.0);
  for (size_t step = 0; step < slow_pulse_.table.size(); step++) {
    double value = 0.0;
    if (step < fast_pulse_.table.size()) value += fast_pulse_.table[step];
    if (step >= size_t(kPiSteps)) value += fast_pulse_.table[step - kPiSteps];
    slow_pulse_.table[step] = value;
  }
  slow_pulse_.cursor = fast_pulse_.cursor + kPiSteps / 2;
}

// Channel file: '#' header lines "key value ...", then one value per line.
// Slow-rate files count in 26.5625 GBd UIs and are resampled onto the
// 53.125 GBd grid of the tables.
bool Lane::load_channel(const std::string &path, bool slow) {
  std::ifstream file(path);
  if (!file) return false;
  std::vector<double> values;
  int cursor = -1;
  int steps = 0;
  double file_level[4] = {0.0, 0.0, 0.0, 0.0};
  bool have_levels = false;
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty()) continue;
    if (line[0] == '#') {
      std::istringstream words(line.substr(1));
      std::string key;
      words >> key;
      if (key == "cursor") words >> cursor;
      if (key == "ui_steps") words >> steps;
      if (key == "levels") {
        have_levels = true;
        for (double &level : file_level) {
          if (!(words >> level)) have_levels = false;
        }
      }
      continue;
    }
    values.push_back(std::strtod(line.c_str(), nullptr));
  }
  if (values.empty() || cursor < 0 || steps != kPiSteps) {
    std::printf("channel file %s: cursor %d, %d steps per UI, %zu values, not usable\n",
                path.c_str(), cursor, steps, values.size());
    return false;
  }
  if (have_levels) {
    for (int a = 0; a < 4; a++) levels[a] = file_level[a];
    file_levels = true;
  }
  if (!slow) {
    fast_pulse_.table = values;
    fast_pulse_.cursor = cursor;
    derive_slow_pulse();
    size_t slash = path.find_last_of('/');
    channel_name = path.substr(slash == std::string::npos ? 0 : slash + 1);
  } else {
    slow_pulse_.table.assign(values.size() * 2, 0.0);
    for (size_t step = 0; step < slow_pulse_.table.size(); step++) {
      size_t index = step / 2;
      double value = values[index];
      if ((step & 1) && index + 1 < values.size()) value = 0.5 * (value + values[index + 1]);
      slow_pulse_.table[step] = value;
    }
    slow_pulse_.cursor = cursor * 2;
  }
  return true;
}

// Taps file: lines "main <m>" then 24 integers, or "<m> t0 .. t23" per line
bool Lane::load_taps(const std::string &path, int main_position, int *taps) {
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream words(line);
    std::vector<long> numbers;
    std::string word;
    while (words >> word) {
      char *end = nullptr;
      long number = std::strtol(word.c_str(), &end, 10);
      if (end != word.c_str()) numbers.push_back(number);
    }
    if (numbers.size() == kFfeTaps + 1 && numbers[0] == main_position) {
      for (int j = 0; j < kFfeTaps; j++) taps[j] = int(numbers[j + 1]);
      return true;
    }
  }
  return false;
}

const Pulse &Lane::pulse_for(int mode) const {
  return mode == kPam4Fast ? fast_pulse_ : slow_pulse_;
}

// Regularized least squares for a full-response FFE with main tap at m
void Lane::solve_taps(int mode, int main_position, int *taps) const {
  const Pulse &pulse = pulse_for(mode);
  int stride = kPiSteps * ui_steps(mode);
  std::vector<double> h;
  int cursor_index = 0;
  for (int step = pulse.cursor % stride; step < int(pulse.table.size()); step += stride) {
    if (step == pulse.cursor) cursor_index = int(h.size());
    h.push_back(pulse.table[step]);
  }
  int length = int(h.size()) + kFfeTaps - 1;
  std::vector<double> gram(kFfeTaps * kFfeTaps, 0.0);
  std::vector<double> right(kFfeTaps, 0.0);
  int target = cursor_index + main_position;
  double regular = 0.5;
  for (int d = 0; d < length; d++) {
    std::vector<double> row(kFfeTaps, 0.0);
    for (int j = 0; j < kFfeTaps; j++) {
      int k = d - j;
      if (k >= 0 && k < int(h.size())) row[j] = h[k];
    }
    double desired = d == target ? kUnitLevelAtInput : 0.0;
    for (int a = 0; a < kFfeTaps; a++) {
      right[a] += row[a] * desired;
      for (int b = 0; b < kFfeTaps; b++) gram[a * kFfeTaps + b] += row[a] * row[b];
    }
  }
  for (int a = 0; a < kFfeTaps; a++) gram[a * kFfeTaps + a] += regular;

  // Gaussian elimination with partial pivoting
  for (int col = 0; col < kFfeTaps; col++) {
    int pivot = col;
    for (int r = col + 1; r < kFfeTaps; r++) {
      if (std::fabs(gram[r * kFfeTaps + col]) > std::fabs(gram[pivot * kFfeTaps + col])) pivot = r;
    }
    for (int c = 0; c < kFfeTaps; c++) std::swap(gram[col * kFfeTaps + c], gram[pivot * kFfeTaps + c]);
    std::swap(right[col], right[pivot]);
    for (int r = col + 1; r < kFfeTaps; r++) {
      double factor = gram[r * kFfeTaps + col] / gram[col * kFfeTaps + col];
      for (int c = col; c < kFfeTaps; c++) gram[r * kFfeTaps + c] -= factor * gram[col * kFfeTaps + c];
      right[r] -= factor * right[col];
    }
  }
  std::vector<double> coef(kFfeTaps, 0.0);
  for (int r = kFfeTaps - 1; r >= 0; r--) {
    double sum = right[r];
    for (int c = r + 1; c < kFfeTaps; c++) sum -= gram[r * kFfeTaps + c] * coef[c];
    coef[r] = sum / gram[r * kFfeTaps + r];
  }

  for (int j = 0; j < kFfeTaps; j++) {
    long value = std::lround(coef[j] * 128.0);
    taps[j] = int(std::min<long>(kTapMax, std::max<long>(kTapMin, value)));
  }
}

void Lane::set_real(const std::string &name, double value) {
  if (name == "ppm") ppm = value;
  else if (name == "sj_uipp") sj_uipp = value;
  else if (name == "sj_mhz") sj_mhz = value;
  else if (name == "rj_ui") rj_ui = value;
  else if (name == "snr_db") {
    snr_db = value;
    ffe_runs_.clear();
  } else if (name == "adc_snr_db") {
    // The SNR at the ADC counts the rounding too, 1/12 LSB^2, so the noise
    // before the quantizer gets what is left of that budget
    double power = signal_power();
    double budget = power / std::pow(10.0, value / 10.0) - kQuantizationPower;
    snr_db = budget > 0.0 ? 10.0 * std::log10(power / budget) : kNoNoiseSnrDb;
    ffe_runs_.clear();
  } else if (name == "ffe_main") {
    ffe_main = int(value);
    ffe_runs_.clear();
  }
  else if (name == "signal") signal_on = value != 0.0;
  else if (name == "pi_delay") pi_delay = int(value);
  else if (name == "pi_sign") pi_sign = value < 0.0 ? -1 : 1;
  else if (name == "offset_common") offset_common = value;
  else if (name == "offset_spread") offset_spread = value;
  else if (name == "gain_spread") gain_spread = value;
  else if (name == "skew_spread") skew_spread = value;
  else if (name == "compression") compression = value;
  else if (name == "phase_step") {
    // The live stream jumps ahead by value symbol periods and carries on, so
    // every later sample lands value UI later in its symbol
    if (!segments_.empty()) segments_.back().start -= value * segments_.back().period;
  }
  else if (name == "ppm_live") {
    ramp_ui = 0.0;
    retime(value);
  } else if (name == "ppm_ramp_ui") {
    // Triangle from the present offset to its negative and back, value UI
    // per leg, as spread-spectrum clocking gives. Zero holds the present
    // offset.
    ramp_ui = value > 0.0 ? value : 0.0;
    ramp_peak = ppm;
    ramp_start = base_ + wraps_;
  } else if (name == "ppm_triangle") {
    // The triangle of ppm_ramp_ui between +value and -value ppm instead,
    // joined where its rising leg passes the present offset
    if (value > 0.0 && ramp_ui > 0.0) {
      double present = std::max(-value, std::min(value, ppm));
      ramp_peak = value;
      ramp_start = base_ + wraps_ - (1.5 + 0.5 * present / value) * ramp_ui;
    }
  }
  else if (name == "mismatch") {
    std::uniform_real_distribution<double> uniform(-1.0, 1.0);
    for (int s = 0; s < kMaxSlices; s++) {
      slice_offset_[s] = offset_common + offset_spread * uniform(rng_);
      slice_gain_[s] = gain_spread * uniform(rng_);
      slice_skew_[s] = skew_spread * uniform(rng_);
    }
  } else if (name == "hold_level") {
    // A run of one level, forced on the next symbols of the live segment
    if (!segments_.empty()) {
      Segment &seg = segments_.back();
      int count = int(value) >> 2;
      int level = int(value) & 3;
      for (int i = 0; i < count; i++) {
        seg.level.push_back(uint8_t(seg.mode == kNrzSlow ? (level ? 3 : 0) : level));
        seg.bits.push_back(0);
      }
      last_level_ = seg.level.back();
    }
  } else {
    std::printf("model: unknown setting %s\n", name.c_str());
  }
}

// New transmitter frequency, continuing the live segment's symbol phase.
// Symbols already sent move by less than 1e-4 UI, because the pulse spans
// only a few tens of UI.
void Lane::retime(double new_ppm) {
  ppm = new_ppm;
  if (segments_.empty()) return;
  Segment &seg = segments_.back();
  double now = base_ + wraps_;
  double coordinate = (now - seg.start) / seg.period;
  seg.period = ui_steps(seg.mode) / (1.0 + ppm * 1e-6);
  seg.start = now - coordinate * seg.period;
}

// The ramp's offset is set once per block, so the frequency is a staircase
// of one-block steps
void Lane::follow_ramp() {
  if (ramp_ui <= 0.0) return;
  double legs = (base_ + wraps_ - ramp_start) / ramp_ui;
  double position = std::fmod(legs, 2.0);
  double shape = position < 1.0 ? 1.0 - 2.0 * position : 2.0 * position - 3.0;
  retime(ramp_peak * shape);
}

// A new transmitter segment starts at the current sampling time
void Lane::start_segment(int mode, bool gray, bool precode, int prbs) {
  Segment seg;
  seg.mode = mode;
  seg.gray = gray;
  seg.precode = precode && mode != kNrzSlow;
  seg.period = ui_steps(mode) / (1.0 + ppm * 1e-6);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  if (segments_.empty()) {
    seg.start = -2000.0 - uniform(rng_) * ui_steps(mode);
  } else {
    Segment &old = segments_.back();
    double now = base_ + wraps_ + symbols * 2.0;
    seg.start = now + uniform(rng_) * ui_steps(mode);
    old.end = int64_t(std::ceil((seg.start - old.start) / old.period));
  }
  prbs_kind_ = prbs;
  prbs_.select(prbs, uint32_t(rng_()));
  last_level_ = 0;
  segments_.push_back(seg);
}

uint8_t Lane::next_level(Segment &seg) {
  auto bit = [&]() { return prbs_kind_ ? prbs_.next_bit() : int(rng_() & 1); };
  if (seg.mode == kNrzSlow) {
    int b = bit();
    seg.bits.push_back(uint8_t(b));
    return uint8_t(b ? 3 : 0);
  }
  int msb = bit();
  int lsb = bit();
  int data = (msb << 1) | lsb;
  static const uint8_t gray_level[4] = {0, 1, 3, 2};
  int symbol = seg.gray ? gray_level[data] : data;
  int level = seg.precode ? ((symbol - last_level_) & 3) : symbol;
  last_level_ = uint8_t(level);
  seg.bits.push_back(uint8_t(data));
  return uint8_t(level);
}

void Lane::fill(Segment &seg, int64_t count) {
  while (int64_t(seg.level.size()) < count) seg.level.push_back(next_level(seg));
}

double Lane::level_value(int mode, int level) const {
  (void)mode;
  if (file_levels) return levels[level & 3];
  double value = levels[level & 3];
  if (level == 0 || level == 3) value *= 1.0 - compression;
  return value;
}

// Received power at the cursor phase, in LSB^2, for the mode on the line
double Lane::signal_power() const {
  if (segments_.empty()) return 0.0;
  int mode = segments_.back().mode;
  const Pulse &pulse = pulse_for(mode);
  int stride = kPiSteps * ui_steps(mode);
  double energy = 0.0;
  for (int step = pulse.cursor % stride; step < int(pulse.table.size()); step += stride) {
    energy += pulse.table[step] * pulse.table[step];
  }
  double level_power = 0.0;
  for (int a = 0; a < 4; a++) level_power += level_value(mode, a) * level_value(mode, a) / 4.0;
  if (mode == kNrzSlow) level_power = level_value(mode, 3) * level_value(mode, 3);
  return energy * level_power;
}

double Lane::noise_sigma() const {
  return std::sqrt(signal_power() / std::pow(10.0, snr_db / 10.0));
}

double Lane::waveform(double time) {
  double sum = 0.0;
  for (Segment &seg : segments_) {
    const Pulse &pulse = pulse_for(seg.mode);
    double length = double(pulse.table.size()) / kPiSteps;
    double relative = time - seg.start;
    int64_t first = int64_t(std::ceil((relative - length) / seg.period));
    int64_t last = int64_t(std::floor(relative / seg.period));
    first = std::max<int64_t>(first, 0);
    last = std::min<int64_t>(last, seg.end - 1);
    if (last < first) continue;
    fill(seg, last + 1);
    for (int64_t n = first; n <= last; n++) {
      sum += level_value(seg.mode, seg.level[n]) * pulse.at(relative - n * seg.period);
    }
  }
  return sum;
}

void Lane::push_controls(int64_t cycle, const Controls &controls) {
  int slot = int(cycle % kControlHistory);
  controls_[slot] = controls;
  control_cycle_[slot] = cycle;
}

// Sampling instant of a sample, without jitter, in 53.125 GBd UIs
double Lane::instant(int64_t cycle, int position) const {
  const BlockTruth *truth = block(cycle);
  if (!truth) return NAN;
  int step = truth->rate ? 2 : 1;
  return truth->count + position * step + double(truth->pi) * step / kPiSteps;
}

void Lane::make_block(int64_t cycle, int8_t *samples) {
  Controls effective;
  int64_t source = cycle - pi_delay;
  if (source >= 0 && control_cycle_[source % kControlHistory] == source) {
    effective = controls_[source % kControlHistory];
  }
  int step = effective.rate ? 2 : 1;

  // A negative sign turns the interpolator around, for diagnosing a loop
  // that settles on the wrong side of the eye
  if (pi_sign < 0) effective.pi = (kPiSteps - effective.pi) & (kPiSteps - 1);

  // Block time and PI wraps, following the analog timing contract
  if (!started_) {
    started_ = true;
    base_ = 0.0;
    wraps_ = 0.0;
  } else {
    base_ += symbols * (last_rate_ ? 2.0 : 1.0);
    int delta = effective.pi - last_pi_;
    if (delta < -64) wraps_ += step;
    if (delta > 64) wraps_ -= step;
  }
  last_pi_ = effective.pi;
  last_rate_ = effective.rate;
  follow_ramp();

  BlockTruth &truth = blocks_[cycle % kHistoryBlocks];
  truth.cycle = cycle;
  truth.count = base_ + wraps_;
  truth.pi = effective.pi;
  truth.rate = effective.rate;
  truth.signal = signal_on;

  double sigma = noise_sigma();
  double sj_amplitude = 0.0;
  int active = int(segments_.size()) - 1;
  if (active >= 0) sj_amplitude = sj_uipp * ui_steps(segments_[active].mode) / 2.0;
  double sj_rate = 2.0 * kPi * sj_mhz * 1e6 / kBaudFast;

  for (int i = 0; i < symbols; i++) {
    int slice = i % slices;
    double nominal = truth.count + i * step + double(effective.pi) * step / kPiSteps;
    double time = nominal + (slice_skew_[slice] - effective.skew[slice] / 1024.0) * step;
    if (rj_ui > 0.0) time += rj_ui * step * normal_(rng_);
    double data_time = time - sj_amplitude * std::sin(sj_rate * nominal);

    double analog = signal_on ? waveform(data_time) : 0.0;
    if (sigma > 0.0) analog += sigma * normal_(rng_);
    double value = analog * (1.0 + slice_gain_[slice]) * (1.0 - effective.gain[slice] / 256.0) +
                   slice_offset_[slice] - effective.offset[slice] / 4.0;
    long code = std::lround(value);
    samples[i] = int8_t(std::min<long>(63, std::max<long>(-64, code)));

    // Truth: which symbol this sample's main cursor belongs to
    SampleTruth &record = samples_[size_t(cycle % kHistoryBlocks) * symbols + i];
    record.segment = -1;
    record.coordinate = 0.0;
    for (int s = active; s >= 0; s--) {
      const Segment &seg = segments_[s];
      double coordinate =
          (nominal - sj_amplitude * std::sin(sj_rate * nominal) - seg.start -
           pulse_for(seg.mode).cursor_time()) / seg.period;
      if (coordinate >= 0.0 && coordinate < double(seg.end)) {
        record.segment = s;
        record.coordinate = coordinate;
        break;
      }
    }
  }
}

const SampleTruth *Lane::sample(int64_t index) const {
  if (index < 0) return nullptr;
  int64_t cycle = index / symbols;
  const BlockTruth &truth = blocks_[cycle % kHistoryBlocks];
  if (truth.cycle != cycle) return nullptr;
  return &samples_[size_t(cycle % kHistoryBlocks) * symbols + index % symbols];
}

const BlockTruth *Lane::block(int64_t cycle) const {
  if (cycle < 0) return nullptr;
  const BlockTruth &truth = blocks_[cycle % kHistoryBlocks];
  return truth.cycle == cycle ? &truth : nullptr;
}

void Lane::set_ffe_tap(int index, int value) {
  if (index < 0 || index >= kFfeTaps) return;
  ffe_taps[index] = value;
  ffe_runs_.clear();
}

const Controls &Lane::latest_controls() const {
  int newest = 0;
  for (int slot = 1; slot < kControlHistory; slot++) {
    if (control_cycle_[slot] > control_cycle_[newest]) newest = slot;
  }
  return controls_[newest];
}

// Random symbols through the channel, the noise, the ADC with its slice
// errors and present trims, and the FFE with the taps of set_ffe_tap, in
// the FFE's own integer arithmetic. Runs are kept per phase until the taps
// or the noise change, and each uses its own fixed seed, so a repeated call
// gives the same figures.
const FfeRun &Lane::ffe_run(double phase) {
  long key = std::lround(phase * 2048.0);
  auto found = ffe_runs_.find(key);
  if (found != ffe_runs_.end()) return found->second;

  constexpr int kOutputs = 32768;
  int mode = segments_.empty() ? kPam4Fast : segments_.back().mode;
  const Pulse &pulse = pulse_for(mode);
  double period = ui_steps(mode);
  double length = double(pulse.table.size()) / kPiSteps;
  int reach = int(std::ceil(length / period)) + 2;
  int samples = kOutputs + kFfeTaps;
  double sigma = noise_sigma();
  const Controls &trims = latest_controls();
  std::mt19937_64 rng(0x5EED0000u + uint64_t(key & 0xFFFF));
  std::normal_distribution<double> normal(0.0, 1.0);

  // Symbol s of the run is level[s + reach]
  std::vector<uint8_t> level(size_t(samples + 2 * reach));
  for (auto &value : level) {
    int random = int(rng() & 3);
    value = uint8_t(mode == kNrzSlow ? (random & 1 ? 3 : 0) : random);
  }

  std::vector<int> code(samples);
  for (int i = 0; i < samples; i++) {
    int slice = (i % symbols) % slices;
    double skew = slice_skew_[slice] - trims.skew[slice] / 1024.0;
    double coordinate = i + phase + skew * ui_steps(mode) / period;
    int last = int(std::floor(coordinate + pulse.cursor_time() / period));
    double analog = 0.0;
    for (int s = last; s > last - reach; s--) {
      analog += level_value(mode, level[size_t(s + reach)]) *
                pulse.at((coordinate - s) * period + pulse.cursor_time());
    }
    analog += sigma * normal(rng);
    double value = analog * (1.0 + slice_gain_[slice]) * (1.0 - trims.gain[slice] / 256.0) +
                   slice_offset_[slice] - trims.offset[slice] / 4.0;
    code[i] = int(std::min<long>(63, std::max<long>(-64, std::lround(value))));
  }

  FfeRun &run = ffe_runs_[key];
  run.output.reserve(kOutputs);
  for (int n = kFfeTaps; n < samples; n++) {
    long sum = 32;
    for (int j = 0; j < kFfeTaps; j++) sum += long(ffe_taps[j]) * code[n - j];
    long y = sum >= 0 ? sum / 64 : -((-sum + 63) / 64);
    run.output.push_back(int(std::min<long>(127, std::max<long>(-128, y))));
    run.level.push_back(level[size_t(n - ffe_main + reach)]);
    run.previous.push_back(level[size_t(n - ffe_main - 1 + reach)]);
  }
  return run;
}

double Lane::ffe_level_mean(int level, double phase) {
  const FfeRun &run = ffe_run(phase);
  double sum = 0.0;
  double count = 0.0;
  for (size_t n = 0; n < run.output.size(); n++) {
    if (run.level[n] != level) continue;
    sum += run.output[n];
    count += 1.0;
  }
  return count > 0.0 ? sum / count : NAN;
}

double Lane::ffe_level_sigma(int level, double phase) {
  const FfeRun &run = ffe_run(phase);
  double mean = ffe_level_mean(level, phase);
  double sum = 0.0;
  double count = 0.0;
  for (size_t n = 0; n < run.output.size(); n++) {
    if (run.level[n] != level) continue;
    sum += (run.output[n] - mean) * (run.output[n] - mean);
    count += 1.0;
  }
  return count > 1.0 ? std::sqrt(sum / (count - 1.0)) : NAN;
}

// Half the mean level spacing against the error from the mean of each
// (level, previous level) pair, which is where the adapted targets settle
double Lane::ffe_snr_db(double phase) {
  const FfeRun &run = ffe_run(phase);
  double sum[16] = {};
  double count[16] = {};
  for (size_t n = 0; n < run.output.size(); n++) {
    int pair = 4 * run.level[n] + run.previous[n];
    sum[pair] += run.output[n];
    count[pair] += 1.0;
  }
  double square = 0.0;
  double total = 0.0;
  for (size_t n = 0; n < run.output.size(); n++) {
    int pair = 4 * run.level[n] + run.previous[n];
    double error = run.output[n] - sum[pair] / count[pair];
    square += error * error;
    total += 1.0;
  }
  int mode = segments_.empty() ? kPam4Fast : segments_.back().mode;
  double span = ffe_level_mean(3, phase) - ffe_level_mean(0, phase);
  double half = mode == kNrzSlow ? span / 2.0 : span / 6.0;
  return 10.0 * std::log10(half * half / (square / total));
}

// The same figure for blocks sampled at many phases. The targets settle on
// each pair's mean over all of them, so the error is taken against that
// mean and the phase spread adds to it. Phases are grouped to 1/512 UI.
double Lane::ffe_snr_mix_db(const std::vector<double> &phases) {
  std::map<long, double> weight;
  for (double phase : phases) weight[std::lround(phase * 512.0)] += 1.0;
  if (weight.empty()) return NAN;

  double sum[16] = {};
  double count[16] = {};
  for (const auto &entry : weight) {
    const FfeRun &run = ffe_run(double(entry.first) / 512.0);
    double scale = entry.second / double(run.output.size());
    for (size_t n = 0; n < run.output.size(); n++) {
      int pair = 4 * run.level[n] + run.previous[n];
      sum[pair] += scale * run.output[n];
      count[pair] += scale;
    }
  }

  double square = 0.0;
  double total = 0.0;
  for (const auto &entry : weight) {
    const FfeRun &run = ffe_run(double(entry.first) / 512.0);
    double scale = entry.second / double(run.output.size());
    for (size_t n = 0; n < run.output.size(); n++) {
      int pair = 4 * run.level[n] + run.previous[n];
      double error = run.output[n] - sum[pair] / count[pair];
      square += scale * error * error;
      total += scale;
    }
  }

  double level_sum[4] = {};
  double level_count[4] = {};
  for (int pair = 0; pair < 16; pair++) {
    level_sum[pair / 4] += sum[pair];
    level_count[pair / 4] += count[pair];
  }
  int mode = segments_.empty() ? kPam4Fast : segments_.back().mode;
  double span = level_sum[3] / level_count[3] - level_sum[0] / level_count[0];
  double half = mode == kNrzSlow ? span / 2.0 : span / 6.0;
  return 10.0 * std::log10(half * half / (square / total));
}

// Fraction of symbols whose second-slicer decision, with every threshold
// moved by lvl_offset LSB, differs from the decision at the threshold.
// Thresholds are in quarter LSB, index 3 p + j for previous level p.
double Lane::eye_fraction(const int *thresholds, int lvl_offset, double phase) {
  const FfeRun &run = ffe_run(phase);
  double errors = 0.0;
  for (size_t n = 0; n < run.output.size(); n++) {
    int y4 = 4 * run.output[n];
    int base = 3 * run.previous[n];
    int decision = 0;
    int moved = 0;
    for (int j = 0; j < 3; j++) {
      decision += y4 >= thresholds[base + j];
      moved += y4 >= thresholds[base + j] + 4 * lvl_offset;
    }
    errors += decision != moved;
  }
  return errors / double(run.output.size());
}

// The same outputs through the early DFE's chain, each symbol sliced under
// the previous decision rather than the true previous level, because at an
// eye-scan offset the decisions are often wrong. Gives the share of symbols
// whose error against the target of (decision, previous decision) exceeds
// magnitude LSB, as the lock monitor counts them, and the share that the
// second slicer with its thresholds moved by lvl_offset LSB decides
// differently. Targets and thresholds are in quarter LSB.
void Lane::chain_fractions(const int *thresholds, const int *targets, int magnitude,
                           int lvl_offset, double phase, double *large, double *eye) {
  const FfeRun &run = ffe_run(phase);
  double large_count = 0.0;
  double eye_count = 0.0;
  int previous = run.previous.empty() ? 0 : run.previous[0];
  for (size_t n = 0; n < run.output.size(); n++) {
    int y4 = 4 * run.output[n];
    int base = 3 * previous;
    int decision = 0;
    int moved = 0;
    for (int j = 0; j < 3; j++) {
      decision += y4 >= thresholds[base + j];
      moved += y4 >= thresholds[base + j] + 4 * lvl_offset;
    }
    int error = y4 - targets[4 * decision + previous];
    large_count += error > 4 * magnitude || error < -4 * magnitude;
    eye_count += decision != moved;
    previous = decision;
  }
  *large = large_count / double(run.output.size());
  *eye = eye_count / double(run.output.size());
}

}  // namespace hrx_tb
