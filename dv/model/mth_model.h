#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

namespace mth {

enum class Variant { D = 0, S = 1 };

constexpr int LANE_COUNT = 9;
constexpr int SAMPLE_W = 14;
constexpr int CHIP_SAMPLES = 8;
constexpr int IF_PERIOD = 6;
constexpr int AUX_IF_PERIOD = 4;
constexpr int CODE_LOG2_MIN = 6;
constexpr int CODE_LOG2_MAX = 9;
constexpr int CHIP_W = 16;
constexpr int CORR_W = CHIP_W + CODE_LOG2_MAX;
constexpr int MANT_W = 10;
constexpr int EXP_W = 4;
constexpr int SUM_W = 26;
constexpr int PHASE_W = 14;
constexpr int MAG_W = 16;
constexpr int ACC_W = 24;
constexpr int FREQ_W = 24;
constexpr int NCO_W = 24;
constexpr int ANGLE_W = 16;
constexpr int PHASOR_FRAC = 14;
constexpr int GAUGE_MAX = 16;
constexpr int FIBER_MAX = 8;
constexpr int HEADER_BEATS = 4;
constexpr int BURST_BYTES = 256;
constexpr int EV_COUNT = 13;
constexpr int S_MAX_BINS = 4096;
constexpr int BITMAP_WORD_BINS = 32;
constexpr int REFLECTOR_MAX = 512;
constexpr int SENSOR_MAX = 256;
constexpr uint32_t INVALID_SENSOR_WORD = 0x01000000;
constexpr unsigned DECIMATE_PAIRS_MAX = 256;
constexpr unsigned DECIMATE_BINS_MAX = 16;
constexpr unsigned SPAN_PAIRS_MAX = 4095;
constexpr unsigned SPAN_COUNT_MAX = 1023;
constexpr unsigned TRAILER_SKIP_MAX = 4095;

enum Event {
  EV_FRAME = 0,
  EV_REF_FAULT = 1,
  EV_LOST_LOCK = 2,
  EV_LAUNCH_SKIP = 3,
  EV_MISSING = 4,
  EV_CLIPPED = 5,
  EV_JUMP = 6,
  EV_UNLOCKED = 7,
  EV_B_WITHOUT_A = 8,
  EV_A_WITHOUT_B = 9,
  EV_RING_FULL = 10,
  EV_OVERFLOW = 11,
  EV_WRITE_ERROR = 12
};

int sense_lanes(Variant variant);
int aux_lane(Variant variant);
int fiber_count(Variant variant);
int lanes_per_fiber(Variant variant);

// model stages, in stream order
enum Stage {
  STAGE_DDC = 0,
  STAGE_DEROT,
  STAGE_GOLAY,
  STAGE_PAIR,
  STAGE_PHASE,
  STAGE_UNWRAP,
  STAGE_FRAME,
  STAGE_COUNT
};

// A stage is bit-true when its unit page fixes every rounding the model
// needs. Otherwise the model uses its own rule there and the words it
// predicts downstream are only approximate.
bool stage_bit_true(Stage stage);
bool stage_bit_true(Stage stage, Variant variant);
const char *stage_name(Stage stage);
std::string stage_note(Stage stage);

// LO of an mth_ddc: fs/6 on the sensing lanes, fs/4 on the aux lane
enum class Mixer { FS6, FS4 };

using Cplx = std::complex<int64_t>;
using CplxD = std::complex<double>;

// active bank, field for field as in the register map
struct Config {
  unsigned epoch = 0;
  unsigned layout_epoch = 0;
  unsigned code_log2 = 6;
  unsigned bins = 64;
  unsigned bin_offset = 0;
  unsigned round_trip = 64;
  unsigned guard = 16;
  unsigned gauge = 1;
  unsigned fiber_enable = 0x3;
  unsigned fade = 0;
  bool accumulate = false;
  bool highpass = false;
  unsigned highpass_shift = 0;
  unsigned mod_delay = 64;
  uint32_t search = 0x04020810;
  uint32_t burst_energy = 0x100;
  uint32_t burst_peak = 0x100;
  uint32_t clip = 16;
  uint32_t loop = 0x2644;
  unsigned decimate_pairs = 1;  // M as written
  unsigned decimate_bins = 1;   // K as written

  static Config reset_value(Variant variant);
  unsigned code_length() const { return 1u << code_log2; }
  bool decimated() const { return decimate_pairs > 1; }

  // bank image at byte offsets 0x00 to 0x38, 0x84 and 0x88
  uint32_t read(unsigned offset) const;
  void write(unsigned offset, uint32_t value);
};

// output decimation: outputs per frame, trailer words and the period of a
// pair (p mod M and whether it ends its period)
unsigned frame_outputs(const Config &config, Variant variant, unsigned s_outputs = 0);
unsigned trailer_words(const Config &config);
unsigned period_index(uint32_t pair, const Config &config);
bool period_end(uint32_t pair, const Config &config);

// commit checks of the decimation fields: 8 (frame fits its slot), 13 and
// 14; s_outputs is the sum of SENSORS[f] over the enabled fibers in S
bool frame_fits(const Config &config, Variant variant, unsigned slot_pages,
                unsigned s_outputs = 0);
bool decimate_pairs_valid(const Config &config);
bool decimate_bins_valid(const Config &config, Variant variant);

// a commit from previous to next increments the layout epoch
bool layout_changes(const Config &previous, const Config &next);

// what the harness knows of one launch
struct ShotControl {
  uint64_t launch_clock = 0;  // clock count of the launch, see SampleSource
  bool code_b = false;
  unsigned held_delay = 0;     // samples
  int32_t held_freq = 0;       // NCO increment per chip, sign-extended
  unsigned launch_phase = 0;   // turns * 2^16
  bool pps_failed = false;     // failed checks of the shot record
  bool ref_failed = false;
  // correction angle of chips 0 on (o_angle of mth_laser, turns * 2^24),
  // empty without the correction
  std::vector<uint32_t> laser_angle;
};

struct Header;

// one pair as seen in its frame header, plus the launch clocks
struct PairControl {
  uint32_t pair = 0;
  ShotControl a;
  ShotControl b;
  int phasor_re = 1 << PHASOR_FRAC;  // Q2.14, exp(j(phi_A - phi_B))
  int phasor_im = 0;
  uint16_t flags = 0;
  uint32_t launch_ticks = 0;
  uint32_t launch_seconds = 0;
  int32_t freq = 0;  // held frequency of the pair, as in the header
  unsigned epoch = 0;
  unsigned layout_epoch = 0;

  // fields of a frame header; the launch clocks are not in the header and
  // stay for the caller to fill
  static PairControl from_header(const Header &header);
};

// Sample seen on i_lane[lane] in a clock. Clock 0 is the first clock in
// which i_rst_n is sampled high. The DDC mixer phase and the launch clocks
// use the same count.
using SampleSource = std::function<int(uint64_t clock, int lane)>;

// frame header, beat order of the interface
struct Header {
  uint32_t pair = 0;
  unsigned outputs = 0;
  uint16_t flags = 0;
  uint32_t ticks = 0;
  uint32_t seconds = 0;
  int32_t freq = 0;
  unsigned held_delay = 0;
  unsigned epoch = 0;
  unsigned layout_epoch = 0;
  unsigned phase_a = 0;
  unsigned phase_b = 0;
  int phasor_re = 0;
  int phasor_im = 0;

  std::array<uint64_t, HEADER_BEATS> pack() const;
  static Header unpack(const std::array<uint64_t, HEADER_BEATS> &beats);
};

enum HeaderFlag {
  FLAG_INIT = 1 << 0,
  FLAG_LOST_LOCK = 1 << 1,
  FLAG_REF_FAULT = 1 << 2,
  FLAG_ACCUMULATE = 1 << 3,
  FLAG_HIGHPASS = 1 << 4,
  FLAG_REFLECTOR_OVERFLOW = 1 << 5,
  FLAG_TWO_TRAILERS = 1 << 6
};

// flags a decimated frame ORs over the kept pairs of its span
constexpr uint16_t SPAN_FLAGS = FLAG_INIT | FLAG_LOST_LOCK | FLAG_REF_FAULT |
                                FLAG_REFLECTOR_OVERFLOW;

struct Frame {
  Header header;
  std::vector<uint32_t> body;  // one word per output, no padding
  bool body_known = true;      // false when bits [23:0] depend on lost state
  bool emitted = true;         // a kept pair that ends its period
  bool initialized = false;    // the pair itself initialized the unwrap state
  unsigned span_pairs = 0;     // PAIRS of the second trailer word
  std::vector<uint32_t> trailer;  // filled by the caller, see SpanTrailer

  // header, body, trailer and zero padding as 64-bit beats, lower word first
  std::vector<uint64_t> beats() const;
};

// trailer word of one verdict and of a span
struct VerdictWord {
  bool enabled = false;
  bool applied = false;
  bool degraded = false;
  bool lock_lost = false;
  unsigned skipped_a = 0;
  unsigned skipped_b = 0;

  static VerdictWord unpack(uint32_t word);
  uint32_t pack() const;
};

// Sums of the laser verdicts between two closing pairs. Verdicts are added
// in the order they are issued, and each header closes the span once its own
// pair's verdict has been added. Reset clears the sums; an origin does not.
class SpanTrailer {
 public:
  void verdict(uint32_t word);
  // trailer words of a frame: its own verdict alone, or the two words of a
  // decimated frame; the sums then restart
  std::vector<uint32_t> close(bool two_words, unsigned span_pairs);
  void reset() { *this = SpanTrailer(); }
  unsigned verdicts() const { return count_; }

 private:
  VerdictWord own_;
  bool degraded_ = false;
  bool lock_lost_ = false;
  unsigned skipped_a_ = 0;
  unsigned skipped_b_ = 0;
  unsigned applied_count_ = 0;
  unsigned degraded_count_ = 0;
  unsigned count_ = 0;
};

// per-output result of mth_phase
struct PhaseOut {
  unsigned phase = 0;      // PHASE_W bits, turns * 2^14
  unsigned magnitude = 0;  // MAG_W bits
  bool fade = false;
};

// S tables as the host left them: bitmaps, sensor entries and counts
struct STables {
  struct Sensor {
    unsigned first = 0;
    unsigned second = 0;
  };
  std::array<std::array<uint32_t, S_MAX_BINS / BITMAP_WORD_BINS>, FIBER_MAX> bitmap{};
  std::array<std::array<Sensor, SENSOR_MAX>, FIBER_MAX> sensor{};
  std::array<unsigned, FIBER_MAX> sensors{};  // SENSORS[f]

  // register writes; SENSORS above 256 is refused and returns false
  void write_bitmap(unsigned fiber, unsigned word, uint32_t value);
  void write_sensor(unsigned fiber, unsigned index, uint32_t value);
  bool write_sensors(unsigned fiber, uint32_t value);
  uint32_t sensor_word(unsigned fiber, unsigned index) const;

  bool marked(unsigned fiber, unsigned bin) const;
  void mark(unsigned fiber, unsigned bin, bool on = true);
  void set_sensor(unsigned fiber, unsigned index, unsigned first, unsigned second);

  // body words of a bank: SENSORS[f] summed over its enabled fibers
  unsigned outputs(const Config &config) const;
};

// reflectors of a pair: marked window bins, the first 512 of each fiber
struct Reflectors {
  std::array<unsigned, FIBER_MAX> marks{};            // M(f), 0 when not enabled
  std::array<std::vector<unsigned>, FIBER_MAX> bins;  // window bin of reflector r
  bool overflow = false;                               // header flag bit 5
};
Reflectors select_reflectors(const STables &tables, const Config &config);

// one sum on the S output of mth_pair
struct ReflectorSum {
  unsigned fiber = 0;
  unsigned index = 0;  // reflector r
  unsigned bin = 0;    // window bin
  Cplx sum;            // 26 bits
};

// one output of the sensor walk; an invalid one has phase 0, magnitude 0
// and the fade flag set
struct SensorOut {
  unsigned fiber = 0;
  unsigned sensor = 0;
  unsigned first = 0;
  unsigned second = 0;
  bool invalid = false;
  PhaseOut out;
  unsigned index() const { return fiber * SENSOR_MAX + sensor; }
};

// intermediate streams of one shot, for unit-level checks
struct ShotTrace {
  std::vector<std::vector<Cplx>> chips;   // [lane][chip] DDC output
  std::vector<std::vector<Cplx>> derot;   // [lane][chip] after derotation
  std::vector<std::vector<Cplx>> corr_a;  // [lane][lag] correlation with A
  std::vector<std::vector<Cplx>> corr_b;  // [lane][lag] correlation with B
  std::vector<std::vector<Cplx>> bins;    // [lane][bin] own code, bin window
};

// intermediate results of one S pair
struct SensorTrace {
  ShotTrace a;
  ShotTrace b;
  Reflectors reflectors;
  std::vector<ReflectorSum> sums;  // stream order: window bins ascending, fibers ascending
  std::vector<SensorOut> sensors;  // walk order
};

// one dump of the aux mth_ddc: presented in clock, clip as its o_clip
struct AuxChip {
  uint64_t clock = 0;
  Cplx value;
  bool clip = false;
  bool first = false;
};

// aux dumps of the schedule that starts at sample start and runs until the
// next start (windows that end before it); mixed, when given, holds the
// samples that reach the mixer, and the full-scale flag reads source
std::vector<AuxChip> aux_chips(const SampleSource &source, int lane, uint64_t start,
                               uint64_t next_start, Mixer mixer = Mixer::FS4,
                               const SampleSource *mixed = nullptr);

// Offset removal of the fs/4 aux mth_ddc, clock 0 being the first clock after
// reset: over LO period j, x'(c) = x(c) - clamp(e_j), with e_j rounded from
// the sums of x - e over the periods before j - 1. The samples of the lane are
// read in clock order once, and the result of every clock is kept.
SampleSource aux_offset_removed(const SampleSource &source, int lane);

// golay codes, chip value +1 or -1, own recursion
int golay_chip(bool code_b, unsigned code_log2, unsigned index);
std::vector<int> golay_code(bool code_b, unsigned code_log2);
inline int code_bit_of_chip(int chip) { return chip < 0 ? 1 : 0; }

// out[lag] = sum over i of code[i] * x[lag + i], for lag 0 to x.size() - 1
std::vector<Cplx> correlate(const std::vector<Cplx> &x, const std::vector<int> &code);
std::vector<CplxD> correlate(const std::vector<CplxD> &x, const std::vector<int> &code);

// rounding helpers, symmetric about zero
int64_t shift_round_half_away(int64_t value, int shift);
int64_t saturate(int64_t value, int width);
int64_t sign_extend(uint64_t value, int width);

// pair block floating point, bfp_encode is the A path (phasor 1)
struct Bfp {
  int mant_re = 0;  // MANT_W bits, two's complement
  int mant_im = 0;
  unsigned exp = 0;
};
Bfp bfp_encode(Cplx value);
Cplx bfp_decode(const Bfp &value);
uint32_t bfp_pack(const Bfp &value);
Bfp bfp_unpack(uint32_t word);

// unwrap arithmetic
int unwrap_increment(unsigned previous, unsigned current);
unsigned accumulate(unsigned accumulator, int increment);
unsigned highpass(unsigned accumulator, int increment, unsigned shift, unsigned dither = 0);
unsigned highpass_dither(unsigned frame_count, unsigned shift);
unsigned leading_one(unsigned magnitude);
uint32_t body_word(unsigned value24, bool fade, unsigned magnitude);

// transaction-level model, bit-true where stage_bit_true() says so
class BitModel {
 public:
  explicit BitModel(Variant variant);

  Variant variant() const { return variant_; }

  // DDC to bin window of one shot
  ShotTrace shot(const SampleSource &source, const ShotControl &control,
                 const Config &config) const;

  // A plus rotated B, [lane][bin]
  std::vector<std::vector<Cplx>> pair_bins(const ShotTrace &a, const ShotTrace &b,
                                           const PairControl &control,
                                           const Config &config) const;

  // gauge products, their sum over K bins and vectoring, D order:
  // output-major, enabled fibers ascending
  std::vector<PhaseOut> phase(const std::vector<std::vector<Cplx>> &bins,
                              const Config &config) const;

  // whole chain of one kept pair, updating the unwrap state; a pair that
  // does not end its period gives a frame with emitted false and no body
  Frame frame(const SampleSource &source, const PairControl &control, const Config &config);

  // unwrap and packing of phase outputs, updating the unwrap state
  Frame pack(const std::vector<PhaseOut> &outputs, const PairControl &control,
             const Config &config);

  // S: A plus rotated B of the reflectors, in stream order
  std::vector<ReflectorSum> reflector_sums(const ShotTrace &a, const ShotTrace &b,
                                           const Reflectors &reflectors,
                                           const PairControl &control,
                                           const Config &config) const;

  // S: the sensor walk, enabled fibers ascending, sensors in table order
  std::vector<SensorOut> walk(const std::vector<ReflectorSum> &sums,
                              const Reflectors &reflectors, const STables &tables,
                              const Config &config) const;

  // S: whole chain of one pair, updating the unwrap state
  Frame sensor_frame(const SampleSource &source, const PairControl &control,
                     const Config &config, const STables &tables, SensorTrace *trace = nullptr);

  // S: unwrap by fiber * 256 + sensor and packing; a pair without sensors
  // gives its header alone
  Frame pack_sensors(const std::vector<SensorOut> &outputs, const PairControl &control,
                     const Config &config, bool overflow);

  // A frame reached mth_unwrap that the harness cannot predict (dropped
  // later by the DMA). The next frame's increments and every accumulator
  // until the next initialization are then unknown.
  void lose_unwrap_state();
  void reset();
  // pair numbers restart at an origin, and so does the span with its
  // flags; the boxcar and the unwrap state carry on
  void origin() {
    span_start_ = 0;
    span_flags_ = 0;
  }

 private:
  struct UnwrapIn {
    unsigned index;
    const PhaseOut *out;
    bool invalid;
  };
  Frame unwrap(const std::vector<UnwrapIn> &outputs, unsigned state_size, bool counted,
               const PairControl &control, const Config &config, uint16_t pair_flags);

  Variant variant_;
  uint16_t span_flags_ = 0;
  uint32_t span_start_ = 0;
  bool unwrap_valid_ = false;
  bool phase_known_ = true;
  bool accumulator_known_ = true;
  unsigned unwrap_layout_ = 0;
  unsigned frame_count_ = 0;
  std::vector<unsigned> previous_phase_;
  std::vector<unsigned> accumulator_;
};

// double-precision model of the same chain, same control values
struct DoubleOut {
  double phase = 0.0;  // radians
  double magnitude = 0.0;
};

struct SensorDouble {
  unsigned fiber = 0;
  unsigned sensor = 0;
  bool invalid = false;
  DoubleOut out;  // arg and modulus of conj(x(first)) * x(second)
  double amplitude_first = 0.0;
  double amplitude_second = 0.0;
};

struct SensorReference {
  std::array<std::vector<CplxD>, FIBER_MAX> sums;  // [fiber][reflector]
  std::array<double, FIBER_MAX> mean_amplitude{};  // over the fiber's reflectors
  std::vector<SensorDouble> sensors;               // walk order
};

class DoubleModel {
 public:
  explicit DoubleModel(Variant variant);

  std::vector<std::vector<CplxD>> shot_bins(const SampleSource &source,
                                            const ShotControl &control,
                                            const Config &config) const;
  std::vector<std::vector<CplxD>> pair_bins(const SampleSource &source,
                                            const PairControl &control,
                                            const Config &config) const;
  // D: products summed over X and Y and over the K bins of each output
  std::vector<DoubleOut> phase(const std::vector<std::vector<CplxD>> &bins,
                               const Config &config) const;
  // [fiber][bin] magnitude of the pair sum, polarizations added in power
  std::vector<std::vector<double>> amplitudes(const std::vector<std::vector<CplxD>> &bins,
                                              const Config &config) const;
  std::vector<DoubleOut> outputs(const SampleSource &source, const PairControl &control,
                                 const Config &config) const;

  // S: reflector sums, sensor products and amplitudes of one pair
  SensorReference sensors(const std::vector<std::vector<CplxD>> &bins,
                          const Reflectors &reflectors, const STables &tables,
                          const Config &config) const;
  SensorReference sensors(const SampleSource &source, const PairControl &control,
                          const Config &config, const STables &tables) const;

 private:
  Variant variant_;
};

// Outputs a phase error is measured over. BINS is the selection of the
// accuracy bound: outputs whose bins (in S reflector sums) all have an
// amplitude above fraction times the mean amplitude of the fiber's bins
// (reflector sums) in the frame. OUTPUTS, an extra measurement, keeps the
// double model's output magnitude above fraction times the mean output
// magnitude of the fiber in the frame (in S over its valid sensors).
enum class Selection { OUTPUTS, BINS };
const char *selection_name(Selection selection);

// rms and worst phase error over the selected outputs
struct Accuracy {
  double rms_rad = 0.0;
  double max_rad = 0.0;
  unsigned used = 0;
  unsigned total = 0;
};

// several frames or scenes taken together
struct AccuracyTally {
  double square = 0.0;
  unsigned used = 0;
  double max_rad = 0.0;
  std::vector<double> rms_rad;  // of each frame or scene

  void add(const Accuracy &accuracy);
  double rms() const;  // over every selected output
  double largest() const;
  double median() const;
  unsigned at_or_above(double bound) const;
};

// D: selected outputs of a frame, in D order; empty when the sizes do not
// fit the configuration
std::vector<bool> select_outputs(const std::vector<DoubleOut> &reference,
                                 const std::vector<std::vector<double>> &amplitudes,
                                 const Config &config, Variant variant, Selection selection,
                                 double fraction = 0.1);

// S: selected sensors of a frame, in walk order, never an invalid one
std::vector<bool> select_sensors(const SensorReference &reference, Selection selection,
                                 double fraction = 0.1);

// measured phases in radians against the reference; a size mismatch gives
// a total of 0
Accuracy phase_accuracy(const std::vector<double> &measured,
                        const std::vector<DoubleOut> &reference,
                        const std::vector<bool> &selected);

Accuracy phase_accuracy(const std::vector<PhaseOut> &bit_true,
                        const std::vector<DoubleOut> &reference,
                        const std::vector<std::vector<double>> &amplitudes, const Config &config,
                        Variant variant, Selection selection = Selection::BINS,
                        double fraction = 0.1);

Accuracy sensor_accuracy(const std::vector<PhaseOut> &bit_true,
                         const SensorReference &reference, Selection selection = Selection::BINS,
                         double fraction = 0.1);
Accuracy sensor_accuracy(const std::vector<SensorOut> &bit_true,
                         const SensorReference &reference, Selection selection = Selection::BINS,
                         double fraction = 0.1);

// pairing rules and the event each launch sequence counts
struct LaunchInfo {
  uint32_t shot = 0;
  uint32_t pair = 0;
  bool code_b = false;
  unsigned epoch = 0;
  bool unlocked = false;  // A launched while timing unlocked
  bool missing = false;   // burst verdicts of this shot
  bool clipped = false;
  bool jump = false;
  bool first = false;  // first launch after an origin
};

class PairTracker {
 public:
  struct Outcome {
    std::vector<int> events;  // counted at this launch, in order
    bool complete = false;    // a pair to publish or drop under 10 to 12
    uint32_t pair = 0;
  };

  // shot starts in launch order
  Outcome launch(const LaunchInfo &info);
  // forget a held A without counting it (an A never followed by a shot)
  void flush();
  const std::array<uint64_t, EV_COUNT> &counts() const { return counts_; }

 private:
  bool waiting_ = false;
  LaunchInfo a_;
  std::array<uint64_t, EV_COUNT> counts_{};
};

}  // namespace mth
