/* Register map of the Bargello-BDM burst demodulator (AXI4-Lite, 32-bit). */
#ifndef BGL_BDM_REGS_H
#define BGL_BDM_REGS_H

#include <stdint.h>

/* IDENTIFICATION */
#define BGL_ID                      0x000u /* RO, 0x42474C01 */
#define BGL_ID_VALUE                0x42474C01u
#define BGL_BUILD                   0x004u /* RO */
#define BGL_BUILD_NUM_PATHS_MASK    0x0000000Fu
#define BGL_BUILD_MAX_PATHS_SHIFT   4u

/* CONTROL */
#define BGL_CTRL                    0x008u /* RW, reset 0x00002201 */
#define BGL_CTRL_ENABLE             (1u << 0)
#define BGL_CTRL_CARRIER_SHIFT      4u     /* [7:4] carrier select, latched at each search start */
#define BGL_CTRL_CARRIER_MASK       0x000000F0u
#define BGL_CTRL_ROLLOFF_SHIFT      8u     /* [9:8] 0: 0.05, 1: 0.10, 2: 0.20, 3: 0.35 */
#define BGL_CTRL_M_ACQ_SHIFT        12u    /* [13:12] log2(M_acq): 1, 2 or 3 */
#define BGL_COMMAND                 0x00Cu /* WO, reads 0 */
#define BGL_COMMAND_RESTART         (1u << 0)
#define BGL_COMMAND_STAT_CLEAR      (1u << 1)

/* THRESHOLDS AND LOOPS */
#define BGL_BLOCK_THRESHOLD         0x010u /* RW, [15:0] enter, [31:16] exit, Q0.16 */
#define BGL_AGC                     0x014u /* RW, [15:0] target, [19:16] agc, [23:20] dc, [27:24] reference shift */
#define BGL_SEARCH                  0x018u /* RW, [5:0] frames, [31:16] peak threshold Q8.8 */
#define BGL_SEARCH_WINDOW           0x01Cu /* RW, warm window, FCW units */
#define BGL_TIMING                  0x020u /* RW, reset 0x00000002 */
#define BGL_TIMING_BLOCK_MASK       0x00000003u /* [1:0] log2(L / 64) */
#define BGL_TIMING_SQUARED          (1u << 4)   /* squared envelope at every roll-off, applies at the next restart */
#define BGL_TIMING_ACQ_GAIN         0x024u /* RW, [8:0] kp, [24:16] ki */
#define BGL_TIMING_TRACK_GAIN       0x028u /* RW, [8:0] kp, [24:16] ki */
#define BGL_CARRIER_ACQ_GAIN        0x02Cu /* RW, [8:0] kp, [24:16] ki */
#define BGL_CARRIER_TRACK_GAIN      0x030u /* RW, [8:0] kp, [24:16] ki */
#define BGL_GAIN_MANTISSA_SHIFT     5u     /* gain field: [8:5] mantissa, [4:0] shift */
#define BGL_CARRIER_LOCK            0x034u /* RW, reset 0x20008104 */
#define BGL_CARRIER_LOCK_SEED_MASK  0x0000001Fu /* [4:0] log2 seed block */
#define BGL_CARRIER_LOCK_ENTER_SHIFT 8u    /* [11:8] windows above threshold to enter lock, 0 acts as 1 */
#define BGL_CARRIER_LOCK_LEAVE_SHIFT 12u   /* [15:12] windows below threshold to leave lock, 0 acts as 1 */
#define BGL_CARRIER_LOCK_THRESHOLD_SHIFT 16u /* [31:16] lock threshold */
#define BGL_DEMAP                   0x038u /* RW, [7:0] erasure reliability threshold */
#define BGL_FRAME                   0x03Cu /* RW, [15:0] UW threshold, [19:16] miss limit */
#define BGL_BASE_FCW                0x040u /* RW */
#define BGL_GAP                     0x044u /* RW, [15:0] short gap, ticks */
#define BGL_STORE_ERROR             0x048u /* RW, reset 0x95C39600, error bound of a prediction */
#define BGL_STORE_ERROR_FREQ_MASK   0x0000FFFFu /* [15:0] frequency error, FCW */
#define BGL_STORE_ERROR_DRIFT_SHIFT 16u    /* [31:16] drift error, FCW per tick * 2^16 */
#define BGL_RETRY                   0x04Cu /* RW, [15:0] ticks without frame lock after carrier lock before a retry, 0 off */
#define BGL_TRIAL_DELAY             0x050u /* RW, [23:0] blocked ticks before acquisition trials, 0 off */
#define BGL_TRIAL_PERIOD            0x054u /* RW, [15:0] ticks per acquisition trial */
#define BGL_STORE                   0x058u /* RW, reset 0x0000071A */
#define BGL_STORE_UPDATE_LOG2_MASK  0x0000000Fu /* [3:0] one tracking update every 2^U ticks */
#define BGL_STORE_ALPHA_SHIFT       4u     /* [7:4] frequency gain 2^-alpha */
#define BGL_STORE_BETA_SHIFT        8u     /* [11:8] drift gain 2^-beta */
#define BGL_DIVERSITY               0x05Cu /* RW, reset 0x00000080, diversity build only */
#define BGL_DIVERSITY_TIMEOUT_MASK  0x000001FFu /* [8:0] selector timeout, bytes */
#define BGL_TICK_COUNT              0x060u /* RO, time_tick_i count, wraps at 2^32 */
#define BGL_TIMING_RATE             0x064u /* RW, reset 0x00000240 */
#define BGL_TIMING_RATE_CLAMP_MASK  0x000000FFu /* [7:0] cold-start rate clamp, ppm */
#define BGL_TIMING_RATE_SPAN_SHIFT  8u     /* [9:8] cold slope over 512 << value symbols */
#define BGL_PHASE_GAP               0x068u /* RW, [23:0] longest gap that keeps the held timing phase, ticks */
#define BGL_VERDICT                 0x06Cu /* RW, reset 0x40412414 */
#define BGL_VERDICT_QUALITY_MASK    0x000000FFu /* each field: lowest short-window Es/N0 of an unverified burst, log2 Q4.4 */
#define BGL_VERDICT_BPSK_SHIFT      0u     /* [7:0] BPSK */
#define BGL_VERDICT_QPSK_SHIFT      8u     /* [15:8] QPSK */
#define BGL_VERDICT_8PSK_SHIFT      16u    /* [23:16] 8PSK */
#define BGL_VERDICT_WALK_SHIFT      24u    /* [31:24] largest loop walk of an unverified burst, 256ths of 2 pi/M, 0 off */
#define BGL_VERDICT_WALK_MASK       0xFF000000u

/* INTERRUPTS */
#define BGL_IRQ_STATUS              0x080u /* RW1C, raw and enable */
#define BGL_IRQ_ENABLE              0x084u /* RW, reset 0 */
#define BGL_IRQ_RAW                 0x088u /* RO */
#define BGL_IRQ_FRAME_OVERFLOW      (1u << 0)
#define BGL_IRQ_REPORT_DROP         (1u << 1)
#define BGL_IRQ_CW_FAILED           (1u << 2)
#define BGL_IRQ_BURST_DROPPED       (1u << 3)
#define BGL_IRQ_LOCK(p)             (1u << (4u + 4u * (p)))
#define BGL_IRQ_UNLOCK(p)           (1u << (5u + 4u * (p)))
#define BGL_IRQ_BLOCKAGE(p)         (1u << (6u + 4u * (p)))
#define BGL_IRQ_SLIP(p)             (1u << (7u + 4u * (p)))

/* PATH STATUS AND COUNTERS, one block of 0x40 per path */
#define BGL_PATH(p)                 (0x100u + 0x40u * (p))
#define BGL_PATH_STATE(p)           (BGL_PATH(p) + 0x00u) /* RO */
#define BGL_PATH_STATE_MASK         0x7u
#define BGL_PATH_TIMING_LOCK        (1u << 4)
#define BGL_PATH_CARRIER_LOCK       (1u << 5)
#define BGL_PATH_FRAME_LOCK         (1u << 6)
#define BGL_PATH_BLOCKED            (1u << 7)
#define BGL_PATH_ROTATION_SHIFT     8u
#define BGL_PATH_DECODE_BUSY        (1u << 15)
#define BGL_PATH_FCW(p)             (BGL_PATH(p) + 0x04u) /* RO */
#define BGL_PATH_INTEGRATOR(p)      (BGL_PATH(p) + 0x08u) /* RO */
#define BGL_PATH_SATURATIONS(p)     (BGL_PATH(p) + 0x0Cu) /* RO */
#define BGL_PATH_SAT_MASK(p)        (BGL_PATH(p) + 0x10u) /* RO */
#define BGL_PATH_SAT_MASK_HIGH(p)   (BGL_PATH(p) + 0x14u) /* RO */
#define BGL_PATH_TIMING_RATE(p)     (BGL_PATH(p) + 0x1Cu) /* RO, samples per symbol * 2^26, signed */
#define BGL_PATH_UNVERIFIED(p)      (BGL_PATH(p) + 0x18u) /* RO, unverified verdicts */
#define BGL_PATH_BURSTS(p)          (BGL_PATH(p) + 0x20u) /* RO */
#define BGL_PATH_UW_MISSES(p)       (BGL_PATH(p) + 0x24u)
#define BGL_PATH_HEADER_FAILS(p)    (BGL_PATH(p) + 0x28u)
#define BGL_PATH_SLIPS(p)           (BGL_PATH(p) + 0x2Cu)
#define BGL_PATH_BLOCKAGES(p)       (BGL_PATH(p) + 0x30u)
#define BGL_PATH_COLD_ACQS(p)       (BGL_PATH(p) + 0x34u)
#define BGL_PATH_WARM_ACQS(p)       (BGL_PATH(p) + 0x38u)
#define BGL_PATH_WARM_FAILS(p)      (BGL_PATH(p) + 0x3Cu)

enum bgl_acq_state {
  BGL_ACQ_IDLE = 0,
  BGL_ACQ_COLD = 1,
  BGL_ACQ_WARM = 2,
  BGL_ACQ_SETTLE = 3,
  BGL_ACQ_TRACK = 4,
  BGL_ACQ_BLOCKED = 5
};

/* DECODER COUNTERS */
#define BGL_CW_OK                   0x200u /* RO */
#define BGL_CW_CORRECTED            0x204u
#define BGL_CW_FAILED               0x208u
#define BGL_ERASURES                0x20Cu
#define BGL_FRAME_OVERFLOWS         0x210u
#define BGL_BURSTS_DROPPED          0x214u
#define BGL_REPORTS_DROPPED         0x218u

/* SELECTOR COUNTERS, diversity build only */
#define BGL_SEL_LATE_BYTES          0x21Cu /* RO */
#define BGL_SEL_HEADER_MISMATCHES   0x220u
#define BGL_SEL_OVERFLOWS           0x224u
#define BGL_SEL_ABSENT              0x228u

/* OFFSET STORE WINDOW, entry e (0 to 15) of path p */
#define BGL_STORE_ENTRIES           16u
#define BGL_STORE_ENTRY(p, e)       (0x400u + 0x100u * (p) + 0x10u * (e))
#define BGL_STORE_FCW(p, e)         (BGL_STORE_ENTRY(p, e) + 0x0u) /* RW, signed FCW */
#define BGL_STORE_DRIFT(p, e)       (BGL_STORE_ENTRY(p, e) + 0x4u) /* RW, signed FCW per tick * 2^16 */
#define BGL_STORE_STAMP(p, e)       (BGL_STORE_ENTRY(p, e) + 0x8u) /* RO, tick count of the last write */
#define BGL_STORE_INFO(p, e)        (BGL_STORE_ENTRY(p, e) + 0xCu) /* RW except stale */
#define BGL_STORE_INFO_VALID        (1u << 0)
#define BGL_STORE_INFO_BPSK         (1u << 1) /* order set: modulations of accepted headers */
#define BGL_STORE_INFO_QPSK         (1u << 2)
#define BGL_STORE_INFO_8PSK         (1u << 3)
#define BGL_STORE_INFO_ORDERS_MASK  0x0000000Eu
#define BGL_STORE_INFO_STALE        (1u << 8) /* RO */
#define BGL_STORE_INFO_RATE_SHIFT   12u    /* [31:12] timing rate, as BGL_PATH_TIMING_RATE, RO */
#define BGL_STORE_DRIFT_FRAC_BITS   16u

/* REPORT PACKETS, four beats of 32 bits; beat 0 [29:28] is the packet kind */
#define BGL_REPORT_BEATS            4u
#define BGL_REPORT_KIND_SHIFT       28u
#define BGL_REPORT_KIND_MASK        0x30000000u
#define BGL_REPORT_KIND_PATH        0u
#define BGL_REPORT_KIND_SELECTION   1u     /* diversity build only */
#define BGL_REPORT_COPY_SHIFT       30u    /* selection report beat 0 [31:30] */
#define BGL_REPORT_VERDICT_SHIFT    12u    /* path report beat 1 [13:12] */
#define BGL_REPORT_VERDICT_MASK     0x00003000u

enum bgl_verdict {
  BGL_VERDICT_VERIFIED = 0,
  BGL_VERDICT_UNVERIFIED = 1,
  BGL_VERDICT_SLIPPED = 2
};

enum bgl_sel_copy {
  BGL_SEL_COPY_NONE = 0,
  BGL_SEL_COPY_PATH0 = 1,
  BGL_SEL_COPY_PATH1 = 2,
  BGL_SEL_COPY_MIXED = 3
};

struct bgl_report {
  uint32_t code;      /* [7:0] n, [13:8] p, [16:14] m-1, [20:17] D-1, [24:21] b, [26:25] modulation, [27] path, [29:28] kind 0 */
  uint32_t frame;     /* [11:0] frame counter, [13:12] verdict, [31:16] Es/N0 in dB * 256, signed */
  int32_t frequency;  /* total frequency, cycles per sample * 2^32 */
  uint32_t codewords; /* [9:0] ok, [19:10] corrected, [29:20] failed since the previous report */
};

struct bgl_selection_report {
  uint32_t code;      /* [26:0] as bgl_report, [29:28] kind 1, [31:30] copy used */
  uint32_t frame;     /* [11:0] frame counter */
  uint32_t bytes;     /* [10:0] taken from path 0, [26:16] taken from path 1 */
  uint32_t late;      /* [10:0] late bytes dropped */
};

/* DATA TUSER */
#define BGL_TUSER_CORRECTED_MASK    0x0000FFu
#define BGL_TUSER_ERASURES_SHIFT    8u
#define BGL_TUSER_FAILED            (1u << 16)
#define BGL_TUSER_FRAME_FIRST       (1u << 17)

#endif
