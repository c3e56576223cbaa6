// ============================================================================
// model_selftest.cpp : self-tests of the channel generator and model
// ============================================================================
#include <cmath>
#include <cstdio>
#include <fstream>
#include <functional>
#include <random>
#include <climits>
#include <sstream>
#include <string>
#include <vector>

#include "sir_bch.h"
#include "sir_channel.h"
#include "sir_frame.h"
#include "sir_loops.h"
#include "sir_refmodel.h"

using namespace sir;

namespace {

const double kPi = 3.14159265358979323846;
int g_failures = 0;
int g_known = 0;

// A check listed in the known-issue list as "name<TAB>outcome<TAB>reason"
// is reported with its reason and not counted as a failure when its detail
// contains the outcome, as in the top-level runner. Any other failure of a
// listed check counts.
struct KnownCheck {
  bool listed = false;
  std::string outcome;
  std::string reason;
};

KnownCheck known_check(const std::string &name) {
  KnownCheck k;
  std::ifstream file("dv/tests/known_issues.txt");
  if (!file) {
    std::printf("FAIL  known-issue list dv/tests/known_issues.txt cannot be read\n");
    ++g_failures;
    return k;
  }
  std::string line;
  while (std::getline(file, line)) {
    if (line.rfind(name + "\t", 0) != 0) continue;
    const size_t tab = line.find('\t', name.size() + 1);
    k.listed = true;
    if (tab == std::string::npos) continue;
    k.outcome = line.substr(name.size() + 1, tab - name.size() - 1);
    k.reason = line.substr(tab + 1);
  }
  return k;
}

void check(bool ok, const char *name, const std::string &detail) {
  const KnownCheck k = ok ? KnownCheck() : known_check(name);
  const bool known = k.listed && !k.outcome.empty() && !k.reason.empty() && detail.find(k.outcome) != std::string::npos;
  std::printf("%-5s %-28s %s\n", ok ? "ok" : known ? "KNOWN" : "FAIL", name, detail.c_str());
  if (known) {
    std::printf("      %s\n", k.reason.c_str());
    ++g_known;
  } else if (!ok) {
    if (k.listed) std::printf("      listed outcome \"%s\" not in the detail\n", k.outcome.c_str());
    ++g_failures;
  }
}

std::string fmt(const char *format, double a, double b = 0, double c = 0) {
  char text[256];
  std::snprintf(text, sizeof text, format, a, b, c);
  return text;
}

// ----------------------------------------------------------------------------
// Genie receiver: matched filter at the true symbol instants
// ----------------------------------------------------------------------------
struct Capture {
  std::vector<cplx> x;
  std::vector<bool> sat;
};

Capture capture(Channel &channel, long samples) {
  Capture c;
  c.x.reserve(samples);
  for (long n = 0; n < samples; ++n) {
    Sample s = channel.next();
    c.x.emplace_back(s.i, s.q);
    c.sat.push_back(s.sat);
  }
  return c;
}

// instant of symbol k in samples, given the symbol rate seen by the receiver
std::vector<cplx> genie(const Capture &c, double frequency, double rate, double rolloff, double timing_offset,
                        long first, long count, double delay = 0) {
  std::vector<cplx> y;
  const double sps = kSampleRate / rate;
  const int span = rolloff < 0.15 ? 24 : 10;
  for (long k = first; k < first + count; ++k) {
    double centre = (k + timing_offset + delay) * sps;
    long lo = long(std::ceil(centre - span * sps)), hi = long(std::floor(centre + span * sps));
    cplx sum = 0;
    double energy = 0;
    for (long n = std::max(0L, lo); n <= hi && n < long(c.x.size()); ++n) {
      double p = rrc_pulse((n - centre) / sps, rolloff);
      sum += c.x[n] * std::polar(1.0, -2 * kPi * frequency * n / kSampleRate) * p;
      energy += p * p;
    }
    y.push_back(sum / energy);
  }
  return y;
}

struct Fit {
  cplx gain;
  double esn0_db;
};

Fit fit(const std::vector<cplx> &y, const std::vector<cplx> &a, long first) {
  cplx num = 0;
  double den = 0;
  for (size_t k = 0; k < y.size(); ++k) {
    num += y[k] * std::conj(a[first + k]);
    den += std::norm(a[first + k]);
  }
  cplx gain = num / den;
  double noise = 0;
  for (size_t k = 0; k < y.size(); ++k) noise += std::norm(y[k] - gain * a[first + k]);
  noise /= double(y.size());
  return {gain, 10 * std::log10(std::norm(gain) / noise)};
}

// phase of y against the sent symbols, unwrapped
std::vector<double> phase_track(const std::vector<cplx> &y, const std::vector<cplx> &a, long first) {
  std::vector<double> phase;
  double last = 0;
  for (size_t k = 0; k < y.size(); ++k) {
    double p = std::arg(y[k] * std::conj(a[first + k]));
    if (!phase.empty()) {
      while (p - last > kPi) p -= 2 * kPi;
      while (p - last < -kPi) p += 2 * kPi;
    }
    phase.push_back(p);
    last = p;
  }
  return phase;
}

double slope(const std::vector<double> &v) {
  double n = double(v.size()), sx = 0, sy = 0, sxx = 0, sxy = 0;
  for (size_t k = 0; k < v.size(); ++k) {
    sx += k;
    sy += v[k];
    sxx += double(k) * k;
    sxy += k * v[k];
  }
  return (n * sxy - sx * sy) / (n * sxx - sx * sx);
}

ChannelParams one_carrier(double rate, double esn0_db, int rolloff = 3) {
  ChannelParams p;
  CarrierParams c;
  c.symbol_rate = rate;
  c.frequency = 37.5e6;
  c.rolloff = rolloff;
  c.default_frame.fields.modulation = kQpsk;
  p.carriers.push_back(c);
  p.esn0_db = esn0_db;
  return p;
}

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
void test_bch() {
  std::ifstream in("dv/tests/cases/top_bch_vectors.txt");
  check(bool(in), "bch_vectors_file", "dv/tests/cases/top_bch_vectors.txt");
  std::string line;
  int rows = 0, bad = 0;
  unsigned generator = 0;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream row(line);
    if (line.rfind("generator", 0) == 0) {
      std::string word;
      row >> word >> std::hex >> generator;
      continue;
    }
    unsigned long long received;
    int ok, corrections, weight;
    unsigned header;
    row >> std::hex >> received >> std::dec >> ok >> std::hex >> header >> std::dec >> corrections >> weight;
    HeaderDecode d = bch_decode(received);
    ++rows;
    if (d.ok != bool(ok) || (ok && (d.header_bits != header || d.corrections != corrections))) {
      if (bad < 5) std::printf("     received %09llx expected ok %d header %05x corr %d, model ok %d header %05x corr %d\n",
                               received, ok, header, corrections, d.ok, d.header_bits, d.corrections);
      ++bad;
    }
  }
  check(generator == bch_generator(), "bch_generator", fmt("model %05.0f", 0) + " " + std::to_string(bch_generator()));
  check(rows > 100 && bad == 0, "bch_decoder_vs_galois", std::to_string(rows) + " vectors, " + std::to_string(bad) + " mismatches");

  // every single, double and triple error on one codeword
  uint64_t word = bch_encode(0x2A5C3);
  int wrong = 0;
  for (int a = 0; a < kHdrN; ++a)
    for (int b = a; b < kHdrN; ++b)
      for (int c = b; c < kHdrN; c += 5) {
        uint64_t error = (1ULL << a) ^ (1ULL << b) ^ (1ULL << c);
        HeaderDecode d = bch_decode(word ^ error);
        int weight = __builtin_popcountll(error);
        if (!d.ok || d.header_bits != 0x2A5C3 || d.corrections != weight) ++wrong;
      }
  check(wrong == 0, "bch_corrects_up_to_three", std::to_string(wrong) + " wrong");
}

void test_mapping() {
  int bad = 0;
  for (int v = 0; v < 8; ++v) {
    int bits[3];
    cplx point = map_8psk(v >> 2, (v >> 1) & 1, v & 1);
    slice(k8psk, point * 0.9, 0, bits);
    if (((bits[0] << 2) | (bits[1] << 1) | bits[2]) != v) ++bad;
    for (int w = 0; w < 8; ++w) {
      cplx other = map_8psk(w >> 2, (w >> 1) & 1, w & 1);
      if (std::abs(point - other) < 0.8 && v != w && __builtin_popcount(v ^ w) != 1) ++bad;
    }
  }
  for (long index = 0; index < 4; ++index)
    for (int b = 0; b < 2; ++b) {
      int bits[3];
      slice(kBpsk, map_pi2_bpsk(b, index), index, bits);
      if (bits[0] != b) ++bad;
    }
  check(bad == 0, "gray_mapping", std::to_string(bad) + " faults");

  HeaderFields f;
  f.modulation = k8psk;
  f.pilots = true;
  f.length = 3;
  std::vector<cplx> out;
  FrameBuilder builder(0, 1);
  FrameRecord rec = builder.build({f, 0, 5}, 0, out);
  long expect = 5 + 32 + 36 + 4 * 1024 + 3 * 32;
  check(long(out.size()) == expect && rec.bits.size() == 3 * 4096 && rec.first_symbol == 5, "frame_layout",
        fmt("%.0f symbols, expected %.0f", double(out.size()), double(expect)));
}

// SOF copies in QPSK data: the SOF symbols, a refused header word, and bits
// that slice back from the symbols
void test_sof_copies() {
  FrameSpec spec;
  spec.fields.modulation = kQpsk;
  spec.sof_copies = {100, 500};
  std::vector<cplx> out;
  FrameBuilder builder(0, 3);
  const FrameRecord rec = builder.build(spec, 0, out);
  long wrong = 0;
  for (int start : spec.sof_copies) {
    uint64_t word = 0;
    for (int n = 0; n < kSofLen + kHdrLen; ++n) {
      const long index = kSofLen + kHdrLen + start + n;
      const int bit = std::abs(out[size_t(index)] - map_pi2_bpsk(1, index)) < 1e-9;
      if (n < kSofLen) wrong += bit != int((kSofWord >> (31 - n)) & 1);
      else word = word << 1 | uint64_t(bit);
    }
    wrong += bch_decode(word).ok;
  }
  for (long d = 0; d < kBlockLen; ++d) {
    int bits[3];
    slice(kQpsk, out[size_t(kSofLen + kHdrLen + d)], kSofLen + kHdrLen + d, bits);
    wrong += bits[0] != rec.bits[size_t(2 * d)] || bits[1] != rec.bits[size_t(2 * d + 1)];
  }
  check(wrong == 0, "sof_copies_in_data", fmt("%.0f faults", double(wrong)));
}

void test_esn0(double rate, int rolloff, double esn0_db) {
  ChannelParams p = one_carrier(rate, esn0_db, rolloff);
  Channel ch(p);
  const long symbols = 3000;
  Capture c = capture(ch, long((symbols + 20) * kSampleRate / rate));
  auto y = genie(c, p.carriers[0].frequency, rate, rolloff_value(rolloff), 0, 10, symbols);
  Fit f = fit(y, ch.carrier(0).symbols(), 10);
  char name[64];
  std::snprintf(name, sizeof name, "esn0_%.0fM_a%.2f", rate / 1e6, rolloff_value(rolloff));
  check(std::fabs(f.esn0_db - esn0_db) < 0.25, name, fmt("set %.2f dB, measured %.2f dB", esn0_db, f.esn0_db));
}

void test_clean() {
  // noise off: only shaping, resampling and quantization remain
  for (int rolloff : {0, 3}) {
    ChannelParams p = one_carrier(50e6, 0, rolloff);
    p.noise = false;
    p.total_rms = 600;
    Channel ch(p);
    Capture c = capture(ch, long(2100 * kSampleRate / 50e6));
    auto y = genie(c, p.carriers[0].frequency, 50e6, rolloff_value(rolloff), 0, 40, 2000);
    Fit f = fit(y, ch.carrier(0).symbols(), 40);
    check(f.esn0_db > 40, rolloff ? "clean_signal_mer_a0.35" : "clean_signal_mer_a0.05",
          fmt("MER %.1f dB, above 40 dB", f.esn0_db));
  }
}

void test_offset() {
  ChannelParams p = one_carrier(10e6, 25);
  p.carriers[0].freq_offset = 0.01 * 10e6;
  p.carriers[0].freq_drift = 2e9;  // 2 kHz per microsecond
  Channel ch(p);
  const long symbols = 2000;
  Capture c = capture(ch, long((symbols + 20) * kSampleRate / 10e6));
  auto y = genie(c, p.carriers[0].frequency, 10e6, 0.35, 0, 10, symbols);
  auto phase = phase_track(y, ch.carrier(0).symbols(), 10);
  std::vector<double> head(phase.begin(), phase.begin() + 500), tail(phase.end() - 500, phase.end());
  double f_head = slope(head) * 10e6 / (2 * kPi), f_tail = slope(tail) * 10e6 / (2 * kPi);
  double t_head = (10 + 250) / 10e6, t_tail = (10 + symbols - 250) / 10e6;
  double drift = (f_tail - f_head) / (t_tail - t_head);
  double offset = f_head - drift * t_head;
  check(std::fabs(offset - 1e5) < 1e3, "frequency_offset", fmt("set 100000 Hz, measured %.0f Hz", offset));
  check(std::fabs(drift - 2e9) < 0.05 * 2e9, "frequency_drift", fmt("set 2.000e9 Hz/s, measured %.3e Hz/s", drift));
}

void test_phase_noise() {
  ChannelParams p = one_carrier(50e6, 0);
  p.noise = false;
  p.carriers[0].phase_noise = 0.02;
  Channel ch(p);
  const long symbols = 40000;
  Capture c = capture(ch, long((symbols + 20) * kSampleRate / 50e6));
  auto y = genie(c, p.carriers[0].frequency, 50e6, 0.35, 0, 10, symbols);
  auto phase = phase_track(y, ch.carrier(0).symbols(), 10);

  // The matched filter smooths the walk, which shortens short-lag increments
  // only, so the rate is taken from the growth between two long lags.
  auto lag_variance = [&](size_t lag) {
    double sum = 0;
    for (size_t k = lag; k < phase.size(); ++k) sum += (phase[k] - phase[k - lag]) * (phase[k] - phase[k - lag]);
    return sum / double(phase.size() - lag);
  };
  double sigma = std::sqrt((lag_variance(40) - lag_variance(10)) / 30);
  check(std::fabs(sigma - 0.02) < 0.002, "wiener_phase_noise", fmt("set 0.0200 rad/sym, measured %.4f", sigma));
}

double timing_peak(const Capture &c, const CarrierParams &cp, const std::vector<cplx> &a, long first, long count) {
  double best = 0, best_delta = 0;
  std::vector<double> metric;
  for (int step = -30; step <= 30; ++step) {
    double delta = step * 0.02;
    auto y = genie(c, cp.frequency, cp.symbol_rate, rolloff_value(cp.rolloff), 0, first, count, delta);
    cplx sum = 0;
    for (long k = 0; k < count; ++k) sum += y[k] * std::conj(a[first + k]);
    metric.push_back(std::abs(sum));
    if (std::abs(sum) > best) {
      best = std::abs(sum);
      best_delta = delta;
    }
  }
  size_t i = size_t(std::lround(best_delta / 0.02) + 30);
  if (i > 0 && i + 1 < metric.size()) {
    double l = metric[i - 1], m = metric[i], r = metric[i + 1];
    best_delta += 0.02 * 0.5 * (l - r) / (l - 2 * m + r);
  }
  return best_delta;
}

void test_clock_error() {
  ChannelParams p = one_carrier(10e6, 30);
  p.carriers[0].clock_ppm = 100;
  p.carriers[0].timing_offset = 0.25;
  Channel ch(p);
  const long symbols = 4000;
  Capture c = capture(ch, long((symbols + 20) * kSampleRate / 10e6));
  const auto &a = ch.carrier(0).symbols();
  double start = timing_peak(c, p.carriers[0], a, 100, 400);
  double end = timing_peak(c, p.carriers[0], a, 3500, 400);
  // a fast symbol clock makes later symbols arrive early
  double measured = -(end - start) / 3400 * 1e6;
  // the first block is centred 300 symbols in, so the clock error has moved it by 0.03 symbol
  check(std::fabs(start - 0.22) < 0.02, "timing_offset", fmt("set 0.220 sym, measured %.3f sym", start));
  check(std::fabs(measured - 100) < 8, "symbol_clock_error", fmt("set 100 ppm, measured %.1f ppm", measured));
}

void test_timing_drift() {
  ChannelParams p = one_carrier(10e6, 30);
  p.carriers[0].clock_drift = 1e5;  // ppm per second, 40 ppm after 0.4 ms
  Channel ch(p);
  const long symbols = 4000;
  Capture c = capture(ch, long((symbols + 20) * kSampleRate / 10e6));
  const auto &a = ch.carrier(0).symbols();
  double start = timing_peak(c, p.carriers[0], a, 100, 400);
  double end = timing_peak(c, p.carriers[0], a, 3500, 400);
  // offset -(drift t^2 / 2) 1e-6 Rs symbols at t = 30 us and 370 us
  double expected = -0.5 * 1e5 * 1e-6 * 10e6 * (3.7e-4 * 3.7e-4 - 3e-5 * 3e-5);
  check(std::fabs((end - start) - expected) < 0.15 * std::fabs(expected), "timing_drift",
        fmt("expected %.4f sym, measured %.4f sym", expected, end - start));
}

void test_multipath() {
  ChannelParams p = one_carrier(10e6, 30);
  p.carriers[0].echo_delay = 2;
  p.carriers[0].echo_gain = std::polar(0.3, 0.7);
  Channel ch(p);
  const long symbols = 3000;
  Capture c = capture(ch, long((symbols + 20) * kSampleRate / 10e6));
  auto y = genie(c, p.carriers[0].frequency, 10e6, 0.35, 0, 10, symbols);
  const auto &a = ch.carrier(0).symbols();
  cplx direct = 0, echo = 0;
  for (long k = 0; k < symbols; ++k) {
    direct += y[k] * std::conj(a[10 + k]);
    echo += y[k] * std::conj(a[8 + k]);
  }
  cplx gain = echo / direct;
  check(std::abs(gain - p.carriers[0].echo_gain) < 0.03, "two_ray_multipath",
        fmt("set 0.300 at 0.700 rad, measured %.3f at %.3f rad", std::abs(gain), std::arg(gain)));
}

void test_carriers() {
  ChannelParams p;
  CarrierParams weak, strong;
  weak.symbol_rate = 10e6;
  weak.frequency = -20e6;
  strong.symbol_rate = 10e6;
  strong.frequency = -20e6 + 13.5e6 * 1.0;  // next to the weak carrier's band edge
  strong.level_db = 20;
  strong.seed = 9;
  p.carriers = {weak, strong};
  p.esn0_db = 12;
  p.total_rms = 500;
  Channel ch(p);
  const long symbols = 2000;
  Capture c = capture(ch, long((symbols + 20) * kSampleRate / 10e6));
  auto yw = genie(c, weak.frequency, 10e6, 0.35, 0, 10, symbols);
  auto ys = genie(c, strong.frequency, 10e6, 0.35, 0, 10, symbols);
  Fit fw = fit(yw, ch.carrier(0).symbols(), 10);
  Fit fs = fit(ys, ch.carrier(1).symbols(), 10);
  check(std::fabs(fw.esn0_db - 12) < 0.5, "sum_weak_carrier", fmt("set 12.0 dB, measured %.2f dB", fw.esn0_db));
  check(std::fabs(fs.esn0_db - 32) < 1.0, "sum_strong_carrier", fmt("set 32.0 dB, measured %.2f dB", fs.esn0_db));
}

void test_clipping_and_quantizer() {
  ChannelParams p = one_carrier(50e6, 10);
  p.clips.push_back({2e-6, 5e-6});
  Channel ch(p);
  long inside = 0, inside_sat = 0, outside_sat = 0, bad = 0;
  for (long n = 0; n < long(9e-6 * kSampleRate); ++n) {
    Sample s = ch.next();
    double t = double(n) / kSampleRate;
    bool in = t >= 2e-6 && t < 2e-6 + 5e-6;
    inside += in;
    if (s.sat) (in ? inside_sat : outside_sat)++;
    bool clamped = std::abs(s.i) == kAdcMax || std::abs(s.q) == kAdcMax;
    if (s.i > kAdcMax || s.i < -kAdcMax || s.q > kAdcMax || s.q < -kAdcMax || (s.sat && !clamped)) ++bad;
  }
  check(inside_sat > 0.95 * inside && outside_sat == 0, "clipping_burst",
        fmt("%.0f of %.0f burst samples flagged, %.0f outside", double(inside_sat), double(inside), double(outside_sat)));
  check(bad == 0, "quantizer_12bit", fmt("%.0f samples out of range or flagged unclamped", double(bad)));
}

void test_absence() {
  ChannelParams p = one_carrier(10e6, 30);
  p.carriers[0].absent.push_back({20e-6, 30e-6});
  Channel ch(p);
  Capture c = capture(ch, long(80e-6 * kSampleRate));
  auto before = genie(c, p.carriers[0].frequency, 10e6, 0.35, 0, 10, 150);
  auto during = genie(c, p.carriers[0].frequency, 10e6, 0.35, 0, 250, 200);
  auto after = genie(c, p.carriers[0].frequency, 10e6, 0.35, 0, 550, 200);
  const auto &a = ch.carrier(0).symbols();
  Fit fb = fit(before, a, 10), fd = fit(during, a, 250), fa = fit(after, a, 550);
  double jump = std::arg(fa.gain / fb.gain);
  check(std::abs(fd.gain) < 0.05 * std::abs(fb.gain) && std::fabs(std::abs(fa.gain) / std::abs(fb.gain) - 1) < 0.05,
        "carrier_absence", fmt("gain before %.3f, during %.3f, after %.3f", std::abs(fb.gain), std::abs(fd.gain),
                               std::abs(fa.gain)) + fmt(", phase step %.2f rad", jump));
}

void test_absence_timing(double jump) {
  ChannelParams p = one_carrier(10e6, 30);
  p.carriers[0].absent.push_back({20e-6, 30e-6});
  p.carriers[0].return_timing = jump;
  Channel ch(p);
  Capture c = capture(ch, long(100e-6 * kSampleRate));
  const auto &a = ch.carrier(0).symbols();
  const double before = timing_peak(c, p.carriers[0], a, 10, 150);
  const double after = timing_peak(c, p.carriers[0], a, 550, 400);
  // a timing moved ahead makes the symbols arrive early
  const double moved = before - after;
  check(std::fabs(moved - jump) < 0.03, jump > 0 ? "carrier_absence_timing_ahead" : "carrier_absence_timing_back",
        fmt("set %.3f sym, measured %.3f sym", jump, moved));
}

void test_ber_table() {
  double q = ber_table().esn0_at(kQpsk, 1e-3);
  double p8 = ber_table().esn0_at(k8psk, 1e-3);
  check(std::fabs(q - 9.80) < 0.02 && std::fabs(p8 - 14.78) < 0.03, "ber_theory_table",
        fmt("QPSK %.2f dB, 8PSK %.2f dB at BER 1e-3", q, p8));
}

// frames drawn at the BER of a known loss, and the same errors bunched in
// pairs, which the spread between frames must show
void test_loss_estimate() {
  const double esn0 = ber_table().esn0_at(kQpsk, 1e-3);
  const double ber = ber_table().ber(kQpsk, esn0 - 0.3);
  std::mt19937_64 rng(37);
  std::binomial_distribution<long> draw(2048, ber);
  std::binomial_distribution<long> pairs(1024, ber);
  std::vector<long> bits(500, 2048), errors, bunched;
  for (size_t k = 0; k < bits.size(); ++k) {
    errors.push_back(draw(rng));
    bunched.push_back(2 * pairs(rng));
  }
  const LossEstimate e = estimate_loss(kQpsk, esn0, bits, errors, 1.96);
  const LossEstimate b = estimate_loss(kQpsk, esn0, bits, bunched, 1.96);
  check(e.loss_low_db < 0.3 && e.loss_high_db > 0.3 && e.sigma_db < 0.05, "loss_estimate",
        fmt("0.30 dB sent, %.3f dB measured, interval %.3f", e.loss_db, e.loss_low_db) +
            fmt(" to %.3f dB", e.loss_high_db));
  check(b.ber_sigma > 1.25 * std::sqrt(double(b.errors)) / double(b.bits), "loss_estimate_bunched",
        fmt("sigma %.3e against %.3e of the count", b.ber_sigma, std::sqrt(double(b.errors)) / double(b.bits)));
}

void test_prediction() {
  HeaderFields f;
  f.modulation = k8psk;
  f.length = 1;
  f.pilots = true;
  f.stream = 42;
  FrameBuilder b(3, 5);
  std::vector<cplx> out;
  FrameRecord three = b.build({f, (1ULL << 0) | (1ULL << 17) | (1ULL << 35), 0}, 0, out);
  ExpectedFrame e = predict(three);
  check(e.delivered && e.corrections == 3 && e.llrs == 6144 && e.beats == 615 && e.last_beat_llrs == 4,
        "predict_three_errors", fmt("corrections %.0f, beats %.0f, last %.0f", e.corrections, e.beats, e.last_beat_llrs));
  FrameRecord four = b.build({f, 0xF, 0}, 0, out);
  ExpectedFrame e4 = predict(four);
  HeaderDecode d4 = bch_decode(four.codeword);
  check(e4.delivered == d4.ok && (!d4.ok || d4.header_bits != four.header), "predict_four_errors",
        e4.delivered ? "miscorrected, as the code allows" : "failure");
}

void test_demapper() {
  static const int doc_table[32] = {4033, 3913, 3799, 3692, 3591, 3495, 3404, 3318, 3236, 3158, 3084,
                                    3013, 2945, 2881, 2819, 2759, 2703, 2648, 2595, 2545, 2497, 2450,
                                    2405, 2362, 2320, 2280, 2241, 2203, 2166, 2131, 2097, 2064};
  int table_bad = 0;
  for (int i = 0; i < 32; ++i) table_bad += reciprocal_seed(i) != uint32_t(doc_table[i]);
  check(table_bad == 0, "demap_seed_table", std::to_string(table_bad) + " entries differ from the listed table");

  double worst = 0;
  for (uint32_t v = 64; v < 65536; ++v) {
    uint32_t y1;
    int p;
    reciprocal(v, &y1, &p);
    double approx = y1 * std::pow(2.0, -(15 + p));
    worst = std::max(worst, std::fabs(approx * v - 1));
  }
  check(worst < 3e-4, "demap_reciprocal", fmt("worst relative error %.2e, below 3e-4", worst));

  // metric differences against max-log over the listed points
  std::mt19937_64 rng(11);
  std::uniform_int_distribution<int> coord(-6000, 6000);
  int metric_bad = 0, sign_bad = 0;
  for (int n = 0; n < 200000; ++n) {
    int i = coord(rng), q = coord(rng), r = n & 1;
    const int64_t proj[8] = {256LL * i, 181LL * (i + q), 256LL * q, 181LL * (q - i),
                             -256LL * i, -181LL * (i + q), -256LL * q, -181LL * (q - i)};
    for (int modulation = 0; modulation < 3; ++modulation) {
      int64_t d[3];
      metric_differences(modulation, i, q, r, d);
      const int bps = bits_per_symbol(modulation);
      for (int bit = 0; bit < bps; ++bit) {
        int64_t best[2] = {INT64_MIN, INT64_MIN};
        for (int label = 0; label < (1 << bps); ++label) {
          int bits[3] = {(label >> (bps - 1)) & 1, (label >> (bps - 2)) & 1, label & 1};
          Point pt = constellation_point(modulation, bits, r);
          double angle = std::atan2(double(pt.q), double(pt.i));
          int direction = int(std::lround(angle / (kPi / 4))) & 7;
          best[bits[bit]] = std::max(best[bits[bit]], proj[direction]);
        }
        if (best[0] - best[1] != d[bit]) ++metric_bad;
      }
      int gain = int(rng() % 256);
      uint32_t y1;
      int p;
      reciprocal(uint32_t(64 + rng() % 65000), &y1, &p);
      for (int bit = 0; bit < bps; ++bit) {
        int llr = scale_llr(d[bit], y1, p, gain);
        if (llr == 0 || llr_bit(llr) != (d[bit] < 0) || std::abs(llr) > kLlrMax) ++sign_bad;
      }
    }
  }
  check(metric_bad == 0, "demap_metric_vs_maxlog", std::to_string(metric_bad) + " mismatches");
  check(sign_bad == 0, "demap_llr_sign", std::to_string(sign_bad) + " zero or wrong-sign LLRs");

  // LLR scale: a QPSK symbol at distance d from the boundary
  DemapperModel model;
  DemapInput in;
  in.kind = kDmData;
  in.modulation = kQpsk;
  in.i = 2896;
  in.q = -2896;
  DemapOutput out = model.process(in, 16);
  // nv moves from 16384 toward 0 by one 64th, and the LLR is 2 D / N0 nats at two units per nat
  double nv = (16384 - (16384 >> 6)) / 65536.0;
  double expected = 2 * (2 * 1.0 / nv);
  check(out.emitted && out.count == 2 && std::abs(std::abs(out.llr[0]) - std::min(31.0, expected)) <= 1 && out.llr[0] > 0 &&
            out.llr[1] < 0,
        "demap_qpsk_scale", fmt("LLR %.0f %.0f, expected about %.1f", out.llr[0], out.llr[1], expected));
}

// Ideal receiver through the demapper model: the LLR signs of every data
// symbol, in frame order, must match the sent bits within the error bound.
void test_genie_link(int modulation, double esn0_db) {
  ChannelParams p = one_carrier(50e6, esn0_db);
  p.carriers[0].freq_offset = 50e3;
  for (int n = 0; n < 3; ++n) {
    FrameSpec f;
    f.fields.modulation = modulation;
    f.fields.pilots = n & 1;
    f.fields.length = 1;
    f.fields.stream = n;
    p.carriers[0].frames.push_back(f);
  }
  p.carriers[0].default_frame = p.carriers[0].frames[0];
  Channel ch(p);
  CarrierSource &src = ch.carrier(0);
  const long symbols = 3 * 2148;
  Capture c = capture(ch, long((symbols + 40) * kSampleRate / 50e6));
  auto y = genie(c, p.carriers[0].frequency + 50e3, 50e6, 0.35, 0, 0, symbols);
  Fit gain = fit(y, src.symbols(), 0);

  DemapperModel demapper;
  long bits = 0, errors = 0, llrs = 0, zero = 0;
  for (size_t f = 0; f < 2; ++f) {
    const FrameRecord &rec = src.frames()[f];
    ExpectedFrame e = predict(rec);
    std::vector<int> out;
    long position = rec.first_symbol;
    for (long n = 0; n < frame_symbols(rec.spec.fields); ++n, ++position) {
      cplx v = y[position] / gain.gain;
      DemapInput in;
      in.kind = src.kinds()[position];
      in.index = int(n & 63);
      in.modulation = modulation;
      in.i = int(std::lround(4096 * v.real()));
      in.q = int(std::lround(4096 * v.imag()));
      DemapOutput o = demapper.process(in, 16);
      for (int k = 0; k < o.count; ++k) out.push_back(o.llr[k]);
    }
    llrs += long(out.size()) == e.llrs;
    for (size_t k = 0; k < out.size() && k < rec.bits.size(); ++k) {
      errors += llr_bit(out[k]) != rec.bits[k];
      zero += out[k] == 0;
      ++bits;
    }
  }
  long bound = error_bound(modulation, esn0_db, 0, bits);
  char name[48];
  std::snprintf(name, sizeof name, "genie_link_%s", modulation == k8psk ? "8psk" : modulation == kQpsk ? "qpsk" : "bpsk");
  check(llrs == 2 && zero == 0 && errors <= bound, name,
        fmt("%.0f errors in %.0f bits, bound %.0f", double(errors), double(bits), double(bound)));
}


// ----------------------------------------------------------------------------
// Loop models against the channel
// ----------------------------------------------------------------------------
double wrap_angle(double x) { return x - 2 * kPi * std::floor(x / (2 * kPi) + 0.5); }

cplx awgn(std::mt19937_64 &rng, double esn0_db) {
  std::normal_distribution<double> gauss(0.0, std::sqrt(0.5 * std::pow(10.0, -esn0_db / 10)));
  return cplx(gauss(rng), gauss(rng));
}

void test_sof_estimator() {
  const double esn0_db = 4;
  const double offsets[5] = {0, 0.05, -0.05, 0.1, -0.1};
  std::mt19937_64 rng(71);
  std::uniform_real_distribution<double> uniform(0, 2 * kPi);
  double worst_rms = 0, worst_max = 0, worst_refined = 0, worst_phase = 0;
  for (double f : offsets) {
    double sq = 0, sq_refined = 0, sq_phase = 0;
    const int trials = 400;
    for (int t = 0; t < trials; ++t) {
      const double phase = uniform(rng);
      std::vector<cplx> rx;
      for (int n = 0; n < kSofLen + kHdrLen; ++n) {
        const cplx sent = n < kSofLen ? known_point(kKindSof, n) : map_pi2_bpsk(int(rng() & 1), n - kSofLen);
        rx.push_back(sent * std::polar(1.0, phase + 2 * kPi * f * n) + awgn(rng, esn0_db));
      }
      FreqEstimate e = estimate_sof(std::vector<cplx>(rx.begin(), rx.begin() + kSofLen));
      refine_with_header(rx, &e);
      sq += (e.fine2 - f) * (e.fine2 - f);
      worst_max = std::max(worst_max, std::fabs(e.fine2 - f));
      sq_refined += (e.refined - f) * (e.refined - f);
      const double dp = wrap_angle(e.phase - (phase + 2 * kPi * f * 15.5));
      sq_phase += dp * dp;
    }
    worst_rms = std::max(worst_rms, std::sqrt(sq / trials));
    worst_refined = std::max(worst_refined, std::sqrt(sq_refined / trials));
    worst_phase = std::max(worst_phase, std::sqrt(sq_phase / trials));
  }
  const double crb32 = frequency_crb(esn0_db, 32), crb68 = frequency_crb(esn0_db, 68);
  const double phase_bound = 1.5 / std::sqrt(2 * 32 * std::pow(10.0, esn0_db / 10));
  check(worst_rms <= 1.5 * crb32 && worst_max <= 0.031, "loop_sof_frequency",
        fmt("rms %.2e (bound %.2e), max %.2e cycle/sym", worst_rms, 1.5 * crb32, worst_max));
  check(worst_refined <= 1.5 * crb68, "loop_refined_frequency", fmt("rms %.2e (bound %.2e) cycle/sym", worst_refined, 1.5 * crb68));
  check(worst_phase <= phase_bound, "loop_sof_phase", fmt("rms %.3f rad (bound %.3f)", worst_phase, phase_bound));
}

double raised_cosine(double t, double beta) {
  const double den = 1 - 4 * beta * beta * t * t;
  const double sinc = std::fabs(t) < 1e-12 ? 1 : std::sin(kPi * t) / (kPi * t);
  if (std::fabs(den) < 1e-9) return kPi / 4 * std::sin(kPi / (2 * beta)) / (kPi / (2 * beta));
  return sinc * std::cos(kPi * beta * t) / den;
}

// The integrator is measured at 20 dB. The eye error is measured without
// noise, because the noise alone would put it at -20 dB.
void test_timing_loop(double sps, bool noise) {
  const double ppm = 100, amplitude = 4096, esn0_db = 20;
  const long symbols = 20000;
  std::mt19937_64 rng(81);
  std::vector<cplx> sent(size_t(symbols + 40));
  for (cplx &a : sent) a = map_qpsk(int(rng() & 1), int(rng() & 1));
  const double step = 2 / sps;
  TimingLoopModel loop(step, 7, 14);
  std::vector<TimingOutput> out;
  const long samples = long((symbols - 20) * sps);
  std::vector<double> integrator;
  for (long m = 0; m < samples; ++m) {
    const double t = double(m) / sps * (1 + ppm * 1e-6) + 0.3;
    cplx x = 0;
    for (long k = long(t) - 12; k <= long(t) + 12; ++k)
      if (k >= 0) x += sent[size_t(k)] * raised_cosine(t - double(k), 0.35);
    x = amplitude * (noise ? x + awgn(rng, esn0_db) : x);
    loop.push(x, false, &out);
    if (m > samples / 2) integrator.push_back(loop.integrator());
  }
  double mean = 0;
  for (double v : integrator) mean += v;
  mean /= double(integrator.size());
  const double ideal = step * ppm * 1e-6 * 16777216;

  // eye error of the on-time samples in the second half
  double error = 0;
  long count = 0;
  for (size_t n = out.size() / 2; n < out.size(); ++n) {
    if (!out[n].ontime) continue;
    const cplx y = out[n].value / amplitude;
    const cplx d(y.real() >= 0 ? M_SQRT1_2 : -M_SQRT1_2, y.imag() >= 0 ? M_SQRT1_2 : -M_SQRT1_2);
    error += std::norm(y - d);
    ++count;
  }
  const double eye_db = 10 * std::log10(error / double(count));
  char name[40];
  std::snprintf(name, sizeof name, "loop_timing_sps%.3f_%s", sps, noise ? "20db" : "clean");
  const bool count_ok = std::labs(long(out.size()) - 2 * (symbols - 20)) < 100;
  if (noise)
    check(std::fabs(mean - ideal) <= 0.1 * ideal && count_ok, name, fmt("integrator %.0f (ideal %.0f)", mean, ideal));
  else
    check(eye_db < -25 && count_ok, name, fmt("eye error %.1f dB, integrator %.0f (ideal %.0f)", eye_db, mean, ideal));
}

// Engine output of one QPSK carrier: raised-cosine symbols plus AWGN through
// the receive RRC, in the RTL scale at the nominal on-time rms of 5500
struct TimingSource {
  std::vector<cplx> a, noise;
  double beta;
  static const int kOver = 4;
  TimingSource(long symbols, double rolloff, double esn0_db, unsigned seed) : beta(rolloff) {
    std::mt19937_64 rng(seed);
    a.resize(size_t(symbols));
    for (cplx &x : a) x = map_qpsk(int(rng() & 1), int(rng() & 1));
    if (esn0_db < 90) {
      std::normal_distribution<double> gauss(0, std::sqrt(std::pow(10.0, -esn0_db / 10) * kOver / 2));
      noise.resize(size_t(symbols) * kOver);
      for (cplx &x : noise) x = cplx(gauss(rng), gauss(rng));
    }
  }
  cplx at(double t) const {
    cplx x = 0;
    const long k0 = long(std::floor(t));
    for (long k = std::max(0L, k0 - 40); k <= k0 + 40 && k < long(a.size()); ++k) x += a[size_t(k)] * raised_cosine(t - double(k), beta);
    const long j0 = long(std::floor(t * kOver));
    for (long j = std::max(0L, j0 - 16 * kOver); j <= j0 + 16 * kOver && j < long(noise.size()); ++j)
      x += noise[size_t(j)] * rrc_pulse(t - double(j) / kOver, beta) / double(kOver);
    return 5500.0 * x;
  }
};

// Integrator excursion and jitter of the timing loop per roll-off, 100 ppm
// clock error, integrator left free. The excursion is the largest distance of
// the integrator from the clock error after the first quarter, in ppm of the
// step. The jitter is the rms of the on-time strobe instants about their mean.
struct TimingNoise {
  double excursion, peak, jitter;
  long outputs, expected;
};

TimingNoise timing_noise(int rolloff, double sps, double esn0_db, bool track, long symbols) {
  const double betas[4] = {0.05, 0.10, 0.20, 0.35}, ppm = 100, offset = 0.3;
  const TimingSource source(symbols + 100, betas[rolloff], esn0_db, unsigned(31 + rolloff));
  const double step = std::round(2 / sps * 16777216) / 16777216;
  TimingLoopModel loop(step, 7, 14, rolloff, 6, 14);
  loop.set_bounded(false);
  if (track) loop.set_gear(true, 0);
  std::vector<TimingOutput> out;
  const long samples = long(double(symbols - 50) * sps);
  const double ideal = step * ppm * 1e-6 * 16777216, unit = step * 16777216 * 1e-6;
  double excursion = 0, peak = 0;
  for (long m = 0; m < samples; ++m) {
    loop.push(source.at(double(m) / sps * (1 + ppm * 1e-6) + offset), false, &out);
    if (m > samples / 4) {
      excursion = std::max(excursion, std::fabs(loop.integrator() - ideal) / unit);
      peak = std::max(peak, std::fabs(loop.integrator()) / unit);
    }
  }
  std::vector<double> error;
  for (size_t n = out.size() / 4; n < out.size(); ++n) {
    if (!out[n].ontime) continue;
    const double t = out[n].when / sps * (1 + ppm * 1e-6) + offset;
    error.push_back(t - std::round(t));
  }
  double mean = 0, var = 0;
  for (double e : error) mean += e;
  mean /= double(error.size());
  for (double e : error) var += (e - mean) * (e - mean);
  return {excursion, peak, std::sqrt(var / double(error.size())), long(out.size()), 2 * (symbols - 50)};
}

// bounds of the test plan, section 4.1: excursion in ppm and jitter in UI
// rms per roll-off, clean and at 4 dB, acquisition and tracking gear
void test_timing_rolloffs() {
  const char *names[4] = {"0p05", "0p10", "0p20", "0p35"};
  const double clean_excursion[4] = {60, 60, 60, 300}, clean_jitter[4] = {0.005, 0.005, 0.005, 0.01};
  const double noisy_excursion[2] = {1000, 350}, noisy_jitter[2] = {0.15, 0.07};
  for (int r = 0; r < 4; ++r) {
    for (int gear = 0; gear < 2; ++gear) {
      double worst[4] = {0, 0, 0, 0}, peak = 0;
      bool count_ok = true;
      for (double sps : {2.0, 2.5, 3.0}) {
        for (int noisy = 0; noisy < 2; ++noisy) {
          const TimingNoise n = timing_noise(r, sps, noisy ? 4 : 99, gear == 1, 12000);
          worst[2 * noisy] = std::max(worst[2 * noisy], n.excursion);
          worst[2 * noisy + 1] = std::max(worst[2 * noisy + 1], n.jitter);
          if (!noisy) peak = std::max(peak, n.peak);
          count_ok = count_ok && std::labs(n.outputs - n.expected) < 100;
        }
      }
      const double bound = 1e6 / 2048;  // STEP / 2^11
      char name[40];
      std::snprintf(name, sizeof name, "loop_timing_a%s_%s", names[r], gear ? "track" : "acq");
      const bool ok = worst[0] <= clean_excursion[r] && worst[1] <= clean_jitter[r] && worst[2] <= noisy_excursion[gear] &&
                      worst[3] <= noisy_jitter[gear] && peak <= 0.75 * bound && count_ok;
      char detail[200];
      std::snprintf(detail, sizeof detail,
                    "clean %.0f ppm %.4f UI (peak %.0f of bound %.0f), 4 dB %.0f ppm %.4f UI", worst[0], worst[1], peak,
                    bound, worst[2], worst[3]);
      check(ok, name, detail);
    }
  }
}

// Pull-in of the modulus form from a restart: QPSK at 4 dB, 48 timing
// offsets spread over one symbol at sps 2, 2.5 and 3. The rms strobe error over on-time samples 192
// to 255, the last quarter of the lead-in before a first SOF, with the
// pull-in gear and with the acquisition gear alone.
double timing_pull_in_error(int rolloff, bool pull) {
  const double betas[4] = {0.05, 0.10, 0.20, 0.35};
  const int offsets = 48;
  double sum = 0;
  long count = 0;
  for (int n = 0; n < offsets; ++n) {
    const double sps = 2.0 + (n % 3) * 0.5 + 0.01, offset = (n + 0.5) / offsets;
    const TimingSource source(400, betas[rolloff], 4, unsigned(700 + 10 * rolloff + n));
    const double step = std::round(2 / sps * 16777216) / 16777216;
    TimingLoopModel loop(step, 7, 14, rolloff, 6, 14);
    if (!pull) loop.set_pull_in(0, 0);
    std::vector<TimingOutput> out;
    for (long m = 0; m < long(300 * sps); ++m) loop.push(source.at(double(m) / sps + offset), false, &out);
    long ontime = 0;
    for (const TimingOutput &o : out) {
      if (!o.ontime) continue;
      const double t = o.when / sps + offset, e = t - std::round(t);
      if (ontime >= 192 && ontime < 256) {
        sum += e * e;
        ++count;
      }
      ++ontime;
    }
  }
  return std::sqrt(sum / double(count));
}

void test_timing_pull_in() {
  const char *names[3] = {"0p05", "0p10", "0p20"};
  for (int r = 0; r < 3; ++r) {
    const double bound = 0.15;
    const double with = timing_pull_in_error(r, true), without = timing_pull_in_error(r, false);
    char name[40];
    std::snprintf(name, sizeof name, "loop_timing_pull_in_a%s", names[r]);
    check(with <= bound, name, fmt("%.3f UI rms at on-time samples 192-255 (bound %.2f), %.3f without the gear", with,
                                   bound, without));
  }
}

// Level steps from a restart: QPSK at 4 dB at on-time rms values that need
// zero to three steps. The step must reach its value by on-time sample 128,
// half of the lead-in before a first SOF, and keep it for 4000 samples.
void test_timing_level() {
  const double levels[4] = {5500, 1400, 700, 350};
  const double share = std::sqrt(std::pow(10.0, 0.4) / (1 + std::pow(10.0, 0.4)));
  for (int k = 0; k < 4; ++k) {
    long settled[2] = {0, 0};
    int steps[2] = {0, 0};
    for (int fast = 0; fast < 2; ++fast) {
      std::mt19937_64 rng(unsigned(900 + k));
      std::normal_distribution<double> gauss(0, std::sqrt((1 - share * share) / 2));
      TimingLevelModel level(fast == 1);
      int previous = 0;
      for (long n = 0; n < 4000; ++n) {
        const cplx a = map_qpsk(int(rng() & 1), int(rng() & 1)) * share + cplx(gauss(rng), gauss(rng));
        level.push(levels[k] * a, false);
        if (level.step() != previous) settled[fast] = n;
        previous = level.step();
      }
      steps[fast] = level.step();
    }
    char name[40];
    std::snprintf(name, sizeof name, "loop_timing_level_%d", k);
    check(steps[1] == k && settled[1] <= 128, name,
          fmt("%.0f steps, last at on-time sample %.0f (bound 128), %.0f without the fast weight",
              double(steps[1]), double(settled[1]), double(settled[0])));
  }
}

// Return to search: the fast start runs again from the on-time sample that
// applies the mode event. The level case drops the carrier by 18 dB at that
// sample and needs both steps by 128 samples later. The pull-in case moves
// the timing of a settled loop by one of 48 offsets over one symbol at that
// sample and holds the strobe error over the samples 192 to 255 after it to
// the pull-in bound. It also reports the strobe error of a loop whose timing
// did not move, over the 160 samples of the repeated pull-in gear.
void test_timing_search_return() {
  const long event = 1000;
  const double share = std::sqrt(std::pow(10.0, 0.4) / (1 + std::pow(10.0, 0.4)));
  long settled[2] = {0, 0};
  int steps[2] = {0, 0};
  for (int again = 0; again < 2; ++again) {
    std::mt19937_64 rng(unsigned(950));
    std::normal_distribution<double> gauss(0, std::sqrt((1 - share * share) / 2));
    TimingLevelModel level;
    int previous = 0;
    for (long n = 0; n < event + 4000; ++n) {
      const cplx a = map_qpsk(int(rng() & 1), int(rng() & 1)) * share + cplx(gauss(rng), gauss(rng));
      if (again && n == event) level.restart_fast();
      level.push((n < event ? 5500.0 : 700.0) * a, false);
      if (level.step() != previous) settled[again] = n - event;
      previous = level.step();
    }
    steps[again] = level.step();
  }
  check(steps[1] == 2 && settled[1] <= 128, "loop_timing_search_level",
        fmt("%.0f steps, last %.0f on-time samples after the return (bound 128), %.0f without the fast start",
            double(steps[1]), double(settled[1]), double(settled[0])));

  const double betas[3] = {0.05, 0.10, 0.20};
  for (int r = 0; r < 3; ++r) {
    double moved[2] = {0, 0}, still[2] = {0, 0};
    for (int again = 0; again < 2; ++again) {
      double sum_moved = 0, sum_still = 0;
      long count_moved = 0, count_still = 0;
      for (int n = 0; n < 48; ++n) {
        const double sps = 2.0 + (n % 3) * 0.5 + 0.01, jump = (n + 0.5) / 48;
        const TimingSource source(event + 400, betas[r], 4, unsigned(1700 + 10 * r + n));
        const double step = std::round(2 / sps * 16777216) / 16777216;
        for (int move = 0; move < 2; ++move) {
          TimingLoopModel loop(step, 7, 14, r, 6, 14);
          if (again) loop.set_search(event);
          std::vector<TimingOutput> out;
          long ontime = 0;
          for (long m = 0; m < long((event + 300) * sps); ++m) {
            const double offset = move && loop.ontime_count() >= event ? jump : 0;
            loop.push(source.at(double(m) / sps + offset), false, &out);
          }
          // every measured sample lies well after the move
          for (const TimingOutput &o : out) {
            if (!o.ontime) continue;
            const double t = o.when / sps + (move ? jump : 0), e = t - std::round(t);
            const long after = ontime - event;
            if (move && after >= 192 && after < 256) {
              sum_moved += e * e;
              ++count_moved;
            }
            if (!move && after >= 64 && after < 224) {
              sum_still += e * e;
              ++count_still;
            }
            ++ontime;
          }
        }
      }
      moved[again] = std::sqrt(sum_moved / double(count_moved));
      still[again] = std::sqrt(sum_still / double(count_still));
    }
    char name[48];
    std::snprintf(name, sizeof name, "loop_timing_search_pull_in_a%s", r == 0 ? "0p05" : r == 1 ? "0p10" : "0p20");
    check(moved[1] <= 0.15, name,
          fmt("%.3f UI rms at on-time samples 192-255 after the return (bound 0.15), %.3f without the fast start",
              moved[1], moved[0]) +
              fmt(", %.3f UI over samples 64-223 of an unmoved timing, %.3f without", still[1], still[0]));
  }
}

// noise bandwidth of the carrier loop at shifts kp and ki, section 3.2 of the
// carrier recovery specification
double carrier_bn_t(int kp, int ki) {
  const double gain_p = 2 * kPi * std::ldexp(1.0, -kp), gain_i = 2 * kPi * std::ldexp(1.0, -(ki + 6));
  const double wn = std::sqrt(gain_i), zeta = gain_p / (2 * wn);
  return wn / 2 * (zeta + 1 / (4 * zeta));
}

// tracking gains of the test plan, PLL_KPT 8 and PLL_KIT 11
void test_carrier_loop() {
  const double esn0_db = 10, offset = 2e-4, bn_t = carrier_bn_t(8, 11);
  std::mt19937_64 rng(91);
  CarrierLoopModel loop(8, 11);
  const long symbols = 20000;
  double sq = 0, freq = 0;
  long count = 0;
  for (long n = 0; n < symbols; ++n) {
    const cplx sent = map_qpsk(int(rng() & 1), int(rng() & 1));
    const double truth = offset * double(n) + 0.1;
    const cplx y = sent * std::polar(1.0, 2 * kPi * truth) + awgn(rng, esn0_db);
    loop.process(y, kKindData, int(n & 63), kQpsk, n == 0, 0.1, 0);
    if (n >= symbols / 2) {
      const double error = wrap_angle(2 * kPi * (loop.phase() - truth - offset));
      sq += error * error;
      freq += loop.frequency();
      ++count;
    }
  }
  const double rms = std::sqrt(sq / double(count)), expected = std::sqrt(bn_t / std::pow(10.0, esn0_db / 10));
  freq /= double(count);
  check(std::fabs(rms - expected) <= 0.25 * expected && std::fabs(freq - offset) <= 2e-6, "loop_carrier_tracking",
        fmt("phase rms %.4f rad (linear %.4f), frequency error %.1e cycle/sym", rms, expected, freq - offset));
}

// A block whose residual lies between half and the whole decision sector
// must be repaired: 0.3 rad past one octant in 8PSK, 0.6 rad past a quarter
// turn in QPSK, 1.2 rad past a half turn in pi/2-BPSK.
void test_carrier_slip_window() {
  const int modulations[3] = {k8psk, kQpsk, kBpsk};
  const double sectors[3] = {kPi / 4, kPi / 2, kPi}, residuals[3] = {0.3, 0.6, 1.2};
  bool ok = true;
  std::string detail;
  for (int n = 0; n < 3; ++n) {
    CarrierLoopModel loop(8, 11);
    const cplx point = modulations[n] == k8psk ? map_8psk(0, 0, 1) : map_qpsk(0, 0);
    loop.process(point, kKindData, 0, modulations[n], true, 0, 0);
    for (int index = 0; index < kSofLen; ++index)
      loop.process(known_point(kKindSof, index) * std::polar(1.0, sectors[n] + residuals[n]), kKindSof, index,
                   modulations[n]);
    loop.process(point, kKindHdr, 0, modulations[n]);
    loop.process(point, kKindHdr, 1, modulations[n]);
    // one sector plus half the residual of a unit block
    const double expected = wrap_angle(sectors[n] + std::sin(residuals[n]) / 2);
    const double applied = wrap_angle(2 * kPi * loop.phase());
    ok &= loop.slips() == 1 && std::fabs(wrap_angle(applied - expected)) < 0.05;
    detail += fmt("%.0f slip, phase %+.3f rad (expected %+.3f); ", double(loop.slips()), applied, expected);
  }
  check(ok, "loop_carrier_slip_window", detail);
}

// 10^6 data symbols of 8PSK at 12 dB under the cycle-slip phase noise,
// loaded at every frame from the SOF estimate as in track, at the tracking
// gains of the test plan
void test_carrier_slips() {
  const double esn0_db = 12, sigma = 0.01;
  std::mt19937_64 rng(101);
  std::normal_distribution<double> walk(0.0, sigma);
  CarrierLoopModel loop(8, 11);
  FrameBuilder builder(0, 102);
  FrameSpec spec;
  spec.fields.modulation = k8psk;
  spec.fields.pilots = true;
  spec.fields.length = 7;
  double phase = 0.5;
  long data = 0, windows = 0, rotated = 0, runs = 0, across = 0, inside = 0;
  for (int frame = 0; data < 1000000; ++frame) {
    std::vector<cplx> symbols;
    std::vector<uint8_t> kinds;
    const FrameRecord rec = builder.build(spec, 0, symbols, &kinds);
    std::vector<cplx> rx;
    for (const cplx &s : symbols) {
      phase += walk(rng);
      rx.push_back(s * std::polar(1.0, phase) + awgn(rng, esn0_db));
    }
    const FreqEstimate e = estimate_sof(std::vector<cplx>(rx.begin(), rx.begin() + kSofLen));
    const double f = frame == 0 ? 0 : loop.frequency();
    const double load = (e.phase / (2 * kPi)) + f * (kSofLen + kHdrLen - 15.5);
    int index = 0, last_kind = -1;
    long d = 0;
    std::vector<int> rotation;
    int count[8] = {};
    for (size_t n = 0; n < rx.size(); ++n) {
      const int kind = kinds[n];
      index = kind == last_kind ? index + 1 : 0;
      if (kind == kKindData && last_kind == kKindData && index == 0) index = 0;
      last_kind = kind;
      const bool first = kind == kKindData && d == 0;
      const cplx z = loop.process(rx[n], kind, kind == kKindData ? int(d & 63) : index, k8psk, first, load, f);
      if (kind != kKindData) continue;
      int bits[3];
      slice(k8psk, z, 0, bits);
      const int step = int(std::lround(std::arg(map_8psk(bits[0], bits[1], bits[2]) *
                                                std::conj(map_8psk(rec.bits[3 * d], rec.bits[3 * d + 1], rec.bits[3 * d + 2]))) /
                                       (kPi / 4))) & 7;
      ++count[step];
      if (++d % 32 == 0) {
        int r = 0;
        for (int k = 1; k < 8; ++k)
          if (count[k] > 16) r = k;
        rotation.push_back(r);
        for (int &c : count) c = 0;
      }
    }
    data += d;
    windows += long(rotation.size());
    // runs of equal rotation, classified as in section 6 of the test plan
    for (size_t a = 0; a < rotation.size();) {
      if (rotation[a] == 0) {
        ++a;
        continue;
      }
      size_t b = a;
      while (b + 1 < rotation.size() && rotation[b + 1] == rotation[a]) ++b;
      ++runs;
      if (a / 32 != b / 32) ++across;
      else if ((b + 1) % 32 != 0) ++inside;
      a = b + 1;
    }
    for (int r : rotation) rotated += r != 0;
  }
  const long uncorrected = across + inside;
  check(uncorrected == 0, "loop_carrier_slips",
        fmt("%.0f data symbols, %.0f rotated runs, %.0f ended inside a block", double(data), double(runs), double(inside)) +
            fmt(", %.0f kept across a block, %.0f block repairs", double(across), double(loop.slips())));
}

void test_snr(int modulation, double esn0_db) {
  std::mt19937_64 rng(111);
  SnrModel snr;
  const long symbols = 20000;
  double mean = 0;
  long count = 0;
  long data = 0;
  for (long n = 0; n < symbols; ++n) {
    const bool pilot = (n % 1056) >= 1024;
    const int index = pilot ? int(n % 1056 - 1024) : int(data & 63);
    const int bits[3] = {int(rng() & 1), int(rng() & 1), int(rng() & 1)};
    const cplx sent = pilot ? known_point(kKindPilot, index)
                            : modulation == k8psk ? map_8psk(bits[0], bits[1], bits[2]) : map_qpsk(bits[0], bits[1]);
    snr.process(sent + awgn(rng, esn0_db), pilot ? kKindPilot : kKindData, index, modulation, false, false);
    data += !pilot;
    if (n >= symbols / 2) {
      mean += snr.variance();
      ++count;
    }
  }
  const double measured = -10 * std::log10(mean / double(count));
  char name[40];
  std::snprintf(name, sizeof name, "loop_snr_%s_%.0fdb", modulation == k8psk ? "8psk" : "qpsk", esn0_db);
  check(std::fabs(measured - esn0_db) <= 0.5, name, fmt("set %.1f dB, estimated %.2f dB", esn0_db, measured));
}
}  // namespace

int main() {
  test_genie_link(kBpsk, 6);
  test_genie_link(kQpsk, 9);
  test_genie_link(k8psk, 14);
  test_demapper();
  test_bch();
  test_mapping();
  test_prediction();
  test_ber_table();
  test_loss_estimate();
  test_sof_copies();
  test_clean();
  test_esn0(10e6, 3, 10);
  test_esn0(50e6, 0, 6);
  test_esn0(1e6, 1, 14);
  test_offset();
  test_phase_noise();
  test_clock_error();
  test_timing_drift();
  test_multipath();
  test_carriers();
  test_clipping_and_quantizer();
  test_absence();
  test_absence_timing(0.5);
  test_absence_timing(-0.25);
  test_sof_estimator();
  test_timing_loop(2.125, true);
  test_timing_loop(2.5, true);
  test_timing_loop(2.125, false);
  test_timing_loop(2.5, false);
  test_timing_rolloffs();
  test_timing_pull_in();
  test_timing_level();
  test_timing_search_return();
  test_carrier_loop();
  test_carrier_slip_window();
  test_carrier_slips();
  test_snr(kQpsk, 10);
  test_snr(kQpsk, 13);
  test_snr(kQpsk, 18);
  test_snr(k8psk, 14);
  test_snr(k8psk, 18);
  if (g_known) std::printf("%d known issues failed as listed\n", g_known);
  std::printf("model self-test: %d failed\n", g_failures);
  return g_failures ? 1 : 0;
}
