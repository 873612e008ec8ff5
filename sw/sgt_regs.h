/* Suir-GT register map. */
#ifndef SGT_REGS_H
#define SGT_REGS_H

#include <stdint.h>

/* GLOBAL */
#define SGT_ID                    0x000u
#define SGT_ID_VALUE              0x53475401u
#define SGT_BUILD                 0x004u
#define SGT_BUILD_SOURCES_MASK    0xFFu
#define SGT_BUILD_LOCAL           (1u << 8)
#define SGT_CONTROL               0x008u
#define SGT_CONTROL_RUN           (1u << 0)
#define SGT_CONTROL_TRIGGER_EN    (1u << 1)
#define SGT_COMMAND               0x00Cu
#define SGT_COMMAND_COMMIT        (1u << 0)
#define SGT_COMMAND_RUN_START     (1u << 1)
#define SGT_COMMAND_LOCK_RELEASE  (1u << 2)
#define SGT_COMMAND_CALIBRATE     (1u << 3)
#define SGT_COMMAND_SCALER        (1u << 4)
#define SGT_STATUS                0x010u
#define SGT_STATUS_RUN            (1u << 0)
#define SGT_STATUS_COMMIT_PENDING (1u << 1)
#define SGT_STATUS_SPILL          (1u << 2)
#define SGT_STATUS_BANK_READY     (1u << 3)
#define SGT_STATUS_BANK_OVERWRITE (1u << 4)
#define SGT_NOW_LO                0x014u
#define SGT_NOW_HI                0x018u
#define SGT_PRESET_LO             0x020u
#define SGT_PRESET_HI             0x024u
#define SGT_REF_SOURCE            0x028u
#define SGT_ARRIVAL_WINDOW        0x02Cu
#define SGT_LINK_TIMEOUT          0x030u
#define SGT_TX_SOURCE_ID          0x034u
#define SGT_LATENCY               0x040u
#define SGT_SPACING               0x044u
#define SGT_RECORD_MARKS          0x048u
#define SGT_RECORD_MARKS_HIGH(x)  ((uint32_t)(x) & 0x3FFFu)
#define SGT_RECORD_MARKS_LOW(x)   (((uint32_t)(x) & 0x3FFFu) << 16)

/* SOURCES */
#define SGT_SOURCE_BASE(s)        (0x100u + 0x10u * (uint32_t)(s))
#define SGT_OFFSET(s)             (SGT_SOURCE_BASE(s) + 0x0u)
#define SGT_SOURCE_CFG(s)         (SGT_SOURCE_BASE(s) + 0x4u)
#define SGT_SOURCE_CFG_ENABLE     (1u << 0)
#define SGT_SOURCE_CFG_MULT(x)    (((uint32_t)(x) & 0xFu) << 4)
#define SGT_SOURCE_CFG_HW(x)      (((uint32_t)(x) & 0x3FFu) << 16)
#define SGT_THRESHOLDS(s)         (SGT_SOURCE_BASE(s) + 0x8u)
#define SGT_LATE_TIMEOUT(s)       (SGT_SOURCE_BASE(s) + 0xCu)

/* CONDITIONS */
#define SGT_COND_BASE(c)          (0x200u + 0x20u * (uint32_t)(c))
#define SGT_COND_CFG(c)           (SGT_COND_BASE(c) + 0x00u)
#define SGT_COND_CFG_ENABLE       (1u << 0)
#define SGT_PRESCALE(c)           (SGT_COND_BASE(c) + 0x04u)
#define SGT_CODE(c, k)            (SGT_COND_BASE(c) + 0x08u + 4u * (uint32_t)(k))
#define SGT_CODE_IGNORE           0u
#define SGT_CODE_REQUIRE          1u
#define SGT_CODE_VETO             2u
#define SGT_FLAG_PRESENCE(s)      (4u * (uint32_t)(s) + 0u)
#define SGT_FLAG_MULT(s)          (4u * (uint32_t)(s) + 1u)
#define SGT_FLAG_THRESH0(s)       (4u * (uint32_t)(s) + 2u)
#define SGT_FLAG_THRESH1(s)       (4u * (uint32_t)(s) + 3u)

/* THROTTLE AND SPECIALS */
#define SGT_CHOKE_ENABLE          0x400u
#define SGT_ERROR_ENABLE          0x404u
#define SGT_AUTOCHOKE_PERIOD      0x408u
#define SGT_AUTOCHOKE_MARKS       0x40Cu
#define SGT_AUTOCHOKE_HIGH(x)     ((uint32_t)(x) & 0xFFu)
#define SGT_AUTOCHOKE_LOW(x)      (((uint32_t)(x) & 0xFFu) << 8)
#define SGT_LOCK                  0x410u
#define SGT_EMU_DEPTH(k)          (0x420u + 8u * (uint32_t)(k))
#define SGT_EMU_READOUT(k)        (0x424u + 8u * (uint32_t)(k))
#define SGT_EMU_DEPTH_MAX         64u
#define SGT_EMU_READOUT_MAX       65535u
#define SGT_PERIODIC_A_PERIOD     0x480u
#define SGT_PERIODIC_A_START      0x484u
#define SGT_PERIODIC_A_STOP       0x488u
#define SGT_PERIODIC_B_PERIOD     0x490u
#define SGT_PERIODIC_B_START      0x494u
#define SGT_PERIODIC_B_STOP       0x498u
#define SGT_RANDOM_THRESHOLD      0x4A0u
#define SGT_CALIB_OFFSET          0x4A4u
#define SGT_CALIB_OFFSET_MAX      65535u
#define SGT_CALIB_PERIOD          0x4A8u
#define SGT_SPILL_MODE            0x4ACu
#define SGT_SPILL_PERIOD          0x4B0u
#define SGT_SPILL_LENGTH          0x4B4u
#define SGT_SCALER_PERIOD         0x4B8u

/* STATUS */
#define SGT_SOURCE_STATUS(s)      (0x800u + 4u * (uint32_t)(s))
#define SGT_SOURCE_STATUS_LATE    (1u << 0)
#define SGT_SOURCE_STATUS_DOWN    (1u << 1)
#define SGT_SOURCE_STATUS_WM      (1u << 2)
#define SGT_SOURCE_STATUS_GAP     (1u << 3)
#define SGT_SOURCE_STATUS_LEVEL(v) (((uint32_t)(v) >> 16) & 0x7FFu)

/* SOURCE COUNTERS */
#define SGT_SRC_COUNTER(s, k)     (0x1000u + 0x40u * (uint32_t)(s) + 4u * (uint32_t)(k))
enum sgt_source_counter {
  SGT_SRC_PRIMITIVES = 0,
  SGT_SRC_CRC = 1,
  SGT_SRC_MALFORMED = 2,
  SGT_SRC_ORDER = 3,
  SGT_SRC_RANGE = 4,
  SGT_SRC_OVERFLOW = 5,
  SGT_SRC_SEQUENCE = 6,
  SGT_SRC_LINK_DOWN = 7,
  SGT_SRC_LATE = 8,
  SGT_SRC_REJOIN = 9,
  SGT_SRC_DISCARD = 10
};

/* OUTCOME COUNTERS */
enum sgt_cause {
  SGT_CAUSE_INHIBIT = 0,
  SGT_CAUSE_LATE = 1,
  SGT_CAUSE_SPACING = 2,
  SGT_CAUSE_EMULATOR = 3,
  SGT_CAUSE_FULL = 4,
  SGT_CAUSE_LOCK = 5,
  SGT_CAUSE_ERROR = 6,
  SGT_CAUSE_CHOKE = 7,
  SGT_CAUSE_AUTOCHOKE = 8,
  SGT_CAUSE_BACKPRESSURE = 9,
  SGT_CAUSE_FLUSH = 10,
  SGT_NUM_CAUSES = 11
};
/* dead counters mapped in the Local build, one bit per cause */
#define SGT_LOCAL_CAUSES          ((1u << SGT_CAUSE_INHIBIT) | (1u << SGT_CAUSE_FULL))
#define SGT_REFERENCES            0x1800u
#define SGT_NOMATCH               0x1804u
#define SGT_PRESCALED             0x1808u
#define SGT_ACCEPTED              0x180Cu
#define SGT_DEAD(k)               (0x1810u + 4u * (uint32_t)(k))
#define SGT_REF_SKIPPED           0x1840u
#define SGT_STROBES               0x1844u
#define SGT_RECORDS               0x1848u
#define SGT_COND_RAW(c)           (0x1C00u + 0x40u * (uint32_t)(c))
#define SGT_COND_PRESCALED(c)     (0x1C04u + 0x40u * (uint32_t)(c))
#define SGT_COND_ACCEPTED(c)      (0x1C08u + 0x40u * (uint32_t)(c))
#define SGT_COND_DEAD(c, k)       (0x1C0Cu + 0x40u * (uint32_t)(c) + 4u * (uint32_t)(k))

/* SPECIAL TRIGGER COUNTERS, by trigger type code */
#define SGT_SPECIAL_SENT(t)       (0x1900u + 4u * (uint32_t)(t))
#define SGT_SPECIAL_MERGED(t)     (0x1940u + 4u * (uint32_t)(t))
#define SGT_SPECIAL_SUPPRESSED(t) (0x1980u + 4u * (uint32_t)(t))
#define SGT_SPECIAL_DROPPED(t)    (0x19C0u + 4u * (uint32_t)(t))

/* STATISTICS BANK: latched copy of the counter at address a */
#define SGT_BANK_OFFSET           0x2000u
#define SGT_BANK(a)               ((uint32_t)(a) + SGT_BANK_OFFSET)

/* TRIGGER TYPES */
enum sgt_trigger_type {
  SGT_TYPE_PHYSICS = 0x1,
  SGT_TYPE_PERIODIC_A = 0x2,
  SGT_TYPE_PERIODIC_B = 0x3,
  SGT_TYPE_RANDOM = 0x4,
  SGT_TYPE_CALIBRATION = 0x5,
  SGT_TYPE_SPILL_START = 0x6,
  SGT_TYPE_SPILL_STOP = 0x7,
  SGT_TYPE_SCALER = 0x8,
  SGT_TYPE_CHOKE_ON = 0x9,
  SGT_TYPE_CHOKE_OFF = 0xA,
  SGT_TYPE_ERROR_ON = 0xB,
  SGT_TYPE_ERROR_OFF = 0xC
};

#endif
