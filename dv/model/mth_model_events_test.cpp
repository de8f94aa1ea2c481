#include <cstdio>
#include <string>
#include <vector>

#include "mth_model_events.h"

using namespace mth_events;

namespace {

int failures = 0;
int checks = 0;

void expect(bool condition, const std::string &what) {
  checks++;
  if (!condition) {
    failures++;
    std::printf("FAIL: %s\n", what.c_str());
  }
}

Output output(unsigned state, unsigned fiber, unsigned j, int d, bool fade = false) {
  Output value;
  value.state = state;
  value.fiber = fiber;
  value.j = j;
  value.d = d;
  value.fade = fade;
  return value;
}

PairSettings settings(uint32_t pair, unsigned limit = 64, unsigned room = 64) {
  PairSettings value;
  value.pair = pair;
  value.enable = true;
  value.zone_shift = 0;
  value.limit = limit;
  value.room = room;
  return value;
}

PairSettings initialization() {
  PairSettings value = settings(0);
  value.initialization = true;
  return value;
}

void test_record_layout() {
  expect(record_beat(0x80000005u, false, -1, 1, 3) == 0x00067FFF00000005ull,
         "record: pair 31 bits, d -1, fiber 1, j 3");
  expect(record_beat(7, true, -8192, 7, 0x7FFF) == 0xFFFFE00080000007ull,
         "record: MORE, d -8192, fiber 7, j 32767");
  expect(magnitude(-8192) == 8192, "|d| of -8192 is 8192");
  expect(zone_of(5000, 0) == 63 && zone_of(4095, 6) == 63 && zone_of(4032, 6) == 63 &&
             zone_of(4031, 6) == 62 && zone_of(255, 2) == 63 && zone_of(251, 2) == 62,
         "zone clamped at 63");
  unsigned fiber = 0, j = 0;
  d_position(5, 0x3, fiber, j);
  expect(fiber == 1 && j == 2, "D position, both fibers");
  d_position(5, 0x2, fiber, j);
  expect(fiber == 1 && j == 5, "D position, fiber 1 alone");
  s_position(0x3A7, fiber, j);
  expect(fiber == 3 && j == 0xA7, "S position");
}

// the rows of the hysteresis table, one output each, T = 100
void test_hysteresis() {
  Thresholds table;
  for (unsigned zone = 0; zone < ZONES; zone++) table.value[0][zone] = 100;
  Triggers triggers;
  std::vector<Output> pair = {output(0, 0, 0, 0), output(1, 0, 1, 0), output(2, 0, 2, 0)};
  Group group = triggers.evaluate(initialization(), pair, table);
  expect(group.records.empty() && group.limited == 0, "initialization: no trigger");
  expect(triggers.armed(0) && triggers.armed(1) && triggers.armed(2), "initialization arms");

  // armed: |d| = T triggers, T - 1 holds, fade disarms
  pair = {output(0, 0, 0, -100), output(1, 0, 1, 99), output(2, 0, 2, 5000, true)};
  group = triggers.evaluate(settings(1), pair, table);
  expect(group.records.size() == 1 && group.records[0].j == 0 && group.records[0].d == -100,
         "armed, |d| = T: one record");
  expect(!group.more && group.limited == 0, "armed: no limit");
  expect(!triggers.armed(0) && triggers.armed(1) && !triggers.armed(2),
         "armed bits after the triggering pair");

  // disarmed: 2|d| = T stays, 2|d| = T - 2 re-arms, no record either way
  pair = {output(0, 0, 0, 50), output(1, 0, 1, 0), output(2, 0, 2, -49)};
  group = triggers.evaluate(settings(2), pair, table);
  expect(group.records.empty(), "disarmed outputs give no record");
  expect(!triggers.armed(0) && triggers.armed(1) && triggers.armed(2),
         "2|d| = T stays disarmed, 2|d| < T re-arms");

  // armed with E of 0: no trigger, stays armed, the table still runs
  PairSettings off = settings(3);
  off.enable = false;
  pair = {output(0, 0, 0, 0), output(1, 0, 1, 8000), output(2, 0, 2, 0, true)};
  group = triggers.evaluate(off, pair, table);
  expect(group.records.empty() && group.limited == 0 && group.allowance == 0,
         "disabled: nothing counted");
  expect(triggers.armed(0) && triggers.armed(1) && !triggers.armed(2),
         "disabled: re-arm and fade still follow the table");

  // T of 0 and d of 0: triggers, and a disarmed output never re-arms
  Thresholds zero;
  pair = {output(0, 0, 0, 0)};
  group = triggers.evaluate(settings(4), pair, zero);
  expect(group.records.size() == 1, "T 0 triggers on d 0");
  group = triggers.evaluate(settings(5), pair, zero);
  expect(group.records.empty() && !triggers.armed(0), "T 0 never re-arms");

  // d = -8192 reaches T = 8192, not T = 8193
  Thresholds high;
  high.value[0][0] = 8192;
  high.value[0][1] = 8193;
  triggers.set_armed(0, true);
  triggers.set_armed(1, true);
  pair = {output(0, 0, 0, -8192), output(1, 0, 1, -8192)};
  group = triggers.evaluate(settings(6), pair, high);
  expect(group.records.size() == 1 && group.records[0].j == 0, "|d| = 8192 against 8192, 8193");
  expect((group.records[0].beat >> 32 & 0x3FFF) == 0x2000, "d -8192 in the record");
}

// E3: limit 2 of 5 triggers; the rest stay armed and come in the next pair
void test_limit() {
  Thresholds table;
  for (unsigned zone = 0; zone < ZONES; zone++) table.value[1][zone] = 10;
  Triggers triggers;
  std::vector<Output> pair;
  for (unsigned j = 0; j < 5; j++) pair.push_back(output(j, 1, j, 20));
  triggers.evaluate(initialization(), pair, table);

  Group group = triggers.evaluate(settings(0x40, 2), pair, table);
  expect(group.allowance == 2 && group.triggers == 5 && group.limited == 3, "E3: 2 of 5");
  expect(group.records.size() == 2 && group.records[0].j == 0 && group.records[1].j == 1,
         "E3: first two in output order");
  expect(!group.records[0].more && group.records[1].more && group.more, "E3: MORE on the last");
  expect(group.records[1].beat == 0x0002401480000040ull, "E3: beat of the last record");
  expect(!triggers.armed(0) && !triggers.armed(1) && triggers.armed(2) && triggers.armed(3) &&
             triggers.armed(4),
         "E3: counted triggers stay armed");

  // room 1 below limit 2
  group = triggers.evaluate(settings(0x41, 2, 1), pair, table);
  expect(group.allowance == 1 && group.records.size() == 1 && group.records[0].j == 2 &&
             group.limited == 2 && group.records[0].more,
         "E3: room 1 takes output 2");

  // room 0: no group, every trigger counted
  group = triggers.evaluate(settings(0x42, 64, 0), pair, table);
  expect(group.records.empty() && group.limited == 2 && group.more, "room 0: all counted");

  group = triggers.evaluate(settings(0x43, 64, 64), pair, table);
  expect(group.records.size() == 2 && group.records[0].j == 3 && group.records[1].j == 4 &&
             !group.more && group.limited == 0,
         "E3: the rest reported later");
}

// E4: fade then a clear pair; the increment after the fade cannot re-arm
// unless 2|d| < T
void test_fade() {
  Thresholds table;
  for (unsigned zone = 0; zone < ZONES; zone++) table.value[0][zone] = 1000;
  Triggers triggers;
  std::vector<Output> pair = {output(0, 0, 0, 0)};
  triggers.evaluate(initialization(), pair, table);

  pair = {output(0, 0, 0, 3000, true)};
  Group group = triggers.evaluate(settings(1), pair, table);
  expect(group.records.empty() && !triggers.armed(0), "E4: fade disarms without a record");

  pair = {output(0, 0, 0, -4000)};
  group = triggers.evaluate(settings(2), pair, table);
  expect(group.records.empty() && !triggers.armed(0), "E4: clear pair after fade, no record");

  pair = {output(0, 0, 0, 499)};
  group = triggers.evaluate(settings(3), pair, table);
  expect(group.records.empty() && triggers.armed(0), "E4: 2|d| < T re-arms");

  pair = {output(0, 0, 0, 1000)};
  group = triggers.evaluate(settings(4), pair, table);
  expect(group.records.size() == 1, "E4: armed again triggers");

  pair = {output(0, 0, 0, 500)};
  group = triggers.evaluate(settings(5), pair, table);
  expect(!triggers.armed(0), "2|d| = T does not re-arm");
}

// zones: shift 2, j 0 to 300, clamped at 63 above j 255
void test_zones() {
  Thresholds table;
  for (unsigned zone = 0; zone < ZONES; zone++) table.value[1][zone] = 100 + zone;
  table.value[1][63] = 7;
  PairSettings pair = settings(9);
  pair.zone_shift = 2;
  expect(table.of(1, 251, 2) == 162 && table.of(1, 252, 2) == 7 && table.of(1, 300, 2) == 7,
         "threshold of the clamped zone");

  Triggers triggers;
  std::vector<Output> outputs = {output(0, 1, 251, 100), output(1, 1, 252, 7),
                                 output(2, 1, 9000, 6), output(3, 1, 13, 103)};
  triggers.evaluate(initialization(), outputs, table);
  Group group = triggers.evaluate(pair, outputs, table);
  expect(group.records.size() == 2 && group.records[0].j == 252 && group.records[1].j == 13,
         "zones: j 252 and 13 trigger, 251 and 9000 do not");
}

// invalid sensors keep no state and never trigger
void test_invalid() {
  Thresholds table;
  Triggers triggers;
  Output sensor = output(0x105, 1, 5, 100);
  sensor.invalid = true;
  std::vector<Output> outputs = {sensor};
  triggers.evaluate(initialization(), outputs, table);
  Group group = triggers.evaluate(settings(1), outputs, table);
  expect(!triggers.armed(0x105) && group.records.empty() && group.limited == 0,
         "invalid sensor: no state, no trigger");
}

void test_ring() {
  EventRing ring(0x12345678000ull + 0x123, 16);
  expect(ring.base() == 0x12345678000ull && ring.room() == 16 && ring.room_port() == 16,
         "ring: empty");
  ring.publish(5);
  expect(ring.producer() == 5 && ring.room() == 11, "ring: five records");
  ring.set_consumer(5);
  std::vector<Burst> bursts = ring.bursts(13);
  expect(bursts.size() == 3, "ring: 13 records from index 5, three bursts");
  if (bursts.size() == 3) {
    expect(bursts[0].address == 0x12345678028ull && bursts[0].beats == 3, "ring: first burst");
    expect(bursts[1].address == 0x12345678040ull && bursts[1].beats == 8, "ring: second burst");
    expect(bursts[2].address == 0x12345678000ull && bursts[2].beats == 2 && bursts[2].first == 16,
           "ring: third burst wraps to the base");
  }
  ring.publish(13);
  expect(ring.producer() == 18 && ring.fill() == 13 && ring.room() == 3, "ring: producer 18");
  ring.set_consumer(10);
  expect(ring.fill() == 8 && ring.room() == 8, "ring: fill 8, room 8");
  ring.set_consumer(18);
  ring.publish(14);
  expect(ring.producer() == 0 && ring.fill() == 14 && ring.room() == 2,
         "ring: producer wraps at 2R");
  ring.set_consumer(16);
  expect(ring.fill() == 16 && ring.room() == 0, "ring: full");
  ring.restart();
  expect(ring.producer() == 0, "ring: restart");

  EventRing large(0, 65536);
  expect(large.room() == 65536 && large.room_port() == 64, "ring: room port capped at 64");
  large.publish(65530);
  large.set_consumer(65530);
  bursts = large.bursts(9);
  expect(bursts.size() == 2 && bursts[0].beats == 6 && bursts[0].address == 8 * 65530ull &&
             bursts[1].beats == 3 && bursts[1].address == 0,
         "ring: end of a large ring");
  large.publish(9);
  expect(large.producer() == 65539, "ring: producer beyond R");
}

}  // namespace

int event_tests(unsigned seed) {
  (void)seed;
  test_record_layout();
  test_hysteresis();
  test_limit();
  test_fade();
  test_zones();
  test_invalid();
  test_ring();
  std::printf("%d checks, %d failed\n", checks, failures);
  return failures ? 1 : 0;
}
