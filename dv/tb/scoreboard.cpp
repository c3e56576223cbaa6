// ============================================================================
// scoreboard.cpp : frame assembly and comparison with the model
// ============================================================================
#include "scoreboard.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>

#include "helpers.h"

namespace tb {

namespace {

constexpr int kAlignWindow = 64;  // data symbols per alignment window
constexpr int kAlignShift = 2;    // symbols of offset tried either side

long window_errors(const std::vector<int> &llrs, const std::vector<uint8_t> &bits, long first, long last, long shift) {
  long errors = 0;
  for (long i = first; i < last; ++i) {
    const long sent = i + shift;
    errors += sent < 0 || sent >= long(bits.size()) || sir::llr_bit(llrs[i]) != bits[sent];
  }
  return errors;
}

// Every window of delivered LLRs is compared with the sent bits at its own
// position and one or two symbols either side. Random data gives half the
// bits wrong off its position, so a window that matches an offset far better
// than its own position was delivered there, and a symbol was dropped or
// repeated ahead of it.
long misaligned_symbol(const std::vector<int> &llrs, const std::vector<uint8_t> &bits, int modulation, long *shift) {
  const long per_symbol = sir::bits_per_symbol(modulation);
  const long symbols = long(std::min(llrs.size(), bits.size())) / per_symbol;
  for (long start = 0; start + kAlignWindow / 4 <= symbols; start += kAlignWindow) {
    const long first = start * per_symbol;
    const long last = std::min(start + kAlignWindow, symbols) * per_symbol;
    const long own = window_errors(llrs, bits, first, last, 0);
    if (own * 5 < last - first) continue;
    for (long s = -kAlignShift; s <= kAlignShift; ++s) {
      if (s == 0) continue;
      if (window_errors(llrs, bits, first, last, s * per_symbol) * 2 < own) {
        *shift = s;
        return start;
      }
    }
  }
  return -1;
}

}  // namespace

Scoreboard::Scoreboard(Bench &bench) : bench_(bench) {
  bench_.sink().on_beat = [this](const Beat &beat) { on_beat(beat); };
}

int Scoreboard::open_frames() const {
  int count = 0;
  for (int k = 0; k < kCarriers; ++k) count += open_[k];
  return count;
}

// ----------------------------------------------------------------------------
// Frame assembly and stream rules
// ----------------------------------------------------------------------------
void Scoreboard::on_beat(const Beat &beat) {
  ++beats_;
  const int k = beat.dest & 15;
  const sir::Tuser user = sir::unpack_tuser(beat.user);

  if (std::getenv("SIR_TRACE_BEATS"))
    std::printf("  beat @%llu dest %d user %08x last %d data %016llx\n", (unsigned long long)beat.cycle, k, beat.user,
                beat.last, (unsigned long long)beat.data);
  if (user.sof) {
    if (open_[k]) bench_.error(format("carrier %ld: frame start while its previous frame is open (frames mixed)", k));
    OutFrame frame;
    frame.dest = k;
    frame.first_cycle = beat.cycle;
    frame.first = user;
    frames_[k].push_back(frame);
    open_[k] = true;
  } else if (!open_[k]) {
    bench_.error(format("carrier %ld: beat outside a frame", k));
    return;
  }

  OutFrame &frame = frames_[k].back();
  frame.beats.push_back(beat);
  frame.truncated |= user.trunc;
  frame.slip |= user.slip;
  frame.sat |= user.sat;
  frame.lock_lost |= user.lock_lost;
  frame.eq_range |= (beat.user >> kTuserEqRange) & 1;
  if (beat.user >> (kTuserEqRange + 1))
    bench_.error(format("carrier %ld: reserved TUSER bits set (0x%08lx)", k, long(beat.user)));

  // a terminator carries TLAST, the truncation flag and nothing else
  if (user.trunc) {
    if (!beat.last || user.nllr != 0 || beat.data != 0 || (beat.user & ~(1u << 24)) != 0)
      bench_.error(format("carrier %ld: truncation flag on a beat that is not a clean terminator (tuser 0x%08lx)", k,
                          long(beat.user)));
  } else {
    // header and correction count ride on every data beat, flags only accumulate
    if (user.header != frame.first.header || user.corrections != frame.first.corrections)
      bench_.error(format("carrier %ld: beat %ld carries header 0x%05lx, frame started with 0x%05lx", k,
                          long(frame.beats.size() - 1), long(user.header), long(frame.first.header)));
    if (frame.beats.size() > 1) {
      const sir::Tuser previous = sir::unpack_tuser(frame.beats[frame.beats.size() - 2].user);
      if ((previous.sat && !user.sat) || (previous.slip && !user.slip) || (previous.lock_lost && !user.lock_lost))
        bench_.error(format("carrier %ld: quality flag cleared within a frame at beat %ld", k, long(frame.beats.size() - 1)));
    }
    if (user.nllr < 1 || user.nllr > sir::kLlrPerBeat)
      bench_.error(format("carrier %ld: beat with %ld valid LLRs", k, user.nllr));
    if (!beat.last && user.nllr != sir::kLlrPerBeat)
      bench_.error(format("carrier %ld: beat %ld of a frame has %ld LLRs before TLAST", k, long(frame.beats.size()), user.nllr));
    if (beat.data >> 60) bench_.error(format("carrier %ld: TDATA bits 63:60 set", k));
    for (int n = 0; n < sir::kLlrPerBeat; ++n) {
      int value = int((beat.data >> (6 * n)) & 63);
      int llr = value >= 32 ? value - 64 : value;
      if (n >= user.nllr) {
        if (llr != 0) bench_.error(format("carrier %ld: LLR slot %ld past the count is not zero", k, n));
        continue;
      }
      if (llr == 0) bench_.error(format("carrier %ld: zero LLR in slot %ld", k, n));
      if (llr == -32) bench_.error(format("carrier %ld: LLR -32 in slot %ld, outside -31..31", k, n));
      frame.llrs.push_back(llr);
    }
  }

  if (beat.last) {
    frame.closed = true;
    frame.last_cycle = beat.cycle;
    open_[k] = false;
  }
}

// ----------------------------------------------------------------------------
// Comparison with the model
// ----------------------------------------------------------------------------
CarrierResult Scoreboard::check_carrier(int carrier, const std::vector<sir::FrameRecord> &sent,
                                        const CheckOptions &options) {
  const bool allow_truncation = options.allow_truncation;
  CarrierResult result;
  std::vector<sir::ExpectedFrame> expected;
  for (const sir::FrameRecord &record : sent) expected.push_back(sir::predict(record));

  size_t next = 0;
  bool first = true;
  double mean_errors = 0;  // theoretical, at Es/N0 less the allowed loss
  for (const OutFrame &out : frames_[carrier]) {
    if (!out.closed) continue;

    // find the sent frame by its header, in order
    size_t match = next;
    while (match < expected.size() && !(expected[match].delivered && expected[match].header == out.first.header))
      ++match;
    if (match == expected.size()) {
      bench_.error(format("carrier %ld: output frame %ld has header 0x%05lx, sent by no frame in order", carrier,
                          long(&out - &frames_[carrier][0]), long(out.first.header)));
      continue;
    }
    if (!first && !allow_truncation)
      for (size_t skipped = next; skipped < match; ++skipped)
        if (expected[skipped].delivered && skipped < options.required)
          bench_.error(format("carrier %ld: frame %ld was sent with a good header and never delivered", carrier,
                              expected[skipped].index));
    first = false;
    next = match + 1;

    const sir::ExpectedFrame &e = expected[match];
    if (out.first.corrections != e.corrections)
      bench_.error(format("carrier %ld frame %ld: %ld corrections reported, model %ld", carrier, e.index,
                          out.first.corrections, e.corrections));
    for (size_t b = 1; b < out.beats.size(); ++b)
      if (sir::unpack_tuser(out.beats[b].user).sof)
        bench_.error(format("carrier %ld frame %ld: frame-start flag on beat %ld", carrier, e.index, long(b)));
    for (size_t b = 0; b + 1 < out.beats.size(); ++b)
      if (out.beats[b].last) bench_.error(format("carrier %ld frame %ld: TLAST on beat %ld", carrier, e.index, long(b)));

    if (options.clean_flags && (out.sat || out.slip || out.lock_lost || out.eq_range))
      bench_.error(format("carrier %ld frame %ld: quality flags set, sat %ld slip %ld", carrier, e.index, out.sat, out.slip) +
                   (out.lock_lost ? " lock-lost" : "") + (out.eq_range ? " equalizer-range" : ""));
    if (out.truncated) {
      if (!allow_truncation)
        bench_.error(format("carrier %ld frame %ld: truncated after %ld beats", carrier, e.index, long(out.beats.size())));
    } else {
      if (long(out.beats.size()) != e.beats)
        bench_.error(format("carrier %ld frame %ld: %ld beats, model %ld", carrier, e.index, long(out.beats.size()), e.beats));
      int last_nllr = sir::unpack_tuser(out.beats.back().user).nllr;
      if (last_nllr != e.last_beat_llrs)
        bench_.error(format("carrier %ld frame %ld: last beat has %ld LLRs, model %ld", carrier, e.index, last_nllr,
                            e.last_beat_llrs));
    }

    // hard decisions against the sent bits
    if (e.bits) {
      long n = std::min<long>(long(out.llrs.size()), long(e.bits->size()));
      long errors = 0;
      for (long i = 0; i < n; ++i) errors += sir::llr_bit(out.llrs[i]) != (*e.bits)[i];
      result.bits += n;
      result.bit_errors += errors;
      result.frame_bits.push_back(n);
      result.frame_errors.push_back(errors);
      mean_errors += double(n) * sir::ber_table().ber(e.fields.modulation, options.esn0_db - options.loss_db);
      long shift = 0;
      const long symbol = misaligned_symbol(out.llrs, *e.bits, e.fields.modulation, &shift);
      if (symbol >= 0) {
        ++result.misaligned;
        bench_.error(format("carrier %ld frame %ld: the LLRs of data symbol %ld on carry sent symbol n%+ld at position n (%s)",
                            carrier, e.index, symbol, shift, shift > 0 ? "symbols dropped" : "symbols repeated"));
      }
      if (n > 1000 && errors * 4 > n)
        bench_.error(format("carrier %ld frame %ld: %ld of %ld hard decisions wrong (ambiguity or lost lock)", carrier,
                            e.index, errors, n));
    }
    ++result.frames_checked;
  }

  // frames past the required ones may still be in flight
  for (size_t later = next; later < expected.size() && later < options.required; ++later)
    if (!first && !allow_truncation && expected[later].delivered)
      bench_.error(format("carrier %ld: frame %ld was sent with a good header and never delivered", carrier,
                          expected[later].index));

  if (result.frames_checked < options.min_frames)
    bench_.error(format("carrier %ld: %ld frames delivered, at least %ld expected", carrier, result.frames_checked,
                        options.min_frames));
  if (result.bits > 0) {
    result.bound = sir::error_bound(mean_errors);
    if (result.bit_errors > result.bound)
      bench_.error(format("carrier %ld: %ld bit errors in %ld bits, bound %ld", carrier, result.bit_errors, result.bits,
                          result.bound));
  }
  return result;
}

}  // namespace tb
