// DPI-C entry points, scoreboard and measurements of the top-level testbench
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>
#include <tuple>
#include <utility>
#include <vector>

#include "hrx_tb_model.h"
#include "svdpi.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

using hrx_tb::lane;

namespace {

constexpr int kLaneLatency = 60;
constexpr int kAlignSearch = 12;
// Bits an alignment must see before it is taken. One NRZ block at 16
// symbols has only 16, and on random data one of the 24 wrong offsets
// matches a clean block exactly in about one lock in 2,700.
constexpr int kAlignBits = 64;
constexpr int kDataWords = (2 * hrx_tb::kMaxSymbols + 31) / 32;

// A valid block kept until the alignment is found
struct HeldBlock {
  int64_t cycle = 0;
  svBitVecVal data[kDataWords] = {};
  svBitVecVal low[kDataWords] = {};
};

struct Bank {
  int mode = 0;
  int gray = 1;
  int precode = 0;
  int main = 4;
};

struct Scoreboard {
  Bank bank[2];
  bool alternate = false;
  Bank restart_bank;
  bool restart_pending = false;
  bool aligned = false;
  int offset = 0;
  double mean_phase = 0.0;
  int last_offset = 0;
  std::vector<HeldBlock> held;

  uint64_t bits = 0;
  uint64_t errors = 0;
  uint64_t blocks = 0;
  uint64_t bad_blocks = 0;
  uint64_t idle_errors = 0;
  uint64_t unaligned = 0;
  uint64_t lowconf = 0;
  uint64_t symbol_errors = 0;
  uint64_t unflagged = 0;
  uint64_t alignments = 0;
  int64_t switch_cycle = -1;
  int64_t first_error_cycle = -1;

  // Symbol slips: the transmitted symbol behind each output symbol against
  // the one the alignment gave
  int64_t slip_base = 0;
  int64_t first_slip_cycle = -1;
  uint64_t slips = 0;

  // Valid blocks with any symbol off against the shift of this lock's alignment
  int64_t align_base = 0;
  uint64_t slipped_blocks = 0;
  uint64_t position_errors[hrx_tb::kMaxSymbols] = {};
};

Scoreboard board;
hrx_tb::Controls pending_controls;
std::vector<double> phase_errors;
int tap_values[24];

// Chain figures per phase, offset and magnitude, dropped whenever the taps,
// the table or the channel settings change
std::map<std::tuple<long, int, int>, std::pair<double, double>> chain_cache;

int get_bit(const svBitVecVal *vector, int index) {
  return (vector[index >> 5] >> (index & 31)) & 1;
}

double wrap_half(double x) { return x - std::floor(x + 0.5); }

// Expected bits of one output symbol under a bank, or -1 if not known
int expected_symbol(const Bank &bank, int64_t sample_index, int offset, double mean_phase) {
  const hrx_tb::SampleTruth *truth = lane().sample(sample_index);
  if (!truth || truth->segment < 0) return -1;
  const hrx_tb::Segment &seg = lane().segment(truth->segment);
  int64_t n = int64_t(std::floor(truth->coordinate - mean_phase + 0.5)) + offset;
  if (n < 1 || n >= int64_t(seg.level.size())) return -1;
  bool nrz = bank.mode == hrx_tb::kNrzSlow;
  if (nrz != (seg.mode == hrx_tb::kNrzSlow)) return -1;
  int level = seg.level[n];
  if (nrz) return level == 3 ? 1 : 0;
  int symbol = bank.precode ? ((level + seg.level[n - 1]) & 3) : level;
  static const int gray_bits[4] = {0, 1, 3, 2};
  return bank.gray ? gray_bits[symbol] : symbol;
}

int count_errors(const Bank &bank, int64_t cycle, const svBitVecVal *data, int offset,
                 double mean_phase, int *checked) {
  int symbols = lane().symbols;
  int64_t block = cycle - kLaneLatency;
  int errors = 0;
  *checked = 0;
  for (int n = 0; n < symbols; n++) {
    int64_t index = block * symbols + n - bank.main;
    int expected = expected_symbol(bank, index, offset, mean_phase);
    if (bank.mode == hrx_tb::kNrzSlow) {
      int seen = get_bit(data, n);
      *checked += 1;
      errors += expected < 0 ? 1 : (seen != expected);
      errors += get_bit(data, symbols + n);
    } else {
      int seen = (get_bit(data, 2 * n) << 1) | get_bit(data, 2 * n + 1);
      *checked += 2;
      if (expected < 0) {
        errors += 2;
      } else {
        errors += ((seen ^ expected) >> 1) & 1;
        errors += (seen ^ expected) & 1;
      }
    }
  }
  return errors;
}

double block_mean_phase(const Bank &bank, int64_t cycle) {
  int symbols = lane().symbols;
  int64_t block = cycle - kLaneLatency;
  double sum_cos = 0.0;
  double sum_sin = 0.0;
  for (int n = 0; n < symbols; n++) {
    const hrx_tb::SampleTruth *truth = lane().sample(block * symbols + n - bank.main);
    if (!truth || truth->segment < 0) continue;
    double angle = 2.0 * M_PI * truth->coordinate;
    sum_cos += std::cos(angle);
    sum_sin += std::sin(angle);
  }
  return std::atan2(sum_sin, sum_cos) / (2.0 * M_PI);
}

// Transmitted symbol index minus sample index of every checked symbol of a
// block, or INT64_MIN where the symbol is not known
void symbol_shifts(const Bank &bank, int64_t cycle, int offset, double mean_phase,
                   int64_t *shifts) {
  int symbols = lane().symbols;
  int64_t block = cycle - kLaneLatency;
  for (int n = 0; n < symbols; n++) {
    int64_t index = block * symbols + n - bank.main;
    const hrx_tb::SampleTruth *truth = lane().sample(index);
    shifts[n] = INT64_MIN;
    if (!truth || truth->segment < 0) continue;
    shifts[n] = int64_t(std::floor(truth->coordinate - mean_phase + 0.5)) + offset - index;
  }
}

// The shift held by most symbols of the block
int64_t common_shift(const int64_t *shifts, int symbols) {
  int64_t best = INT64_MIN;
  int best_count = 0;
  for (int n = 0; n < symbols; n++) {
    if (shifts[n] == INT64_MIN) continue;
    int count = 0;
    for (int m = 0; m < symbols; m++) count += shifts[m] == shifts[n];
    if (count > best_count) {
      best_count = count;
      best = shifts[n];
    }
  }
  return best;
}

// A slip is any symbol of a valid block that comes from another transmitted
// symbol than the alignment says. The count follows the shift most symbols
// of the block hold, so a second slip counts again.
void track_slips(int64_t cycle) {
  int symbols = lane().symbols;
  int64_t shifts[hrx_tb::kMaxSymbols];
  symbol_shifts(board.bank[0], cycle, board.offset, board.mean_phase, shifts);
  bool moved = false;
  for (int n = 0; n < symbols; n++) moved |= shifts[n] != INT64_MIN && shifts[n] != board.align_base;
  board.slipped_blocks += moved;

  bool off = false;
  for (int n = 0; n < symbols; n++) off |= shifts[n] != INT64_MIN && shifts[n] != board.slip_base;
  if (!off) return;
  if (board.first_slip_cycle < 0) board.first_slip_cycle = cycle;
  int64_t common = common_shift(shifts, symbols);
  if (common != INT64_MIN && common != board.slip_base) {
    board.slips += uint64_t(std::llabs(common - board.slip_base));
    board.slip_base = common;
  }
}

// Checks one valid block against the alignment of its lock
int check_block(int64_t cycle, const svBitVecVal *data, const svBitVecVal *low) {
  int symbols = lane().symbols;
  track_slips(cycle);

  int checked = 0;
  int errors = count_errors(board.bank[0], cycle, data, board.offset, board.mean_phase, &checked);
  if (errors && board.alternate) {
    int other = count_errors(board.bank[1], cycle, data, board.offset, board.mean_phase, &checked);
    if (other == 0) {
      board.bank[0] = board.bank[1];
      board.alternate = false;
      board.switch_cycle = cycle;
      errors = 0;
    }
  }
  board.bits += checked;
  board.errors += errors;
  if (errors) {
    for (int n = 0; n < symbols; n++) {
      // Per-position errors, one symbol at a time, for the error report
      int64_t index = (cycle - kLaneLatency) * symbols + n - board.bank[0].main;
      int expected = expected_symbol(board.bank[0], index, board.offset, board.mean_phase);
      int seen = board.bank[0].mode == hrx_tb::kNrzSlow
                     ? get_bit(data, n)
                     : (get_bit(data, 2 * n) << 1) | get_bit(data, 2 * n + 1);
      if (expected != seen) {
        board.position_errors[n]++;
        board.symbol_errors++;
        board.unflagged += !get_bit(low, n);
      }
    }
    board.bad_blocks++;
    if (board.first_error_cycle < 0) board.first_error_cycle = cycle;
  }
  return errors;
}

// Alignment by correlation over the integer offset, on the held blocks of
// one lock together. The best offset is taken once they hold kAlignBits and
// no other offset does as well. A forced call, at a fall of pcs_valid or an
// unalign, decides on what is held. Held blocks that no single offset
// explains to within a quarter of their bits count as unaligned and wrong.
// Returns the errors given to the held blocks.
int resolve_held(bool force) {
  if (board.held.empty()) return 0;
  const Bank &bank = board.bank[0];
  int best_offset = 0;
  int best_errors = -1;
  int ties = 0;
  int checked = 0;
  for (int offset = -kAlignSearch; offset <= kAlignSearch; offset++) {
    int errors = 0;
    checked = 0;
    for (const HeldBlock &block : board.held) {
      int block_checked = 0;
      errors += count_errors(bank, block.cycle, block.data, offset, board.mean_phase, &block_checked);
      checked += block_checked;
    }
    if (best_errors < 0 || errors < best_errors) {
      best_errors = errors;
      best_offset = offset;
      ties = 0;
    } else if (errors == best_errors) {
      ties++;
    }
  }

  bool misfit = best_errors * 4 > checked;
  if (!force && checked < kAlignBits) return 0;
  if (!force && !misfit && ties > 0 && checked < 4 * kAlignBits) return 0;

  int given = 0;
  if (misfit || ties > 0) {
    board.unaligned += board.held.size();
    board.errors += checked;
    board.bits += checked;
    board.bad_blocks += board.held.size();
    if (board.first_error_cycle < 0) board.first_error_cycle = board.held.front().cycle;
    given = checked;
  } else {
    board.aligned = true;
    board.offset = best_offset;
    board.alignments++;
    board.last_offset = best_offset;
    int64_t shifts[hrx_tb::kMaxSymbols];
    int64_t first = board.held.front().cycle;
    symbol_shifts(bank, first, best_offset, board.mean_phase, shifts);
    board.slip_base = common_shift(shifts, lane().symbols);
    board.align_base = board.slip_base;
    for (const HeldBlock &block : board.held) given += check_block(block.cycle, block.data, block.low);
  }
  board.held.clear();
  return given;
}

}  // namespace

extern "C" {

void hrx_tb_init(int symbols, int slices, int seed) {
  lane().init(symbols, slices, uint32_t(seed));
  board = Scoreboard{};
  phase_errors.clear();
  Verilated::threadContextp()->errorLimit(1000000);
}

int hrx_tb_load_channel(const char *path, int slow) {
  return lane().load_channel(path, slow != 0) ? 1 : 0;
}

void hrx_tb_set(const char *name, double value) {
  lane().set_real(name, value);
  chain_cache.clear();
}

double hrx_tb_ppm() { return lane().ppm; }

double hrx_tb_snr_db() { return lane().snr_db; }

double hrx_tb_slice_offset(int slice) { return lane().slice_offset(slice); }

const char *hrx_tb_channel_name() { return lane().channel_name.c_str(); }

// Taps from the model's file where it has them, else from our own solver
int hrx_tb_prepare_taps(const char *path, int mode, int main_position) {
  if (lane().load_taps(path, main_position, tap_values)) return 1;
  lane().solve_taps(mode, main_position, tap_values);
  return 0;
}

int hrx_tb_tap(int index) { return tap_values[index]; }

void hrx_tb_segment(int mode, int gray, int precode, int prbs) {
  lane().start_segment(mode, gray != 0, precode != 0, prbs);
}

void hrx_tb_trim(int slice, int offset, int gain, int skew) {
  pending_controls.offset[slice] = int8_t(offset);
  pending_controls.gain[slice] = int8_t(gain);
  pending_controls.skew[slice] = int8_t(skew);
}

void hrx_tb_controls(long long cycle, int pi, int rate) {
  pending_controls.pi = pi;
  pending_controls.rate = rate;
  lane().push_controls(cycle, pending_controls);
}

void hrx_tb_block(long long cycle, svBitVecVal *samples) {
  int8_t values[hrx_tb::kMaxSymbols];
  lane().make_block(cycle, values);
  for (int w = 0; w < (hrx_tb::kMaxSymbols * 7 + 31) / 32; w++) samples[w] = 0;
  for (int i = 0; i < lane().symbols; i++) {
    uint32_t code = uint32_t(values[i]) & 0x7f;
    for (int b = 0; b < 7; b++) {
      int bit = i * 7 + b;
      if ((code >> b) & 1) samples[bit >> 5] |= 1u << (bit & 31);
    }
  }
}

// Banks the scoreboard decodes with: slot 0 is current, slot 1 the one a
// pending commit will switch to
void hrx_sb_bank(int slot, int mode, int gray, int precode, int main_position) {
  board.bank[slot] = Bank{mode, gray, precode, main_position};
  if (slot == 1) board.alternate = true;
  if (slot == 0) board.alternate = false;
}

// Bank of a commit that restarts the lane. Blocks in flight at the commit
// finish under the old bank with pcs_valid high, so the new bank is taken
// at the first block with pcs_valid low.
void hrx_sb_restart_bank(int mode, int gray, int precode, int main_position) {
  board.restart_bank = Bank{mode, gray, precode, main_position};
  board.restart_pending = true;
}

void hrx_sb_unalign() {
  resolve_held(true);
  board.aligned = false;
}

int hrx_sb_block(long long cycle, int valid, int marker, const svBitVecVal *data,
                 const svBitVecVal *low) {
  int symbols = lane().symbols;
  if (!valid) {
    resolve_held(true);
    if (board.restart_pending) {
      board.bank[0] = board.restart_bank;
      board.alternate = false;
      board.restart_pending = false;
    }
    int dirty = marker;
    for (int b = 0; b < 2 * symbols; b++) dirty |= get_bit(data, b);
    for (int b = 0; b < symbols; b++) dirty |= get_bit(low, b);
    board.idle_errors += dirty;
    board.aligned = false;
    return dirty;
  }

  board.blocks++;
  for (int b = 0; b < symbols; b++) board.lowconf += get_bit(low, b);

  if (board.aligned) return check_block(cycle, data, low);

  // Held until the blocks since the lock carry enough bits for one offset
  if (board.held.empty()) board.mean_phase = block_mean_phase(board.bank[0], cycle);
  HeldBlock block;
  block.cycle = cycle;
  for (int w = 0; w < kDataWords; w++) block.data[w] = data[w];
  for (int w = 0; w < (hrx_tb::kMaxSymbols + 31) / 32; w++) block.low[w] = low[w];
  board.held.push_back(block);
  return resolve_held(false);
}

double hrx_sb_stat(const char *name) {
  std::string key(name);
  if (key == "bits") return double(board.bits);
  if (key == "errors") return double(board.errors);
  if (key == "blocks") return double(board.blocks);
  if (key == "bad_blocks") return double(board.bad_blocks);
  if (key == "idle_errors") return double(board.idle_errors);
  if (key == "unaligned") return double(board.unaligned);
  if (key == "lowconf") return double(board.lowconf);
  if (key == "symbol_errors") return double(board.symbol_errors);
  if (key == "unflagged") return double(board.unflagged);
  if (key == "alignments") return double(board.alignments);
  if (key == "offset") return double(board.last_offset);
  if (key == "switch_cycle") return double(board.switch_cycle);
  if (key == "first_error_cycle") return double(board.first_error_cycle);
  if (key == "slip_cycle") return double(board.first_slip_cycle);
  if (key == "slips") return double(board.slips);
  if (key == "shift") return double(board.slip_base - board.align_base);
  if (key == "base") return double(board.slip_base);
  if (key == "slipped_blocks") return double(board.slipped_blocks);
  if (key == "alternate") return board.alternate ? 1.0 : 0.0;
  return NAN;
}

// Output positions with the most symbol errors
void hrx_sb_report() {
  int symbols = lane().symbols;
  uint64_t total = 0;
  for (int n = 0; n < symbols; n++) total += board.position_errors[n];
  if (total == 0) return;
  std::printf("NOTE symbol errors by output position:");
  for (int n = 0; n < symbols; n++) {
    if (board.position_errors[n] * symbols >= 2 * total) {
      std::printf(" %d:%llu", n, (unsigned long long)board.position_errors[n]);
    }
  }
  std::printf(" (positions with twice the mean, of %llu)\n", (unsigned long long)total);
}

void hrx_sb_clear() {
  Scoreboard keep = board;
  board = Scoreboard{};
  board.bank[0] = keep.bank[0];
  board.bank[1] = keep.bank[1];
  board.alternate = keep.alternate;
  board.restart_bank = keep.restart_bank;
  board.restart_pending = keep.restart_pending;
}

// Sampling phase of every sample of a block, in UIs of the live segment
void hrx_ph_block(long long cycle) {
  int symbols = lane().symbols;
  for (int i = 0; i < symbols; i++) {
    const hrx_tb::SampleTruth *truth = lane().sample(cycle * symbols + i);
    if (truth && truth->segment >= 0) phase_errors.push_back(truth->coordinate);
  }
}

void hrx_ph_clear() { phase_errors.clear(); }

// Data-relative sampling phase of a block, circular mean in symbol periods
double hrx_tb_block_phase(long long cycle) {
  int symbols = lane().symbols;
  double sum_cos = 0.0;
  double sum_sin = 0.0;
  for (int i = 0; i < symbols; i++) {
    const hrx_tb::SampleTruth *truth = lane().sample(cycle * symbols + i);
    if (!truth || truth->segment < 0) continue;
    sum_cos += std::cos(2.0 * M_PI * truth->coordinate);
    sum_sin += std::sin(2.0 * M_PI * truth->coordinate);
  }
  return std::atan2(sum_sin, sum_cos) / (2.0 * M_PI);
}

// Largest sampling-phase error of a block's samples against a given centre,
// taken to the nearest symbol, so a block that slipped a whole UI reads small
double hrx_tb_block_phase_peak(long long cycle, double centre) {
  int symbols = lane().symbols;
  double peak = -1.0;
  for (int i = 0; i < symbols; i++) {
    const hrx_tb::SampleTruth *truth = lane().sample(cycle * symbols + i);
    if (!truth || truth->segment < 0) continue;
    peak = std::max(peak, std::fabs(wrap_half(truth->coordinate - centre)));
  }
  return peak;
}

// Peak error after the mean offset of the lock point is removed
double hrx_ph_result(const char *name) {
  std::string key(name);
  if (phase_errors.empty()) return NAN;
  double sum_cos = 0.0;
  double sum_sin = 0.0;
  for (double x : phase_errors) {
    sum_cos += std::cos(2.0 * M_PI * x);
    sum_sin += std::sin(2.0 * M_PI * x);
  }
  double center = std::atan2(sum_sin, sum_cos) / (2.0 * M_PI);
  double mean = 0.0;
  for (double x : phase_errors) mean += wrap_half(x - center);
  mean /= double(phase_errors.size());
  double peak = 0.0;
  double power = 0.0;
  for (double x : phase_errors) {
    double error = wrap_half(x - center) - mean;
    peak = std::max(peak, std::fabs(error));
    power += error * error;
  }
  if (key == "peak") return peak;
  if (key == "rms") return std::sqrt(power / double(phase_errors.size()));
  if (key == "center") return wrap_half(center + mean);
  if (key == "circular") return center;
  if (key == "count") return double(phase_errors.size());
  return NAN;
}

// Timestamp truth: sampling instant of a sample after the UI count origin,
// in 53.125 GBd UIs. The origin is kept when it passes because the block
// history does not reach back across many relocks.
static double origin_count = NAN;

void hrx_ts_origin(long long cycle) {
  const hrx_tb::BlockTruth *start = lane().block(cycle);
  origin_count = start ? start->count : NAN;
}

double hrx_ts_truth(long long cycle, int position) {
  return lane().instant(cycle, position) - origin_count;
}

int hrx_tb_block_pi(long long cycle) {
  const hrx_tb::BlockTruth *truth = lane().block(cycle);
  return truth ? truth->pi : -1;
}

int hrx_tb_block_rate(long long cycle) {
  const hrx_tb::BlockTruth *truth = lane().block(cycle);
  return truth ? truth->rate : -1;
}

// FFE output of the model at a data-relative phase in symbol periods
void hrx_tb_ffe_tap(int index, int value) {
  lane().set_ffe_tap(index, value);
  chain_cache.clear();
}

double hrx_tb_ffe_level_mean(int level, double phase) { return lane().ffe_level_mean(level, phase); }

double hrx_tb_ffe_level_sigma(int level, double phase) {
  return lane().ffe_level_sigma(level, phase);
}

double hrx_tb_ffe_snr_db(double phase) { return lane().ffe_snr_db(phase); }

// Block phases kept for the SNR over the phases the lane sampled at
static std::vector<double> snr_phases;

void hrx_tb_snr_phase_clear() { snr_phases.clear(); }

void hrx_tb_snr_phase_add(double phase) { snr_phases.push_back(phase); }

// Model SNR over the newest blocks, or all kept ones when blocks is 0
double hrx_tb_ffe_snr_mix_db(int blocks) {
  size_t first = 0;
  if (blocks > 0 && snr_phases.size() > size_t(blocks)) first = snr_phases.size() - size_t(blocks);
  std::vector<double> phases(snr_phases.begin() + long(first), snr_phases.end());
  return lane().ffe_snr_mix_db(phases);
}

// Spread of the same blocks' phases about their circular mean, in symbol periods
double hrx_tb_snr_phase_rms(int blocks) {
  size_t first = 0;
  if (blocks > 0 && snr_phases.size() > size_t(blocks)) first = snr_phases.size() - size_t(blocks);
  if (first >= snr_phases.size()) return NAN;
  double sum_cos = 0.0;
  double sum_sin = 0.0;
  for (size_t k = first; k < snr_phases.size(); k++) {
    sum_cos += std::cos(2.0 * M_PI * snr_phases[k]);
    sum_sin += std::sin(2.0 * M_PI * snr_phases[k]);
  }
  double center = std::atan2(sum_sin, sum_cos) / (2.0 * M_PI);
  double power = 0.0;
  for (size_t k = first; k < snr_phases.size(); k++) {
    double error = wrap_half(snr_phases[k] - center);
    power += error * error;
  }
  return std::sqrt(power / double(snr_phases.size() - first));
}

static int eye_thresholds[12];
static int eye_targets[16];

void hrx_tb_eye_threshold(int index, int value) {
  if (index >= 0 && index < 12) eye_thresholds[index] = value;
  chain_cache.clear();
}

void hrx_tb_eye_target(int index, int value) {
  if (index >= 0 && index < 16) eye_targets[index] = value;
  chain_cache.clear();
}

static std::pair<double, double> chain_figures(int magnitude, int lvl_offset, double phase) {
  auto key = std::make_tuple(std::lround(phase * 2048.0), magnitude, lvl_offset);
  auto found = chain_cache.find(key);
  if (found != chain_cache.end()) return found->second;
  std::pair<double, double> figures;
  lane().chain_fractions(eye_thresholds, eye_targets, magnitude, lvl_offset, phase,
                         &figures.first, &figures.second);
  chain_cache[key] = figures;
  return figures;
}

double hrx_tb_large_fraction(int magnitude, double phase) {
  return chain_figures(magnitude, 0, phase).first;
}

double hrx_tb_eye_chain_fraction(int lvl_offset, double phase) {
  return chain_figures(0, lvl_offset, phase).second;
}

double hrx_tb_eye_fraction(int lvl_offset, double phase) {
  return lane().eye_fraction(eye_thresholds, lvl_offset, phase);
}

int hrx_tb_assert_errors() { return int(Verilated::threadContextp()->errorCount()); }

void hrx_tb_exit(int code) {
#if VM_COVERAGE
  // _Exit skips the coverage write of the generated main
  Verilated::threadContextp()->coveragep()->write();
#endif
  std::fflush(stdout);
  std::fflush(stderr);
  std::_Exit(code);
}

}  // extern "C"
