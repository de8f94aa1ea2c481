#ifndef MTH_REGS_H
#define MTH_REGS_H

/* byte offsets on the control slave, every register 32 bits wide */

#define MTH_ID                     0x0000u
#define MTH_CAPS                   0x0004u
#define MTH_CONTROL                0x0008u
#define MTH_COMMIT                 0x000Cu
#define MTH_STATUS                 0x0010u
#define MTH_IRQ_STATUS             0x0014u
#define MTH_IRQ_ENABLE             0x0018u
#define MTH_TIME_SECONDS_SET       0x001Cu
#define MTH_TIME_TICKS             0x0020u
#define MTH_TIME_SECONDS           0x0024u
#define MTH_LOOP_FREQ              0x0028u
#define MTH_LOOP_DELAY             0x002Cu
#define MTH_VERSION                0x0030u
#define MTH_LASER_STATUS           0x0034u
#define MTH_LASER_FREQ             0x0038u
#define MTH_GRID_PERIOD            0x0040u
#define MTH_GRID_OFFSET            0x0044u
#define MTH_GRID_LAUNCH_DELAY      0x0048u
#define MTH_RING_BASE_LO           0x0050u
#define MTH_RING_BASE_HI           0x0054u
#define MTH_RING_SLOTS             0x0058u
#define MTH_RING_SLOT_PAGES        0x005Cu
#define MTH_RING_PRODUCER          0x0060u
#define MTH_RING_CONSUMER          0x0064u
#define MTH_EVENT_BASE_LO          0x0068u
#define MTH_EVENT_BASE_HI          0x006Cu
#define MTH_EVENT_RECORDS          0x0070u
#define MTH_EVENT_PRODUCER         0x0074u
#define MTH_EVENT_CONSUMER         0x0078u
#define MTH_COUNT(e)               (0x0080u + 4u * (e))
#define MTH_STAGING                0x0100u
#define MTH_ACTIVE                 0x0200u
#define MTH_EPOCH                  0x0240u

/* trigger thresholds, zones 0 to 63 of each fiber of the variant */
#define MTH_THRESHOLD(f, z)        (0x0400u + 256u * (f) + 4u * (z))

/* S tables, unmapped in D: sensor counts, reflector bitmaps, sensor entries */
#define MTH_SENSORS(f)             (0x0300u + 4u * (f))
#define MTH_BITMAP(f, w)           (0x4000u + 512u * (f) + 4u * (w))
#define MTH_SENSOR(f, s)           (0x8000u + 1024u * (f) + 4u * (s))

/* bank words, offsets within the staging or active bank: sixteen words from
   0x00 and four from 0x80; the other offsets are unmapped */
#define MTH_BANK_CODE              0x00u
#define MTH_BANK_BINS              0x04u
#define MTH_BANK_BIN_OFFSET        0x08u
#define MTH_BANK_ROUND_TRIP        0x0Cu
#define MTH_BANK_GUARD             0x10u
#define MTH_BANK_GAUGE             0x14u
#define MTH_BANK_FIBERS            0x18u
#define MTH_BANK_FADE              0x1Cu
#define MTH_BANK_UNWRAP            0x20u
#define MTH_BANK_MOD_DELAY         0x24u
#define MTH_BANK_SEARCH            0x28u
#define MTH_BANK_BURST_ENERGY      0x2Cu
#define MTH_BANK_BURST_PEAK        0x30u
#define MTH_BANK_CLIP              0x34u
#define MTH_BANK_LOOP              0x38u
#define MTH_BANK_LASER             0x3Cu
#define MTH_BANK_WORDS             16u
#define MTH_BANK_LASER_AVERAGE     0x80u
#define MTH_BANK_DECIMATE_PAIRS    0x84u
#define MTH_BANK_DECIMATE_BINS     0x88u
#define MTH_BANK_EVENT             0x8Cu
#define MTH_BANK_TAIL_WORDS        4u

/* reset values */
#define MTH_ID_VALUE               0x4D544844u
#define MTH_GRID_LAUNCH_DELAY_RESET 8u
#define MTH_RING_SLOTS_RESET       1u
#define MTH_RING_SLOT_PAGES_RESET  1u
#define MTH_BANK_CODE_RESET        6u
#define MTH_BANK_BINS_RESET        64u
#define MTH_BANK_BIN_OFFSET_RESET  0u
#define MTH_BANK_ROUND_TRIP_RESET  64u
#define MTH_BANK_GUARD_RESET       16u
#define MTH_BANK_GAUGE_RESET       1u
#define MTH_BANK_FIBERS_RESET_D    0x03u
#define MTH_BANK_FIBERS_RESET_S    0x00u
#define MTH_BANK_FADE_RESET        0u
#define MTH_BANK_UNWRAP_RESET      0u
#define MTH_BANK_MOD_DELAY_RESET   64u
#define MTH_BANK_SEARCH_RESET      0x04020810u
#define MTH_BANK_BURST_ENERGY_RESET 0x0100u
#define MTH_BANK_BURST_PEAK_RESET  0x0100u
#define MTH_BANK_CLIP_RESET        16u
#define MTH_BANK_LOOP_RESET        0x2644u
#define MTH_BANK_LASER_RESET       0x04040080u
#define MTH_BANK_LASER_AVERAGE_RESET 6u
#define MTH_BANK_DECIMATE_PAIRS_RESET 1u
#define MTH_BANK_DECIMATE_BINS_RESET 1u
#define MTH_BANK_EVENT_RESET       0x4000u
#define MTH_EVENT_RECORDS_RESET    8u

/* field masks of the bank words */
#define MTH_BANK_CODE_MASK         0x0000000Fu
#define MTH_BANK_BINS_MASK         0x0000FFFFu
#define MTH_BANK_BIN_OFFSET_MASK   0x0000FFFFu
#define MTH_BANK_ROUND_TRIP_MASK   0x0000FFFFu
#define MTH_BANK_GUARD_MASK        0x000000FFu
#define MTH_BANK_GAUGE_MASK        0x0000001Fu
#define MTH_BANK_FIBERS_MASK       0x000000FFu
#define MTH_BANK_FADE_MASK         0x0000FFFFu
#define MTH_BANK_UNWRAP_MASK       0x000000F3u
#define MTH_BANK_MOD_DELAY_MASK    0x0000FFFFu
#define MTH_BANK_SEARCH_MASK       0x0FFFFFFFu
#define MTH_BANK_BURST_ENERGY_MASK 0x0000FFFFu
#define MTH_BANK_BURST_PEAK_MASK   0x0000FFFFu
#define MTH_BANK_CLIP_MASK         0x000003FFu
#define MTH_BANK_LOOP_MASK         0x00007FFFu
#define MTH_BANK_LASER_MASK        0xFFFFFFF1u
#define MTH_BANK_LASER_AVERAGE_MASK 0x0000000Fu
#define MTH_BANK_DECIMATE_PAIRS_MASK 0x000001FFu
#define MTH_BANK_DECIMATE_BINS_MASK 0x0000001Fu
#define MTH_BANK_EVENT_MASK        0x00007FF1u

/* VERSION, release 1.5 */
#define MTH_VERSION_MAJOR_SHIFT    8u
#define MTH_VERSION_MAJOR_MASK     (0xFFu << 8)
#define MTH_VERSION_MINOR_SHIFT    0u
#define MTH_VERSION_MINOR_MASK     0xFFu
#define MTH_RELEASE_MAJOR          1u
#define MTH_RELEASE_MINOR          5u
#define MTH_VERSION_VALUE \
  ((MTH_RELEASE_MAJOR << MTH_VERSION_MAJOR_SHIFT) | (MTH_RELEASE_MINOR << MTH_VERSION_MINOR_SHIFT))

/* CAPS */
#define MTH_CAPS_VARIANT_S         (1u << 0)
#define MTH_CAPS_CODE_LOG2_SHIFT   4u
#define MTH_CAPS_CODE_LOG2_MASK    (0xFu << 4)
#define MTH_CAPS_BINS_SHIFT        16u
#define MTH_CAPS_BINS_MASK         (0xFFFFu << 16)

/* CONTROL */
#define MTH_CONTROL_ENABLE         (1u << 0)
#define MTH_CONTROL_RESYNC         (1u << 1)

/* COMMIT */
#define MTH_COMMIT_PENDING         (1u << 0)
#define MTH_COMMIT_ERROR           (1u << 1)
#define MTH_COMMIT_CAUSE_SHIFT     8u
#define MTH_COMMIT_CAUSE_MASK      (0xFFu << 8)

/* commit causes, the first failed check */
#define MTH_CAUSE_CODE             1u
#define MTH_CAUSE_BINS             2u
#define MTH_CAUSE_GAUGE            3u
#define MTH_CAUSE_WINDOW           4u
#define MTH_CAUSE_SPACING          5u
#define MTH_CAUSE_FIBERS           6u
#define MTH_CAUSE_SHIFT            7u
#define MTH_CAUSE_FRAME            8u
#define MTH_CAUSE_MOD_DELAY        9u
#define MTH_CAUSE_WALK             10u
#define MTH_CAUSE_LASER_AUX        11u
#define MTH_CAUSE_LASER_BANDWIDTH  12u
#define MTH_CAUSE_DECIMATE_PAIRS   13u
#define MTH_CAUSE_DECIMATE_BINS    14u
#define MTH_CAUSE_EVENT_LIMIT      15u
#define MTH_WALK_CLOCKS            4224u
#define MTH_BURST_LATENCY          96u

/* STATUS */
#define MTH_STATUS_RUNNING         (1u << 0)
#define MTH_STATUS_LOST_LOCK       (1u << 1)
#define MTH_STATUS_REF_FAULT       (1u << 2)
#define MTH_STATUS_TIMING_LOCKED   (1u << 3)
#define MTH_STATUS_DMA_IDLE        (1u << 4)

/* UNWRAP */
#define MTH_UNWRAP_ACCUMULATE      (1u << 0)
#define MTH_UNWRAP_HIGHPASS        (1u << 1)
#define MTH_UNWRAP_SHIFT_SHIFT     4u
#define MTH_UNWRAP_SHIFT_MASK      (0xFu << 4)

/* LASER bank word */
#define MTH_LASER_ENABLE           (1u << 0)
#define MTH_LASER_BANDWIDTH_SHIFT  4u
#define MTH_LASER_BANDWIDTH_MASK   (0xFu << 4)
#define MTH_LASER_GAIN_SHIFT       8u
#define MTH_LASER_GAIN_MASK        (0xFFFu << 8)
#define MTH_LASER_AUX_MIN_SHIFT    20u
#define MTH_LASER_AUX_MIN_MASK     (0xFFFu << 20)
#define MTH_LASER_BANDWIDTH_MIN    2u
#define MTH_LASER_BANDWIDTH_MAX    14u
#define MTH_LASER_SHIFT_BASE       8u
#define MTH_LASER_GAIN_ONE         1024u
#define MTH_LASER_AUX_FIBER        7u

/* LASER_AVERAGE bank word, shift k of the frequency average, any value accepted */
#define MTH_LASER_AVERAGE_SHIFT_SHIFT 0u
#define MTH_LASER_AVERAGE_SHIFT_MASK 0xFu

/* DECIMATE_PAIRS, grid pairs M per output period, and DECIMATE_BINS, gauge
   products K per output (a power of two, 1 only in S) */
#define MTH_DECIMATE_PAIRS_SHIFT   0u
#define MTH_DECIMATE_PAIRS_MIN     1u
#define MTH_DECIMATE_PAIRS_MAX     256u
#define MTH_DECIMATE_BINS_SHIFT    0u
#define MTH_DECIMATE_BINS_MAX      16u

/* EVENT bank word: ENABLE, zone size 2^Z outputs, LIMIT records per pair */
#define MTH_EVENT_ENABLE           (1u << 0)
#define MTH_EVENT_ZONE_SHIFT       4u
#define MTH_EVENT_ZONE_MASK        (0xFu << 4)
#define MTH_EVENT_LIMIT_SHIFT      8u
#define MTH_EVENT_LIMIT_MASK       (0x7Fu << 8)
#define MTH_EVENT_LIMIT_MIN        1u
#define MTH_EVENT_LIMIT_MAX        64u
#define MTH_EVENT_ZONES            64u

/* LASER_STATUS, and LASER_FREQ in turns per chip times 2^32 */
#define MTH_LASER_STATUS_LOCKED    (1u << 0)
#define MTH_LASER_STATUS_STAGE_SHIFT 1u
#define MTH_LASER_STATUS_STAGE_MASK (0x3u << 1)
#define MTH_LASER_STATUS_SETTLED   (1u << 3)
#define MTH_LASER_STATUS_MAG_SHIFT 16u
#define MTH_LASER_STATUS_MAG_MASK  (0xFFFFu << 16)
#define MTH_LASER_STAGE_AID        0u
#define MTH_LASER_STAGE_WIDE       1u
#define MTH_LASER_STAGE_NARROW     2u

/* ring */
#define MTH_RING_BASE_LO_MASK      0xFFFFF000u
#define MTH_RING_BASE_HI_MASK      0x000000FFu
#define MTH_RING_SLOT_PAGES_MASK   0x0000FFFFu
#define MTH_GRID_LAUNCH_DELAY_MASK 0x0000FFFFu
#define MTH_LAUNCH_DELAY_MIN       8u

/* event ring, R records of 8 bytes, R a power of two */
#define MTH_EVENT_BASE_LO_MASK     0xFFFFF000u
#define MTH_EVENT_BASE_HI_MASK     0x000000FFu
#define MTH_EVENT_INDEX_MASK       0x0001FFFFu
#define MTH_EVENT_RECORDS_MIN      8u
#define MTH_EVENT_RECORDS_MAX      65536u
#define MTH_EVENT_RECORD_BYTES     8u

/* THRESHOLD */
#define MTH_THRESHOLD_MASK         0x00003FFFu

/* SENSORS, BITMAP and SENSOR */
#define MTH_SENSORS_MASK           0x000001FFu
#define MTH_SENSORS_MAX            256u
#define MTH_BITMAP_WORD_BINS       32u
#define MTH_SENSOR_FIRST_SHIFT     0u
#define MTH_SENSOR_FIRST_MASK      0x000001FFu
#define MTH_SENSOR_SECOND_SHIFT    16u
#define MTH_SENSOR_SECOND_MASK     (0x1FFu << 16)
#define MTH_SENSOR_MASK            (MTH_SENSOR_FIRST_MASK | MTH_SENSOR_SECOND_MASK)
#define MTH_SENSOR_ENTRY(first, second) \
  ((((first) & 0x1FFu) << MTH_SENSOR_FIRST_SHIFT) | (((second) & 0x1FFu) << MTH_SENSOR_SECOND_SHIFT))
#define MTH_REFLECTOR_MAX          512u

/* EPOCH */
#define MTH_EPOCH_ACTIVE_MASK      0x000000FFu
#define MTH_EPOCH_LAYOUT_SHIFT     8u
#define MTH_EPOCH_LAYOUT_MASK      (0xFFu << 8)

/* events, one counter and one IRQ_STATUS bit each */
#define MTH_EV_FRAME               0u
#define MTH_EV_REF_FAULT           1u
#define MTH_EV_LOST_LOCK           2u
#define MTH_EV_LAUNCH_SKIP         3u
#define MTH_EV_MISSING             4u
#define MTH_EV_CLIPPED             5u
#define MTH_EV_JUMP                6u
#define MTH_EV_UNLOCKED            7u
#define MTH_EV_B_WITHOUT_A         8u
#define MTH_EV_A_WITHOUT_B         9u
#define MTH_EV_RING_FULL           10u
#define MTH_EV_OVERFLOW            11u
#define MTH_EV_WRITE_ERROR         12u
#define MTH_EV_LASER               13u
#define MTH_EV_EVENT_GROUP         14u
#define MTH_EV_EVENT_ERROR         15u
#define MTH_EV_EVENT_LIMIT         16u
#define MTH_EV_COUNT               17u

/* frame header, flags in bits [63:48] of beat 0 */
#define MTH_FLAG_INIT              (1u << 0)
#define MTH_FLAG_PPS_FAILED        (1u << 1)
#define MTH_FLAG_REF_FAULT         (1u << 2)
#define MTH_FLAG_ACCUMULATE        (1u << 3)
#define MTH_FLAG_HIGHPASS          (1u << 4)
#define MTH_FLAG_MARKS_CLIPPED     (1u << 5)
#define MTH_FLAG_TWO_TRAILERS      (1u << 6)

/* trailer word, after the last body word */
#define MTH_TRAILER_ENABLED        (1u << 0)
#define MTH_TRAILER_APPLIED        (1u << 1)
#define MTH_TRAILER_DEGRADED       (1u << 2)
#define MTH_TRAILER_LOCK_LOST      (1u << 3)
#define MTH_TRAILER_SKIPPED_A_SHIFT 4u
#define MTH_TRAILER_SKIPPED_A_MASK (0xFFFu << 4)
#define MTH_TRAILER_SKIPPED_B_SHIFT 16u
#define MTH_TRAILER_SKIPPED_B_MASK (0xFFFu << 16)
#define MTH_TRAILER_BYTES          4u

/* second trailer word, after the first, when the frame has two (M above 1) */
#define MTH_SPAN_PAIRS_SHIFT       0u
#define MTH_SPAN_PAIRS_MASK        0xFFFu
#define MTH_SPAN_APPLIED_SHIFT     12u
#define MTH_SPAN_APPLIED_MASK      (0x3FFu << 12)
#define MTH_SPAN_DEGRADED_SHIFT    22u
#define MTH_SPAN_DEGRADED_MASK     (0x3FFu << 22)

/* event record, one 64-bit beat: pair and MORE in the low word, the trigger
   in the high word */
#define MTH_RECORD_PAIR_MASK       0x7FFFFFFFu
#define MTH_RECORD_MORE            (1u << 31)
#define MTH_RECORD_INCREMENT_SHIFT 0u
#define MTH_RECORD_INCREMENT_MASK  0x3FFFu
#define MTH_RECORD_FIBER_SHIFT     14u
#define MTH_RECORD_FIBER_MASK      (0x7u << 14)
#define MTH_RECORD_OUTPUT_SHIFT    17u
#define MTH_RECORD_OUTPUT_MASK     (0x7FFFu << 17)

/* body word of a sensor with an index not below its fiber's mark count */
#define MTH_INVALID_SENSOR_WORD    0x01000000u

#endif
