#include <cinttypes>
#include <cstdio>
#include <vector>

#include "port_run.h"

namespace {

struct BankWord {
  uint32_t offset;
  uint32_t reset;
  uint32_t mask;
  uint32_t valid;  // nonzero and accepted by every commit check
};

std::vector<BankWord> bank_words(mth::Variant variant) {
  bool d = variant == mth::Variant::D;
  return {{MTH_BANK_CODE, 6, 0xF, 6},
          {MTH_BANK_BINS, 64, 0xFFFF, 40},
          {MTH_BANK_BIN_OFFSET, 0, 0xFFFF, 3},
          {MTH_BANK_ROUND_TRIP, 64, 0xFFFF, 48},
          {MTH_BANK_GUARD, 16, 0xFF, 17},
          {MTH_BANK_GAUGE, 1, 0x1F, 2},
          {MTH_BANK_FIBERS, d ? 0x03u : 0x00u, 0xFF, d ? 0x02u : 0x81u},
          {MTH_BANK_FADE, 0, 0xFFFF, 5},
          {MTH_BANK_UNWRAP, 0, 0xF3, 0x21},
          {MTH_BANK_MOD_DELAY, 64, 0xFFFF, 66},
          {MTH_BANK_SEARCH, 0x04020810, 0x0FFFFFFF, 0x04030A0C},
          {MTH_BANK_BURST_ENERGY, 0x0100, 0xFFFF, 0x0120},
          {MTH_BANK_BURST_PEAK, 0x0100, 0xFFFF, 0x0110},
          {MTH_BANK_CLIP, 16, 0x3FF, 20},
          {MTH_BANK_LOOP, 0x2644, 0x7FFF, 0x2655},
          {BANK_LASER, 0x04040080, 0xFFFFFFF1, 0x03048070},
          {BANK_LASER_AVERAGE, LASER_AVERAGE_RESET, 0xF, 15},
          {BANK_DECIMATE_PAIRS, 1, 0x1FF, 3},
          {BANK_DECIMATE_BINS, 1, 0x1F, d ? 2u : 1u},
          {BANK_EVENT, 0x4000, 0x7FF1, 0x2350}};
}

size_t word_index(const std::vector<BankWord> &words, uint32_t offset) {
  for (size_t index = 0; index < words.size(); index++)
    if (words[index].offset == offset) return index;
  check(false, "no bank word at 0x%02x", offset);
  return 0;
}

// Offsets 0x40 to 0x7C and 0x90 to 0xFC of either bank. Offset 0x40 of the
// active bank is EPOCH, so it is left out.
std::vector<uint32_t> unmapped_addresses() {
  std::vector<uint32_t> result;
  for (uint32_t base : {MTH_STAGING, MTH_ACTIVE})
    for (uint32_t offset = 0x40; offset < 0x100; offset += 4)
      if ((offset < BANK_LASER_AVERAGE || offset > BANK_EVENT) && base + offset != MTH_EPOCH)
        result.push_back(base + offset);
  return result;
}

struct BankImage {
  std::vector<uint32_t> staging;
  std::vector<uint32_t> active;
};

BankImage read_banks(Bench &bench, const std::vector<BankWord> &words) {
  BankImage image;
  for (const BankWord &word : words) {
    image.staging.push_back(bench.read(MTH_STAGING + word.offset));
    image.active.push_back(bench.read(MTH_ACTIVE + word.offset));
  }
  return image;
}

void check_banks(Bench &bench, const std::vector<BankWord> &words, const BankImage &expected,
                 const char *when) {
  BankImage seen = read_banks(bench, words);
  for (size_t index = 0; index < words.size(); index++) {
    check(seen.staging[index] == expected.staging[index],
          "%s: staging word 0x%02x reads 0x%08x, expected 0x%08x", when, words[index].offset,
          seen.staging[index], expected.staging[index]);
    check(seen.active[index] == expected.active[index],
          "%s: active word 0x%02x reads 0x%08x, expected 0x%08x", when, words[index].offset,
          seen.active[index], expected.active[index]);
  }
}

BankImage reset_banks(const std::vector<BankWord> &words) {
  BankImage image;
  for (const BankWord &word : words) {
    image.staging.push_back(word.reset);
    image.active.push_back(word.reset);
  }
  return image;
}

// every unmapped bank offset reads 0 with OKAY
unsigned check_unmapped_reads(Bench &bench, const char *when) {
  unsigned wrong = 0;
  for (uint32_t addr : unmapped_addresses()) {
    CsrResult result = bench.host.read_full(addr);
    if ((result.data != 0 || result.resp != AXI_OKAY) && wrong++ < 4)
      check(false, "%s: unmapped 0x%04x reads 0x%08x with resp %u", when, addr, result.data,
            result.resp);
  }
  check(wrong == 0, "%s: %u unmapped bank offsets read other than 0 with OKAY", when, wrong);
  return wrong;
}

// A write and a read presented together in the first clock after reset
CsrResult first_clock_access(Bench &bench, uint32_t write_addr, uint32_t data,
                             uint32_t read_addr, uint32_t *write_resp) {
  uint64_t first = bench.cycle;
  bench.host.start_write(write_addr, data);
  bench.host.start_read(read_addr);
  for (int clock = 0; clock < 100 && (bench.host.write_busy() || bench.host.read_busy()); clock++)
    bench.tick();
  check(!bench.host.write_busy() && !bench.host.read_busy(),
        "access in the first clock after reset still open after 100 clocks");
  *write_resp = bench.host.write_resp();
  note("access in the first clock after reset (clock %" PRIu64 "): write 0x%04x accepted %" PRIu64
       " clocks later, both done by clock %" PRIu64,
       first, write_addr, bench.host.aw_cycle - first, bench.cycle);
  return bench.host.read_result();
}

void registers(VerilatedContext *context, uint64_t seed, mth::Variant variant) {
  Bench bench(context, seed, variant == mth::Variant::D ? Layout::D : Layout::S);
  std::vector<BankWord> words = bank_words(variant);
  size_t average_index = word_index(words, BANK_LASER_AVERAGE);
  size_t pairs_index = word_index(words, BANK_DECIMATE_PAIRS);
  size_t bins_index = word_index(words, BANK_DECIMATE_BINS);

  // staging write of LASER_AVERAGE and VERSION read at the first chance
  bench.reset(16);
  uint32_t resp = 0;
  CsrResult version = first_clock_access(bench, MTH_STAGING + BANK_LASER_AVERAGE, 0xFFFFFFF9u,
                                         MTH_VERSION, &resp);
  check(resp == AXI_OKAY, "LASER_AVERAGE write in the first clock answered %u", resp);
  check(version.resp == AXI_OKAY && version.data == RELEASE_VERSION,
        "VERSION 0x%08x (resp %u) in the first clock, expected 0x%08x", version.data, version.resp,
        RELEASE_VERSION);
  check_identity(bench, variant);
  uint32_t status = bench.read(MTH_LASER_STATUS), freq = bench.read(MTH_LASER_FREQ);
  check(status == 0 && freq == 0, "LASER_STATUS 0x%08x, LASER_FREQ 0x%08x after reset", status,
        freq);
  check(bench.read(MTH_EPOCH) == 0, "EPOCH not 0 after reset");

  BankImage expected = reset_banks(words);
  expected.staging[average_index] = 9;
  check_banks(bench, words, expected, "after reset");
  check_unmapped_reads(bench, "after reset");

  // the active bank takes no write
  for (const BankWord &word : words) {
    uint32_t answer = bench.write(MTH_ACTIVE + word.offset, ~word.reset);
    check(answer == AXI_OKAY, "write of active word 0x%02x answered %u", word.offset, answer);
  }
  check_banks(bench, words, expected, "after writes to the active bank");

  // reserved bits of every staging word, then a refused commit (CODE 15)
  for (size_t index = 0; index < words.size(); index++) {
    bench.write_ok(MTH_STAGING + words[index].offset, 0xFFFFFFFFu);
    expected.staging[index] = words[index].mask;
  }
  check_banks(bench, words, expected, "after all-ones staging writes");
  bench.write_ok(MTH_COMMIT, MTH_COMMIT_PENDING);
  uint32_t commit = bench.read(MTH_COMMIT);
  uint32_t refused = MTH_COMMIT_ERROR | MTH_CAUSE_CODE << MTH_COMMIT_CAUSE_SHIFT;
  check(commit == refused, "COMMIT 0x%08x after an all-ones bank, expected 0x%08x", commit,
        refused);
  check_banks(bench, words, expected, "after the refused commit");
  check(bench.read(MTH_EPOCH) == 0, "EPOCH moved by a refused commit");

  // a bank without a zero word, applied at once while stopped
  bench.write_ok(MTH_GRID_PERIOD, 4400);
  for (size_t index = 0; index < words.size(); index++) {
    bench.write_ok(MTH_STAGING + words[index].offset, words[index].valid);
    expected.staging[index] = expected.active[index] = words[index].valid;
  }
  bench.write_ok(MTH_COMMIT, MTH_COMMIT_PENDING);
  commit = wait_commit(bench, bench.cycle + 400);
  uint32_t kept = MTH_CAUSE_CODE << MTH_COMMIT_CAUSE_SHIFT;
  check(commit == kept, "COMMIT 0x%08x after a valid commit, expected 0x%08x", commit, kept);
  check_banks(bench, words, expected, "after the commit");
  uint32_t epoch = bench.read(MTH_EPOCH);
  check(epoch == 0x0101, "EPOCH 0x%04x after the first commit", epoch);

  // unmapped offsets against a bank without zero words
  check_unmapped_reads(bench, "with the bank committed");
  std::vector<uint32_t> unmapped = unmapped_addresses();
  for (uint32_t addr : unmapped) {
    uint32_t answer = bench.write(addr, 0xFFFFFFFFu);
    check(answer == AXI_OKAY, "write of unmapped 0x%04x answered %u", addr, answer);
  }
  check_banks(bench, words, expected, "after writes to unmapped offsets");
  check_unmapped_reads(bench, "after writes to unmapped offsets");
  check(bench.read(MTH_EPOCH) == epoch, "EPOCH moved by writes to unmapped offsets");
  commit = bench.read(MTH_COMMIT);
  check(commit == kept, "COMMIT 0x%08x after writes to unmapped offsets", commit);

  // SHIFT 0 is as valid as 15
  bench.write_ok(MTH_STAGING + BANK_LASER_AVERAGE, 0x30u);
  expected.staging[average_index] = expected.active[average_index] = 0;
  bench.write_ok(MTH_COMMIT, MTH_COMMIT_PENDING);
  commit = wait_commit(bench, bench.cycle + 400);
  check(commit == kept, "COMMIT 0x%08x after a commit of SHIFT 0", commit);
  check_banks(bench, words, expected, "after the commit of SHIFT 0");
  check(bench.read(MTH_EPOCH) == 0x0102, "EPOCH 0x%04x after the second commit",
        bench.read(MTH_EPOCH));
  status = bench.read(MTH_LASER_STATUS);
  check(!(status & LASER_STATUS_SETTLED), "LASER_STATUS 0x%08x, settled without an update",
        status);

  // the layout epoch follows ACCUMULATE only while the new M is above 1
  struct Layout {
    uint32_t unwrap, pairs, epoch;
  };
  const Layout layouts[] = {{0x20, 3, 0x0203}, {0x21, 1, 0x0304}, {0x20, 1, 0x0305},
                            {0x20, 256, 0x0406}, {0x21, 256, 0x0507}};
  for (const Layout &step : layouts) {
    bench.write_ok(MTH_STAGING + MTH_BANK_UNWRAP, step.unwrap);
    bench.write_ok(MTH_STAGING + BANK_DECIMATE_PAIRS, step.pairs);
    expected.staging[word_index(words, MTH_BANK_UNWRAP)] = expected.active[word_index(words, MTH_BANK_UNWRAP)] =
        step.unwrap;
    expected.staging[pairs_index] = expected.active[pairs_index] = step.pairs;
    bench.write_ok(MTH_COMMIT, MTH_COMMIT_PENDING);
    commit = wait_commit(bench, bench.cycle + 400);
    check(commit == kept, "COMMIT 0x%08x after a commit of UNWRAP 0x%02x and M %u", commit, step.unwrap,
          step.pairs);
    uint32_t epochs = bench.read(MTH_EPOCH);
    check(epochs == step.epoch, "UNWRAP 0x%02x and M %u: EPOCH 0x%04x, expected 0x%04x", step.unwrap, step.pairs,
          epochs, step.epoch);
  }
  check_banks(bench, words, expected, "after the layout commits");

  // checks 13 and 14 refuse, and nothing changes
  const uint32_t refusals[][3] = {{0, 1, CAUSE_DECIMATE_PAIRS}, {257, 1, CAUSE_DECIMATE_PAIRS},
                                  {2, 3, CAUSE_DECIMATE_BINS}, {2, variant == mth::Variant::S ? 2u : 0u,
                                                                CAUSE_DECIMATE_BINS}};
  for (const auto &item : refusals) {
    bench.write_ok(MTH_STAGING + BANK_DECIMATE_PAIRS, item[0]);
    bench.write_ok(MTH_STAGING + BANK_DECIMATE_BINS, item[1]);
    expected.staging[pairs_index] = item[0];
    expected.staging[bins_index] = item[1];
    bench.write_ok(MTH_COMMIT, MTH_COMMIT_PENDING);
    commit = bench.read(MTH_COMMIT);
    uint32_t want = MTH_COMMIT_ERROR | item[2] << MTH_COMMIT_CAUSE_SHIFT;
    check(commit == want, "M %u K %u: COMMIT 0x%08x, expected 0x%08x", item[0], item[1], commit, want);
    check_banks(bench, words, expected, "after a refused commit of checks 13 and 14");
    check(bench.read(MTH_EPOCH) == 0x0507, "EPOCH 0x%04x after a refused commit", bench.read(MTH_EPOCH));
  }

  // reset again: active LASER_AVERAGE read and a staging write in the first clock
  bench.reset(5);
  CsrResult average = first_clock_access(bench, MTH_STAGING + BANK_LASER_AVERAGE, 2,
                                         MTH_ACTIVE + BANK_LASER_AVERAGE, &resp);
  check(resp == AXI_OKAY, "LASER_AVERAGE write in the first clock answered %u", resp);
  check(average.resp == AXI_OKAY && average.data == LASER_AVERAGE_RESET,
        "active LASER_AVERAGE 0x%08x (resp %u) in the first clock", average.data, average.resp);
  expected = reset_banks(words);
  expected.staging[average_index] = 2;
  check_banks(bench, words, expected, "after the second reset");
  check(bench.read(MTH_EPOCH) == 0, "EPOCH not 0 after the second reset");
  check(bench.read(MTH_VERSION) == RELEASE_VERSION, "VERSION after the second reset");
  status = bench.read(MTH_LASER_STATUS);
  check(status == 0, "LASER_STATUS 0x%08x after the second reset", status);

  // and a third: DECIMATE_PAIRS written and the active DECIMATE_BINS read in the first clock
  bench.reset(7);
  CsrResult bins = first_clock_access(bench, MTH_STAGING + BANK_DECIMATE_PAIRS, 0xFFFF0100u,
                                      MTH_ACTIVE + BANK_DECIMATE_BINS, &resp);
  check(resp == AXI_OKAY, "DECIMATE_PAIRS write in the first clock answered %u", resp);
  check(bins.resp == AXI_OKAY && bins.data == 1, "active DECIMATE_BINS 0x%08x (resp %u) in the first clock",
        bins.data, bins.resp);
  expected = reset_banks(words);
  expected.staging[pairs_index] = 0x100;
  check_banks(bench, words, expected, "after the third reset");
  check(bench.read(MTH_EPOCH) == 0, "EPOCH not 0 after the third reset");
  note("bank words %zu, unmapped bank offsets %zu, checked before and after a commit", words.size(),
       unmapped.size());
}

}  // namespace

// ID, VERSION, every bank word with LASER_AVERAGE, the unmapped bank offsets
// and accesses in the first clock after reset
void test_registers(VerilatedContext *context, uint64_t seed) {
  registers(context, seed, mth::Variant::D);
}

void test_s_registers(VerilatedContext *context, uint64_t seed) {
  registers(context, seed, mth::Variant::S);
}
