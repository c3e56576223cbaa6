// ============================================================================
// helpers.cpp : formatter, frame lists and run helpers of the tests
// ============================================================================
#include "helpers.h"

#include <algorithm>
#include <cctype>
#include <climits>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>

#include "bench.h"
#include "link.h"
#include "regmap.h"
#include "scoreboard.h"

namespace tb {

namespace {

// ----------------------------------------------------------------------------
// Argument conversions
// ----------------------------------------------------------------------------
// A real passed to an integer conversion is truncated, as the conversion to
// long of the old fixed-argument formatters did.
long long as_signed(const FormatArg &arg) {
  switch (arg.kind) {
    case FormatArg::kSigned: return arg.integer;
    case FormatArg::kUnsigned: return static_cast<long long>(arg.natural);
    case FormatArg::kReal:
      if (!std::isfinite(arg.real)) return 0;
      if (arg.real >= double(LLONG_MAX)) return LLONG_MAX;
      if (arg.real <= double(LLONG_MIN)) return LLONG_MIN;
      return static_cast<long long>(arg.real);
    default: return 0;
  }
}

unsigned long long as_unsigned(const FormatArg &arg) {
  if (arg.kind == FormatArg::kUnsigned) return arg.natural;
  return static_cast<unsigned long long>(as_signed(arg));
}

double as_real(const FormatArg &arg) {
  switch (arg.kind) {
    case FormatArg::kReal: return arg.real;
    case FormatArg::kSigned: return double(arg.integer);
    case FormatArg::kUnsigned: return double(arg.natural);
    default: return 0;
  }
}

// the value as the length modifier of the conversion reads it
long long signed_width(long long value, const std::string &length) {
  if (length == "hh") return static_cast<signed char>(value);
  if (length == "h") return static_cast<short>(value);
  if (length.empty()) return static_cast<int>(value);
  return value;
}

unsigned long long unsigned_width(unsigned long long value, const std::string &length) {
  if (length == "hh") return static_cast<unsigned char>(value);
  if (length == "h") return static_cast<unsigned short>(value);
  if (length.empty()) return static_cast<unsigned int>(value);
  return value;
}

template <typename T>
std::string print(const std::string &spec, T value) {
  const int size = std::snprintf(nullptr, 0, spec.c_str(), value);
  std::string out(size_t(size > 0 ? size : 0), '\0');
  std::snprintf(&out[0], out.size() + 1, spec.c_str(), value);
  return out;
}

}  // namespace

// ----------------------------------------------------------------------------
// Messages
// ----------------------------------------------------------------------------
std::string format_list(const char *pattern, const std::vector<FormatArg> &args) {
  std::string out;
  size_t next = 0;
  const FormatArg zero;
  auto take = [&]() -> const FormatArg & { return next < args.size() ? args[next++] : zero; };

  for (const char *p = pattern; *p; ++p) {
    if (*p != '%') {
      out += *p;
      continue;
    }
    if (p[1] == '%') {
      out += '%';
      ++p;
      continue;
    }

    // flags, width and precision are kept, the length is applied here
    std::string spec = "%";
    const char *q = p + 1;
    while (*q && std::strchr("-+ #0", *q)) spec += *q++;
    auto field = [&]() {
      if (*q == '*') {
        spec += std::to_string(static_cast<int>(as_signed(take())));
        ++q;
      }
      while (std::isdigit(static_cast<unsigned char>(*q))) spec += *q++;
    };
    field();
    if (*q == '.') {
      spec += *q++;
      field();
    }
    std::string length;
    while (*q && std::strchr("hlLzjtq", *q)) length += *q++;
    const char conversion = *q;
    if (!conversion) {
      out += p;
      break;
    }
    p = q;

    switch (conversion) {
      case 'd':
      case 'i': out += print(spec + "ll" + conversion, signed_width(as_signed(take()), length)); break;
      case 'u':
      case 'o':
      case 'x':
      case 'X': out += print(spec + "ll" + conversion, unsigned_width(as_unsigned(take()), length)); break;
      case 'c': out += print(spec + "c", static_cast<int>(as_signed(take()))); break;
      case 'f':
      case 'F':
      case 'e':
      case 'E':
      case 'g':
      case 'G':
      case 'a':
      case 'A': out += print(spec + conversion, as_real(take())); break;
      case 's': {
        const FormatArg &arg = take();
        out += print(spec + "s", arg.kind == FormatArg::kText && arg.text ? arg.text : "(not text)");
        break;
      }
      default:
        take();
        out += spec + length + conversion;
        break;
    }
  }
  return out;
}

// ----------------------------------------------------------------------------
// Streams
// ----------------------------------------------------------------------------
void number_frames(sir::CarrierParams &c, int frames, int modulation, int length, bool pilots) {
  for (int n = 0; n < frames; ++n) {
    sir::FrameSpec f;
    f.fields.modulation = modulation;
    f.fields.code = n & 7;
    f.fields.pilots = pilots;
    f.fields.length = length;
    f.fields.stream = n & 127;
    c.frames.push_back(f);
  }
  c.default_frame = c.frames.back();
  c.number_streams = true;
  c.frames.front().gap_before = kLeadIn;
}

sir::CarrierParams qpsk_stream(int frames, double rate, double frequency, double offset, double phase, uint64_t seed,
                               int length) {
  sir::CarrierParams c;
  c.symbol_rate = rate;
  c.frequency = frequency;
  c.rolloff = 3;
  c.freq_offset = offset * rate;
  c.phase = phase;
  c.seed = seed;
  number_frames(c, frames, sir::kQpsk, length);
  return c;
}

// ----------------------------------------------------------------------------
// Symbol positions and run lengths
// ----------------------------------------------------------------------------
long data_start(const sir::CarrierParams &c, int n) { return frame_start(c, n) + sir::kSofLen + sir::kHdrLen; }

uint64_t frame_clocks(const sir::CarrierParams &c, int n) {
  double symbols = 0;
  for (int k = 0; k < n; ++k) {
    const sir::FrameSpec &f = k < int(c.frames.size()) ? c.frames[k] : c.default_frame;
    symbols += f.gap_before + sir::frame_symbols(f.fields);
  }
  return uint64_t(symbols * sir::kSampleRate / c.symbol_rate);
}

uint64_t drain_clocks(double rate) { return 40000 + uint64_t(200 * sir::kSampleRate / rate); }

size_t finished_frames(sir::CarrierSource &source, double rate) {
  return finished(source, double(drain_clocks(rate)) / 2 * rate / sir::kSampleRate).size();
}

int frame_before(sir::CarrierSource &source, double rate, uint64_t clock) {
  int n = -1;
  for (const sir::FrameRecord &r : source.frames())
    if (symbol_clock(rate, double(r.first_symbol)) <= clock) n = r.index;
  return n;
}

// ----------------------------------------------------------------------------
// Sent and delivered frames
// ----------------------------------------------------------------------------
int frame_of(const std::vector<sir::FrameRecord> &sent, uint32_t header) {
  for (const sir::FrameRecord &r : sent)
    if (r.header == header) return r.index;
  return -1;
}

const OutFrame *delivered(const Scoreboard &board, int carrier, const sir::FrameRecord &sent) {
  for (const OutFrame &f : board.frames(carrier))
    if (f.closed && f.first.header == sent.header) return &f;
  return nullptr;
}

SentFrames sent_from(sir::CarrierSource &source, int first, double rate) {
  SentFrames out;
  const double margin = latency_symbols(rate);
  for (const sir::FrameRecord &r : source.frames()) {
    if (r.index < first) continue;
    out.frames.push_back(r);
    if (double(r.first_symbol + sir::frame_symbols(r.spec.fields)) + margin < source.symbol_time())
      out.finished = out.frames.size();
  }
  return out;
}

std::string stream_line(const Scoreboard &board, int carrier, const sir::CarrierSource &source) {
  std::string line;
  for (const OutFrame &f : board.frames(carrier))
    line += format(" %d@%llu(%zu%s%s%s%s%s)", frame_of(source.frames(), f.first.header),
                   (unsigned long long)f.first_cycle, f.beats.size(), f.closed ? "" : " open",
                   f.truncated ? " trunc" : "", f.slip ? " slip" : "", f.lock_lost ? " lostlock" : "",
                   f.eq_range ? " eqrange" : "");
  return line.empty() ? " none" : line;
}

// ----------------------------------------------------------------------------
// Checks on a scoreboard of their own
// ----------------------------------------------------------------------------
// The check's scoreboard takes the sink callback when it is made, so the
// callback of the bench's own scoreboard is put back at once.
CarrierResult check_delivered(Bench &bench, const Scoreboard &all, int carrier, const SentFrames &part,
                              CheckOptions options) {
  auto saved = bench.sink().on_beat;
  Scoreboard board(bench);
  bench.sink().on_beat = saved;
  for (const OutFrame &f : all.frames(carrier))
    for (const sir::FrameRecord &r : part.frames)
      if (f.closed && r.header == f.first.header) {
        for (const Beat &beat : f.beats) board.on_beat(beat);
        break;
      }
  options.required = part.finished;
  return board.check_carrier(carrier, part.frames, options);
}

FrameCheck check_alone(Bench &bench, int carrier, const sir::FrameRecord &sent, const OutFrame &frame, double esn0_db,
                       bool clean_flags) {
  FrameCheck check;
  auto saved = bench.sink().on_beat;
  Scoreboard alone(bench);
  bench.sink().on_beat = saved;
  for (const Beat &beat : frame.beats) alone.on_beat(beat);
  CheckOptions options = link_options(esn0_db, 1);
  options.required = 1;
  options.clean_flags = clean_flags;
  const int before = bench.errors();
  check.result = alone.check_carrier(carrier, {sent}, options);
  check.errors = bench.errors() - before;
  const sir::ExpectedFrame e = sir::predict(sent);
  if (e.bits) {
    const long per_symbol = sir::bits_per_symbol(e.fields.modulation);
    const long n = std::min<long>(long(frame.llrs.size()), long(e.bits->size()));
    for (long i = 0; i < n; ++i)
      if (sir::llr_bit(frame.llrs[i]) != (*e.bits)[i]) {
        if (check.first_wrong < 0) check.first_wrong = i / per_symbol;
        check.last_wrong = i / per_symbol;
      }
  }
  return check;
}

// ----------------------------------------------------------------------------
// Failures
// ----------------------------------------------------------------------------
void fail_on(const std::vector<std::string> &failures) {
  if (failures.empty()) return;
  for (const std::string &f : failures) std::printf("  failure: %s\n", f.c_str());
  throw TestFailure(std::to_string(failures.size()) + " failures, first: " + failures.front());
}

std::string case_result(const std::vector<std::string> &failures) {
  if (failures.empty()) return "pass";
  std::string text;
  for (const std::string &f : failures) text += f + "\n";
  return text;
}

void run_cases(const std::vector<std::string> &names, const std::vector<std::function<std::string()>> &jobs) {
  std::fflush(stdout);
  const std::vector<ChildResult> children = run_children(jobs);
  std::vector<std::string> failures;
  int passed = 0;
  for (size_t n = 0; n < children.size(); ++n) {
    std::printf("  -- run %zu, %s\n%s", n, names[n].c_str(), children[n].log.c_str());
    const std::string &result = children[n].result;
    if (result.rfind("FAIL ", 0) == 0) {
      failures.push_back(names[n] + ": " + result.substr(5));
      continue;
    }
    if (result == "pass" && children[n].ok) {
      ++passed;
      continue;
    }
    if (result.empty()) failures.push_back(names[n] + ": child run returned no result");
    size_t at = 0;
    while (at < result.size()) {
      size_t end = result.find('\n', at);
      if (end == std::string::npos) end = result.size();
      if (end > at) failures.push_back(names[n] + ": " + result.substr(at, end - at));
      at = end + 1;
    }
  }
  std::printf("  %d of %zu runs passed\n", passed, children.size());
  if (failures.empty()) return;
  for (const std::string &f : failures) std::printf("  failure: %s\n", f.c_str());
  throw TestFailure(format("%zu failures in %zu of %zu runs, first: ", failures.size(), children.size() - size_t(passed),
                           children.size()) +
                    failures.front());
}

// ----------------------------------------------------------------------------
// State changes
// ----------------------------------------------------------------------------
bool locked_state(uint32_t state) { return state == kFrameLock || state == kTrack || state == kHold; }

void StateLog::add(uint64_t clock, uint32_t state) {
  if (!states.empty() && states.back() == state) return;
  clocks.push_back(clock);
  states.push_back(state);
}

uint32_t StateLog::last() const { return states.empty() ? 8 : states.back(); }

bool StateLog::visited(uint32_t state, uint64_t from) const {
  for (size_t n = 0; n < states.size(); ++n)
    if (states[n] == state && clocks[n] >= from) return true;
  return false;
}

uint64_t StateLog::first(uint32_t state, uint64_t from) const {
  for (size_t n = 0; n < states.size(); ++n)
    if (states[n] == state && clocks[n] >= from) return clocks[n];
  return 0;
}

uint32_t StateLog::left_lock(uint64_t from) const {
  for (size_t n = 0; n < states.size(); ++n)
    if (clocks[n] >= from && !locked_state(states[n])) return states[n];
  return 8;
}

std::vector<uint32_t> StateLog::since(uint64_t from) const {
  std::vector<uint32_t> seen;
  for (size_t n = 0; n < states.size(); ++n)
    if (clocks[n] >= from || n + 1 == states.size() || clocks[n + 1] > from) seen.push_back(states[n]);
  return seen;
}

std::string StateLog::describe(uint64_t from) const {
  std::string line;
  for (size_t n = 0; n < states.size(); ++n)
    if (clocks[n] >= from || n + 1 == states.size() || clocks[n + 1] > from)
      line += format(" %s@%llu", state_name(states[n]), (unsigned long long)clocks[n]);
  return line;
}

void StateTrace::operator()(uint32_t state) {
  if (state != last) std::printf("  clock %llu: %s\n", (unsigned long long)bench.cycle(), state_name(state));
  last = state;
  if (!locked && (state == kFrameLock || state == kTrack)) locked = bench.cycle();
}

// ----------------------------------------------------------------------------
// Results of child runs as text
// ----------------------------------------------------------------------------
std::string result_text(const Bench &bench, const std::vector<std::string> &problems,
                        const std::vector<std::string> &records, const std::vector<Beat> &beats) {
  std::string text = std::to_string(bench.errors() + int(problems.size())) + "\t" +
                     (bench.errors() ? bench.first_error() : problems.empty() ? "" : problems.front()) + "\n";
  for (const std::string &r : records) text += r + "\n";
  for (const Beat &b : beats)
    text += format("B %d %llu %llx %x %d\n", b.dest, (unsigned long long)b.cycle, (unsigned long long)b.data, b.user,
                   int(b.last));
  return text;
}

std::string read_result(const ChildResult &child, const std::function<std::string(const std::string &)> &record,
                        std::vector<Beat> *beats, std::string *failure) {
  failure->clear();
  if (child.result.rfind("FAIL ", 0) == 0) return child.result.substr(5);
  const size_t tab = child.result.find('\t'), end = child.result.find('\n');
  if (tab == std::string::npos || end == std::string::npos) return "child run returned no result";
  if (std::atoi(child.result.substr(0, tab).c_str()) != 0)
    *failure = child.result.substr(0, tab) + " errors, first: " + child.result.substr(tab + 1, end - tab - 1);

  size_t at = end + 1;
  while (at < child.result.size()) {
    size_t next = child.result.find('\n', at);
    if (next == std::string::npos) next = child.result.size();
    const std::string line = child.result.substr(at, next - at);
    at = next + 1;
    if (line.rfind("B ", 0) != 0) {
      const std::string problem = record(line);
      if (!problem.empty()) return problem;
      continue;
    }
    Beat b;
    unsigned long long cycle = 0, data = 0;
    unsigned user = 0;
    int last = 0;
    if (std::sscanf(line.c_str(), "B %d %llu %llx %x %d", &b.dest, &cycle, &data, &user, &last) != 5)
      return "unparsed beat line from a child run";
    b.cycle = cycle;
    b.data = data;
    b.user = user;
    b.last = last != 0;
    beats->push_back(b);
  }
  if (!child.ok && failure->empty()) *failure = "child run failed";
  return "";
}

// ----------------------------------------------------------------------------
// Channel with a moving ray
// ----------------------------------------------------------------------------
namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kRayRate = 50e6;
constexpr double kRayFrequency = 31.25e6;
constexpr double kRayOffset = 0.001;       // share of the symbol rate
constexpr double kRayPositionStep = 0.25;  // symbols
constexpr double kRayRms = 500;            // LSB, the whole ray

// phase added to a source when it returns from its first absence
double return_phase(uint64_t seed) {
  std::mt19937_64 rng(seed * 104729 + 3);
  return std::uniform_real_distribution<double>(0, 2 * kPi)(rng);
}

// symbols at which source j of a segment comes on and the one it replaces goes off
double on_symbol(const RayMove &move, int segment, int j) {
  return double(move.start) + double(move.step) * (segment * kRaySources + j);
}

double off_symbol(const RayMove &move, int segment, int j) {
  return on_symbol(move, segment, j) + 0.5 * double(move.step);
}

}  // namespace

sir::CarrierParams ray_plan(int frames) { return qpsk_stream(frames, kRayRate, kRayFrequency, kRayOffset, 0, 1); }

sir::ChannelParams ray_channel(int frames, const RayMove &later, const RayMove &earlier, double ppm, uint64_t seed) {
  const double phase = 0.4 + 0.23 * double(seed % 11);
  sir::CarrierParams base = qpsk_stream(frames, kRayRate, kRayFrequency, kRayOffset, phase, seed);
  base.clock_ppm = ppm;
  const double jump = return_phase(seed);
  constexpr double kForever = 1.0;  // seconds, past every run

  // A source that comes on takes the return phase, so one that is on from
  // the start is given it ahead.
  sir::ChannelParams params;
  auto add = [&](double delay, double on, double off) {
    sir::CarrierParams c = base;
    c.timing_offset = delay;
    if (on < 0)
      c.phase = phase + jump;
    else
      c.absent.push_back({0, symbol_seconds(base, on)});
    if (off >= 0) c.absent.push_back({symbol_seconds(base, off), kForever});
    params.carriers.push_back(c);
  };
  const int last = kRayPositions - 1;
  for (int p = 0; p < kRayPositions; ++p)
    for (int j = 0; j < kRaySources; ++j) {
      const double on = p == 0 ? -1 : on_symbol(later, p - 1, j);
      const double off = p < last ? off_symbol(later, p, j) : off_symbol(earlier, 0, j);
      add(kRayPositionStep * p, on, off);
    }
  for (int p = last - 1; p >= 0; --p)
    for (int j = 0; j < kRaySources; ++j) {
      const int segment = last - 1 - p;
      add(kRayPositionStep * p, on_symbol(earlier, segment, j), p > 0 ? off_symbol(earlier, segment + 1, j) : -1);
    }

  // The noise and the level are set per source, as if the sources were
  // independent carriers. The whole ray adds kRaySources sources in amplitude.
  params.esn0_db = kRayEsN0 - 20 * std::log10(double(kRaySources));
  const double noise_factor = sir::kSampleRate / kRayRate / std::pow(10.0, params.esn0_db / 10);
  params.total_rms = kRayRms / kRaySources * std::sqrt(double(params.carriers.size()) + noise_factor);
  params.seed = seed + 1;
  return params;
}

// ----------------------------------------------------------------------------
// Lanes of a channel plan
// ----------------------------------------------------------------------------
sir::CarrierParams lane_carrier(const Lane &lane, uint64_t seed) {
  sir::CarrierParams c;
  c.symbol_rate = lane.rate;
  c.frequency = lane.frequency;
  c.rolloff = lane.rolloff;
  c.freq_offset = 0.001 * lane.rate;
  c.phase = 0.4 + 0.29 * double(seed % 11);
  c.seed = seed;
  return c;
}

}  // namespace tb
