/* Winkler-PCU register map */
#ifndef WK_PCU_REGS_H
#define WK_PCU_REGS_H

#include <stdint.h>

/* Regions, address bits [15:12] */
#define WK_PCU_REGION_SHIFT              12u
#define WK_PCU_REGION_MASK               0xF000u
#define WK_PCU_REGION_GLOBAL             0x0000u
#define WK_PCU_REGION_SENSE              0x1000u
#define WK_PCU_REGION_DROOP              0x2000u
#define WK_PCU_REGION_SPECTRUM           0x3000u
#define WK_PCU_REGION_RESDET             0x4000u
#define WK_PCU_REGION_DAMP               0x5000u
#define WK_PCU_REGION_TELEM              0x6000u
#define WK_PCU_REGION_CAP                0x7000u
#define WK_PCU_REGION_ALLOC              0x8000u
#define WK_PCU_REGION_DVFS               0x9000u
#define WK_PCU_REGION_LOG                0xA000u
#define WK_PCU_REGION_LDO                0xB000u
#define WK_PCU_REGION_PHASE              0xC000u
#define WK_PCU_REGION_SHARE              0xD000u

/* Global region */
#define WK_PCU_ID                        0x0000u
#define WK_PCU_ID_VALUE                  0x574B5043u
#define WK_PCU_BUILD                     0x0004u
#define WK_PCU_BUILD_CORES_SHIFT         0u
#define WK_PCU_BUILD_CORES_MASK          0x000000FFu
#define WK_PCU_BUILD_SITES_SHIFT         8u
#define WK_PCU_BUILD_SITES_MASK          0x0000FF00u
#define WK_PCU_BUILD_BINS_SHIFT          16u
#define WK_PCU_BUILD_BINS_MASK           0x00FF0000u
#define WK_PCU_BUILD_MINOR_SHIFT         24u
#define WK_PCU_BUILD_MINOR_MASK          0x0F000000u
#define WK_PCU_BUILD_MINOR_VALUE         3u
#define WK_PCU_BUILD_MAJOR_SHIFT         28u
#define WK_PCU_BUILD_MAJOR_MASK          0xF0000000u
#define WK_PCU_BUILD_MAJOR_VALUE         1u
#define WK_PCU_IRQ_STATUS                0x0008u
#define WK_PCU_IRQ_ENABLE                0x000Cu
#define WK_PCU_IRQ_MASK                  0x00007FFFu
#define WK_PCU_IRQ_SENSE_FAULT           (1u << 0)
#define WK_PCU_IRQ_DVFS_FAULT            (1u << 1)
#define WK_PCU_IRQ_DROOP_ESCALATE        (1u << 2)
#define WK_PCU_IRQ_PERIOD                (1u << 3)
#define WK_PCU_IRQ_RESONANCE             (1u << 4)
#define WK_PCU_IRQ_SWEEP_DONE            (1u << 5)
#define WK_PCU_IRQ_THERMAL               (1u << 6)
#define WK_PCU_IRQ_LIMIT                 (1u << 7)
#define WK_PCU_IRQ_LOG                   (1u << 8)
#define WK_PCU_IRQ_LOG_DROP              (1u << 9)
#define WK_PCU_IRQ_NO_SNAPSHOT           (1u << 10)
#define WK_PCU_IRQ_LDO_FAULT             (1u << 11)
#define WK_PCU_IRQ_PHASE_LOST            (1u << 12)
#define WK_PCU_IRQ_SHARE_CONTACT         (1u << 13)
#define WK_PCU_IRQ_SHARE_FLOOR           (1u << 14)
#define WK_PCU_COMMIT                    0x0010u
#define WK_PCU_COMMIT_SPECTRUM           (1u << 0)
#define WK_PCU_COMMIT_LOOP               (1u << 1)
#define WK_PCU_TIMESTAMP_LO              0x0018u
#define WK_PCU_TIMESTAMP_HI              0x001Cu
#define WK_PCU_THERMAL                   0x0020u
#define WK_PCU_THERMAL_TRIP              (1u << 0)

/* Sense region, one block per site */
#define WK_PCU_SITE_STRIDE               32u
#define WK_PCU_SITE_CTRL(s)              (0x1000u + WK_PCU_SITE_STRIDE * (s))
#define WK_PCU_SITE_CTRL_ENABLE          (1u << 0)
#define WK_PCU_SITE_CTRL_HOME_SHIFT      4u
#define WK_PCU_SITE_CTRL_HOME_MASK       0x00000070u
#define WK_PCU_SITE_CAL(s)               (0x1004u + WK_PCU_SITE_STRIDE * (s))
#define WK_PCU_SITE_CAL_OFFSET_SHIFT     0u
#define WK_PCU_SITE_CAL_OFFSET_MASK      0x000007FFu
#define WK_PCU_SITE_CAL_GAIN_SHIFT       16u
#define WK_PCU_SITE_CAL_GAIN_MASK        0x3FFF0000u
#define WK_PCU_SITE_CAL_GAIN_RESET       0x1000u
#define WK_PCU_SITE_THRESH(s)            (0x1008u + WK_PCU_SITE_STRIDE * (s))
#define WK_PCU_SITE_THRESH1_SHIFT        0u
#define WK_PCU_SITE_THRESH1_MASK         0x00000FFFu
#define WK_PCU_SITE_THRESH2_SHIFT        16u
#define WK_PCU_SITE_THRESH2_MASK         0x0FFF0000u
#define WK_PCU_SITE_HYST(s)              (0x100Cu + WK_PCU_SITE_STRIDE * (s))
#define WK_PCU_SITE_HYST1_SHIFT          0u
#define WK_PCU_SITE_HYST1_MASK           0x00000FFFu
#define WK_PCU_SITE_HYST2_SHIFT          16u
#define WK_PCU_SITE_HYST2_MASK           0x0FFF0000u
#define WK_PCU_SITE_STATUS(s)            (0x1010u + WK_PCU_SITE_STRIDE * (s))
#define WK_PCU_SITE_STATUS_LEVEL_SHIFT   0u
#define WK_PCU_SITE_STATUS_LEVEL_MASK    0x00000003u
#define WK_PCU_SITE_STATUS_FAULT         (1u << 2)
#define WK_PCU_SITE_STATUS_SAMPLE_SHIFT  4u
#define WK_PCU_SITE_STATUS_SAMPLE_MASK   0x0000FFF0u
#define WK_PCU_FAULT_MISS_LIMIT          0x1800u
#define WK_PCU_FAULT_STUCK_LIMIT         0x1804u
#define WK_PCU_FAULT_GOOD_LIMIT          0x1808u
#define WK_PCU_FAULT_LIMIT_MASK          0x0000FFFFu
#define WK_PCU_FAULT_MISS_STATUS         0x1810u
#define WK_PCU_FAULT_STUCK_STATUS        0x1814u
#define WK_PCU_FAULT_LIVE                0x1818u

/* Droop region */
#define WK_PCU_SITE_MASK_STRIDE          4u
#define WK_PCU_SITE_MASK(s)              (0x2000u + WK_PCU_SITE_MASK_STRIDE * (s))
#define WK_PCU_SITE_MASK_DOMAINS_MASK    0x000000FFu
#define WK_PCU_DROOP_ESC_TIME            0x2100u
#define WK_PCU_DROOP_HOLD_TIME           0x2104u
#define WK_PCU_DROOP_TIME_MASK           0x0000FFFFu
#define WK_PCU_DROOP_LEVEL               0x2108u
#define WK_PCU_DROOP_LEVEL_SHIFT(d)      (2u * (d))
#define WK_PCU_DROOP_LEVEL_MASK(d)       (0x3u << (2u * (d)))
#define WK_PCU_DROOP_ESC_STATUS          0x210Cu
#define WK_PCU_DROOP_ESC_STATUS_MASK     0x000000FFu

/* Spectrum region, entry i = 16 s + b */
#define WK_PCU_ENTRY(s, b)               (16u * (s) + (b))
#define WK_PCU_SPEC_CTRL                 0x3000u
#define WK_PCU_SPEC_CTRL_BLOCK_LOG_SHIFT 0u
#define WK_PCU_SPEC_CTRL_BLOCK_LOG_MASK  0x0000000Fu
#define WK_PCU_SPEC_CTRL_WINDOW          (1u << 4)
#define WK_PCU_SPEC_CTRL_DECIM_SHIFT     8u
#define WK_PCU_SPEC_CTRL_DECIM_MASK      0x00007F00u
#define WK_PCU_SPEC_STATUS               0x3004u
#define WK_PCU_SPEC_STATUS_PENDING       (1u << 0)
#define WK_PCU_SPEC_STATUS_TAG_SHIFT     8u
#define WK_PCU_SPEC_STATUS_TAG_MASK      0x0000FF00u
#define WK_PCU_SPEC_ACTIVE               0x3008u
#define WK_PCU_BLOCK_COUNT               0x300Cu
#define WK_PCU_BIN_STRIDE                4u
#define WK_PCU_BIN_WORD(i)               (0x3400u + WK_PCU_BIN_STRIDE * (i))
#define WK_PCU_BIN_WORD_WORD_MASK        0x00FFFFFFu
#define WK_PCU_BIN_WORD_ENABLE           (1u << 31)
#define WK_PCU_BIN_POWER(i)              (0x3800u + WK_PCU_BIN_STRIDE * (i))
#define WK_PCU_POWER_WORD_MASK           0x0000FFFFu
#define WK_PCU_POWER_TAG_SHIFT           16u
#define WK_PCU_POWER_TAG_MASK            0x00FF0000u
#define WK_PCU_POWER_OK                  (1u << 24)
#define WK_PCU_POWER_ARRIVED             (1u << 25)
#define WK_PCU_WIDE_STRIDE               4u
#define WK_PCU_WIDE_POWER(s)             (0x3C00u + WK_PCU_WIDE_STRIDE * (s))

/* Detection region */
#define WK_PCU_RES_CTRL                  0x4000u
#define WK_PCU_RES_CTRL_SHIFT_MASK       0x00000007u
#define WK_PCU_RES_SET                   0x4004u
#define WK_PCU_RES_CLEAR                 0x4008u
#define WK_PCU_RES_THRESH_MASK           0x0000FFFFu
#define WK_PCU_RES_COUNT_SHIFT           16u
#define WK_PCU_RES_COUNT_MASK            0x00FF0000u
#define WK_PCU_RES_FLAGS                 0x400Cu
#define WK_PCU_SWEEP_CTRL                0x4010u
#define WK_PCU_SWEEP_CTRL_SITE_SHIFT     0u
#define WK_PCU_SWEEP_CTRL_SITE_MASK      0x0000000Fu
#define WK_PCU_SWEEP_CTRL_BIN_SHIFT      4u
#define WK_PCU_SWEEP_CTRL_BIN_MASK       0x000000F0u
#define WK_PCU_SWEEP_CTRL_DWELL_SHIFT    8u
#define WK_PCU_SWEEP_CTRL_DWELL_MASK     0x0000FF00u
#define WK_PCU_SWEEP_START               0x4014u
#define WK_PCU_SWEEP_STEP                0x4018u
#define WK_PCU_SWEEP_WORD_MASK           0x00FFFFFFu
#define WK_PCU_SWEEP_COUNT               0x401Cu
#define WK_PCU_SWEEP_COUNT_MASK          0x00000FFFu
#define WK_PCU_SWEEP_CMD                 0x4020u
#define WK_PCU_SWEEP_CMD_START           (1u << 0)
#define WK_PCU_SWEEP_PEAK_WORD           0x4024u
#define WK_PCU_SWEEP_PEAK_POWER          0x4028u
#define WK_PCU_RES_FLOOR                 0x402Cu
#define WK_PCU_RES_FLOOR_MASK            0x0000FFFFu
#define WK_PCU_RES_SITE_STRIDE           4u
#define WK_PCU_RES_BIN_FLAGS(s)          (0x4100u + WK_PCU_RES_SITE_STRIDE * (s))
#define WK_PCU_RES_AVG(i)                (0x4400u + WK_PCU_BIN_STRIDE * (i))
#define WK_PCU_RES_AVG_MASK              0x0000FFFFu
#define WK_PCU_RES_AVG_FLAG              (1u << 16)

/* Damping region, set t (0 normal, 1 tight) of domain d */
#define WK_PCU_DAMP_CTRL                 0x5000u
#define WK_PCU_DAMP_CTRL_ENABLE_MASK     0x000000FFu
#define WK_PCU_DAMP_PULSE                0x5004u
#define WK_PCU_DAMP_PULSE_LENGTH_SHIFT   0u
#define WK_PCU_DAMP_PULSE_LENGTH_MASK    0x000000FFu
#define WK_PCU_DAMP_PULSE_LSPREAD_SHIFT  8u
#define WK_PCU_DAMP_PULSE_LSPREAD_MASK   0x0000FF00u
#define WK_PCU_DAMP_PULSE_DSPREAD_SHIFT  16u
#define WK_PCU_DAMP_PULSE_DSPREAD_MASK   0x00FF0000u
#define WK_PCU_DAMP_TIGHT                0x5008u
#define WK_PCU_DAMP_SET(d, t)            (0x5100u + 32u * (d) + 16u * (t))
#define WK_PCU_DAMP_RATE(d, t)           (WK_PCU_DAMP_SET(d, t) + 0x0u)
#define WK_PCU_DAMP_RATE_MAIN_SHIFT      0u
#define WK_PCU_DAMP_RATE_MAIN_MASK       0x000003FFu
#define WK_PCU_DAMP_RATE_PEAK_SHIFT      16u
#define WK_PCU_DAMP_RATE_PEAK_MASK       0x03FF0000u
#define WK_PCU_DAMP_MAIN_DEPTH(d, t)     (WK_PCU_DAMP_SET(d, t) + 0x4u)
#define WK_PCU_DAMP_PEAK_DEPTH(d, t)     (WK_PCU_DAMP_SET(d, t) + 0x8u)
#define WK_PCU_DAMP_DEPTH_MASK           0x000FFFFFu

/* Telemetry region */
#define WK_PCU_TELEM_WEIGHT              0x6000u
#define WK_PCU_TELEM_WEIGHT_SHIFT(k)     (4u * (k))
#define WK_PCU_TELEM_WEIGHT_MASK(k)      (0xFu << (4u * (k)))
#define WK_PCU_TELEM_WINDOW              0x6004u
#define WK_PCU_TELEM_WINDOW_SHORT_SHIFT  0u
#define WK_PCU_TELEM_WINDOW_SHORT_MASK   0x0000001Fu
#define WK_PCU_TELEM_WINDOW_LONG_SHIFT   8u
#define WK_PCU_TELEM_WINDOW_LONG_MASK    0x00001F00u
#define WK_PCU_TELEM_WINDOW_CURRENT_SHIFT 16u
#define WK_PCU_TELEM_WINDOW_CURRENT_MASK 0x001F0000u
#define WK_PCU_THERM_CTRL                0x6008u
#define WK_PCU_THERM_CTRL_ENABLE_MASK    0x000000FFu
#define WK_PCU_THERM_LIMIT               0x600Cu
#define WK_PCU_THERM_LIMIT_TRIP_SHIFT    0u
#define WK_PCU_THERM_LIMIT_TRIP_MASK     0x000003FFu
#define WK_PCU_THERM_LIMIT_HYST_SHIFT    16u
#define WK_PCU_THERM_LIMIT_HYST_MASK     0x03FF0000u
#define WK_PCU_THERM_STATUS              0x6010u
#define WK_PCU_THERM_STATUS_HOT_MASK     0x000000FFu
#define WK_PCU_THERM_STATUS_TRIP         (1u << 8)
#define WK_PCU_TELEM_PERIODS             0x6014u
#define WK_PCU_ENERGY_LO                 0x6018u
#define WK_PCU_ENERGY_HI                 0x601Cu
#define WK_PCU_PERIOD_ENERGY             0x6020u
#define WK_PCU_PERIOD_CURRENT            0x6024u
#define WK_PCU_POWER_SHORT               0x6028u
#define WK_PCU_POWER_LONG                0x602Cu
#define WK_PCU_CURRENT_AVG               0x6030u
#define WK_PCU_DOMAIN_ENERGY(d)          (0x6100u + WK_PCU_DOMAIN_STRIDE * (d))
#define WK_PCU_DOMAIN_ENERGY_MASK        0x007FFFFFu

/* Capping region, limiter j: 0 short power, 1 long power, 2 current */
#define WK_PCU_CAP_STRIDE                16u
#define WK_PCU_CAP_LIMIT(j)              (0x7000u + WK_PCU_CAP_STRIDE * (j))
#define WK_PCU_CAP_LIMIT_MASK            0x003FFFFFu
#define WK_PCU_CAP_LIMIT_ENABLE          (1u << 31)
#define WK_PCU_CAP_KP(j)                 (0x7004u + WK_PCU_CAP_STRIDE * (j))
#define WK_PCU_CAP_KP_MASK               0x0000FFFFu
#define WK_PCU_CAP_KI(j)                 (0x7008u + WK_PCU_CAP_STRIDE * (j))
#define WK_PCU_CAP_KI_MASK               0x0000FFFFu
#define WK_PCU_CAP_KI_SHIFT_SHIFT        16u
#define WK_PCU_CAP_KI_SHIFT_MASK         0x001F0000u
#define WK_PCU_CAP_OUTPUT(j)             (0x700Cu + WK_PCU_CAP_STRIDE * (j))
#define WK_PCU_CAP_EMERGENCY             0x7040u
#define WK_PCU_CAP_STATUS                0x7044u
#define WK_PCU_CAP_STATUS_BUDGET_MASK    0x003FFFFFu
#define WK_PCU_CAP_STATUS_BINDING_SHIFT  24u
#define WK_PCU_CAP_STATUS_BINDING_MASK   0x07000000u
#define WK_PCU_CAP_INTEGRAL(j)           (0x7050u + 4u * (j))

/* Allocation region */
#define WK_PCU_BUDGET_CEIL               0x8000u
#define WK_PCU_BUDGET_MASK               0x003FFFFFu
#define WK_PCU_BOOST_QUANTUM             0x8004u
#define WK_PCU_BOOST_QUANTUM_MASK        0x0000FFFFu
#define WK_PCU_ALLOC_STATUS              0x8008u
#define WK_PCU_ALLOC_STATUS_SCALED       (1u << 0)
#define WK_PCU_ALLOC_STATUS_CYCLES_SHIFT 16u
#define WK_PCU_ALLOC_STATUS_CYCLES_MASK  0x0FFF0000u
#define WK_PCU_GRANT_SUM                 0x800Cu
#define WK_PCU_BUDGET                    0x8010u
#define WK_PCU_CORE_STRIDE               4u
#define WK_PCU_CORE_MIN(c)               (0x8100u + WK_PCU_CORE_STRIDE * (c))
#define WK_PCU_CORE_MIN_MASK             0x0000FFFFu
#define WK_PCU_CORE_WEIGHT(c)            (0x8200u + WK_PCU_CORE_STRIDE * (c))
#define WK_PCU_CORE_WEIGHT_MASK          0x000000FFu
#define WK_PCU_CORE_WEIGHT_RESET         1u
#define WK_PCU_CORE_GRANT(c)             (0x8300u + WK_PCU_CORE_STRIDE * (c))
#define WK_PCU_CORE_GRANT_MASK           0x0000FFFFu
#define WK_PCU_DOMAIN_STRIDE             4u
#define WK_PCU_DOMAIN_TARGET(d)          (0x8400u + WK_PCU_DOMAIN_STRIDE * (d))
#define WK_PCU_DOMAIN_TARGET_LEVEL_SHIFT 0u
#define WK_PCU_DOMAIN_TARGET_LEVEL_MASK  0x00000007u
#define WK_PCU_DOMAIN_TARGET_REQ_SHIFT   4u
#define WK_PCU_DOMAIN_TARGET_REQ_MASK    0x00000070u

/* DVFS region */
#define WK_PCU_DVFS_CTRL                 0x9000u
#define WK_PCU_DVFS_CTRL_ENABLE          (1u << 0)
#define WK_PCU_DVFS_STATUS               0x9004u
#define WK_PCU_DVFS_STATUS_BUSY_SHIFT    0u
#define WK_PCU_DVFS_STATUS_BUSY_MASK     0x000000FFu
#define WK_PCU_DVFS_STATUS_ACTIVE        (1u << 8)
#define WK_PCU_DVFS_STATUS_VF_PENDING    (1u << 9)
#define WK_PCU_DVFS_FAULT                0x9008u
#define WK_PCU_DVFS_FAULT_MASK           0x000000FFu
#define WK_PCU_DVFS_STRAY                0x900Cu
#define WK_PCU_DVFS_STRAY_MASK           0x0000FFFFu
#define WK_PCU_DVFS_ACCEPT_TIMEOUT       0x9010u
#define WK_PCU_DVFS_RESPONSE_TIMEOUT     0x9014u
#define WK_PCU_DVFS_TIMEOUT_MASK         0x00FFFFFFu
#define WK_PCU_DVFS_BOOT_VID             0x9018u
#define WK_PCU_DVFS_BOOT_VID_MASK        0x000000FFu
#define WK_PCU_VF_COMMIT                 0x901Cu
#define WK_PCU_VF_COMMIT_GO              (1u << 0)
#define WK_PCU_DOMAIN_STATE(d)           (0x9020u + WK_PCU_DOMAIN_STRIDE * (d))
#define WK_PCU_DOMAIN_STATE_VID_SHIFT    0u
#define WK_PCU_DOMAIN_STATE_VID_MASK     0x000000FFu
#define WK_PCU_DOMAIN_STATE_RATIO_SHIFT  8u
#define WK_PCU_DOMAIN_STATE_RATIO_MASK   0x00003F00u
#define WK_PCU_DOMAIN_STATE_VID_KNOWN    (1u << 16)
#define WK_PCU_DOMAIN_STATE_RATIO_KNOWN  (1u << 17)
#define WK_PCU_DOMAIN_STATE_FAULT        (1u << 18)
#define WK_PCU_DOMAIN_STATE_CAUSE_SHIFT  19u
#define WK_PCU_DOMAIN_STATE_CAUSE_MASK   0x00380000u
#define WK_PCU_DOMAIN_STATE_BUSY         (1u << 22)
#define WK_PCU_DOMAIN_STATE_TARGET_SHIFT 24u
#define WK_PCU_DOMAIN_STATE_TARGET_MASK  0x07000000u
#define WK_PCU_VF_STRIDE                 8u
#define WK_PCU_VF_LEVEL(l)               (0x9100u + WK_PCU_VF_STRIDE * (l))
#define WK_PCU_VF_LEVEL_VID_SHIFT        0u
#define WK_PCU_VF_LEVEL_VID_MASK         0x000000FFu
#define WK_PCU_VF_LEVEL_RATIO_SHIFT      8u
#define WK_PCU_VF_LEVEL_RATIO_MASK       0x00003F00u
#define WK_PCU_VF_POWER(l)               (0x9104u + WK_PCU_VF_STRIDE * (l))
#define WK_PCU_VF_POWER_POWER_SHIFT      0u
#define WK_PCU_VF_POWER_POWER_MASK       0x0000FFFFu
#define WK_PCU_VF_POWER_SCALE_SHIFT      16u
#define WK_PCU_VF_POWER_SCALE_MASK       0xFFFF0000u

/* Event log region */
#define WK_PCU_LOG_DATA_LO               0xA000u
#define WK_PCU_LOG_DATA_HI               0xA004u
#define WK_PCU_LOG_COUNT                 0xA008u
#define WK_PCU_LOG_COUNT_MASK            0x000000FFu
#define WK_PCU_LOG_DROP                  0xA00Cu
#define WK_PCU_LOG_NO_SNAPSHOT           0xA010u
#define WK_PCU_LOG_COUNTER_MASK          0x0000FFFFu
#define WK_PCU_SNAP_RELEASE              0xA014u
#define WK_PCU_SNAP_RELEASE_SLOT_MASK    0x000000FFu
#define WK_PCU_SNAP_STATUS               0xA018u
#define WK_PCU_SNAP_STATUS_RESERVED_SHIFT 0u
#define WK_PCU_SNAP_STATUS_RESERVED_MASK 0x000001FFu
#define WK_PCU_SNAP_STATUS_READ_SHIFT    16u
#define WK_PCU_SNAP_STATUS_READ_MASK     0x01FF0000u
#define WK_PCU_SNAP_STATUS_COPY_BUSY     (1u << 31)
#define WK_PCU_SNAP_INFO                 0xA01Cu
#define WK_PCU_SNAP_INFO_WORDS_SHIFT     0u
#define WK_PCU_SNAP_INFO_WORDS_MASK      0x000000FFu
#define WK_PCU_SNAP_INFO_SLOTS_SHIFT     16u
#define WK_PCU_SNAP_INFO_SLOTS_MASK      0x01FF0000u
#define WK_PCU_SNAP_WORD(a)              (0xA400u + 4u * (a))
#define WK_PCU_SNAP_WORDS                256u

/* LDO region */
#define WK_PCU_LDO_CTRL                  0xB000u
#define WK_PCU_LDO_CTRL_ENABLE           (1u << 0)
#define WK_PCU_LDO_CTRL_DROOP_LEVEL_SHIFT 8u
#define WK_PCU_LDO_CTRL_DROOP_LEVEL_MASK 0x00000300u
#define WK_PCU_LDO_HEADROOM              0xB004u
#define WK_PCU_LDO_HEADROOM_MASK         0x000000FFu
#define WK_PCU_LDO_SWITCH                0xB008u
#define WK_PCU_LDO_SWITCH_MASK           0x000000FFu
#define WK_PCU_LDO_VID_MIN               0xB00Cu
#define WK_PCU_LDO_VID_MIN_MASK          0x000000FFu
#define WK_PCU_LDO_FAULT                 0xB010u
#define WK_PCU_LDO_FAULT_HI              0xB014u
#define WK_PCU_LDO_FAULT_CORES           32u
#define WK_PCU_LDO_HELD_VID(d)           (0xB020u + WK_PCU_DOMAIN_STRIDE * (d))
#define WK_PCU_LDO_HELD_VID_MASK         0x000000FFu
#define WK_PCU_LDO_HELD_VID_RESET        255u
#define WK_PCU_LDO_CORE(c)               (0xB100u + WK_PCU_CORE_STRIDE * (c))
#define WK_PCU_LDO_CORE_ENABLE           (1u << 0)
#define WK_PCU_LDO_CORE_TRIM_SHIFT       8u
#define WK_PCU_LDO_CORE_TRIM_MASK        0x00003F00u
#define WK_PCU_LDO_CORE_STATE(c)         (0xB200u + WK_PCU_CORE_STRIDE * (c))
#define WK_PCU_LDO_CORE_STATE_SETPOINT_SHIFT 0u
#define WK_PCU_LDO_CORE_STATE_SETPOINT_MASK 0x000000FFu
#define WK_PCU_LDO_CORE_STATE_REGULATE   (1u << 8)
#define WK_PCU_LDO_CORE_STATE_FAULT      (1u << 9)
#define WK_PCU_LDO_CORE_STATE_SWITCHED   (1u << 10)
#define WK_PCU_LDO_CORE_STATE_HELD_SHIFT 16u
#define WK_PCU_LDO_CORE_STATE_HELD_MASK  0x00FF0000u

/* Phase region, tracker of site s */
#define WK_PCU_PHASE_CTRL                0xC000u
#define WK_PCU_PHASE_CTRL_ENABLE         (1u << 0)
#define WK_PCU_PHASE_SITE_EN             0xC004u
#define WK_PCU_PHASE_SITE_EN_MASK        0x0000FFFFu
#define WK_PCU_STRETCH_LEAD              0xC008u
#define WK_PCU_STRETCH_LEAD_MASK         0x000000FFu
#define WK_PCU_STRETCH_WIDTH             0xC00Cu
#define WK_PCU_STRETCH_WIDTH_MASK        0x000000FFu
#define WK_PCU_STRETCH_WIDTH_RESET       64u
#define WK_PCU_PHASE_LOOP                0xC010u
#define WK_PCU_PHASE_LOOP_DCS_SHIFT      0u
#define WK_PCU_PHASE_LOOP_DCS_MASK       0x0000000Fu
#define WK_PCU_PHASE_LOOP_DCS_RESET      8u
#define WK_PCU_PHASE_LOOP_LPO_SHIFT      8u
#define WK_PCU_PHASE_LOOP_LPO_MASK       0x00001F00u
#define WK_PCU_PHASE_LOOP_LPO_RESET      3u
#define WK_PCU_PHASE_LOOP_KPO_SHIFT      16u
#define WK_PCU_PHASE_LOOP_KPO_MASK       0x001F0000u
#define WK_PCU_PHASE_LOOP_KPO_RESET      6u
#define WK_PCU_PHASE_LOOP_KIO_SHIFT      24u
#define WK_PCU_PHASE_LOOP_KIO_MASK       0x1F000000u
#define WK_PCU_PHASE_LOOP_KIO_RESET      11u
#define WK_PCU_PHASE_RANGE               0xC014u
#define WK_PCU_PHASE_RANGE_MASK          0x0000FFFFu
#define WK_PCU_PHASE_RANGE_RESET         256u
#define WK_PCU_PHASE_AMP                 0xC018u
#define WK_PCU_PHASE_AMP_MASK            0x0000FFFFu
#define WK_PCU_PHASE_AMP_RESET           1024u
#define WK_PCU_PHASE_SETTLE              0xC01Cu
#define WK_PCU_PHASE_SETTLE_MASK         0x0000FFFFu
#define WK_PCU_PHASE_SETTLE_RESET        2048u
#define WK_PCU_PHASE_LOCK                0xC020u
#define WK_PCU_PHASE_LOCK_LOCKN_SHIFT    0u
#define WK_PCU_PHASE_LOCK_LOCKN_MASK     0x0000FFFFu
#define WK_PCU_PHASE_LOCK_LOCKN_RESET    1024u
#define WK_PCU_PHASE_LOCK_UNLOCKN_SHIFT  16u
#define WK_PCU_PHASE_LOCK_UNLOCKN_MASK   0xFFFF0000u
#define WK_PCU_PHASE_LOCK_UNLOCKN_RESET  512u
#define WK_PCU_PHASE_SITE_STRIDE         16u
#define WK_PCU_PHASE_STATE(s)            (0xC100u + WK_PCU_PHASE_SITE_STRIDE * (s))
#define WK_PCU_PHASE_STATE_RUNNING       (1u << 0)
#define WK_PCU_PHASE_STATE_LOCKED        (1u << 1)
#define WK_PCU_PHASE_STATE_SETTLED       (1u << 2)
#define WK_PCU_PHASE_STATE_SEEDING       (1u << 3)
#define WK_PCU_PHASE_STATE_BIN_SHIFT     8u
#define WK_PCU_PHASE_STATE_BIN_MASK      0x00000F00u
#define WK_PCU_PHASE_FREQ(s)             (0xC104u + WK_PCU_PHASE_SITE_STRIDE * (s))
#define WK_PCU_PHASE_AMP_I(s)            (0xC108u + WK_PCU_PHASE_SITE_STRIDE * (s))

/* Sharing region, and the coordinator's entry of socket s */
#define WK_PCU_SHARE_CTRL                0xD000u
#define WK_PCU_SHARE_CTRL_ENABLE         (1u << 0)
#define WK_PCU_SHARE_PLATFORM            0xD004u
#define WK_PCU_SHARE_PLATFORM_MASK       0x01FFFFFFu
#define WK_PCU_SHARE_FLOOR               0xD008u
#define WK_PCU_SHARE_VALUE_MASK          0x003FFFFFu
#define WK_PCU_SHARE_WEIGHT              0xD00Cu
#define WK_PCU_SHARE_WEIGHT_MASK         0x000000FFu
#define WK_PCU_SHARE_WEIGHT_RESET        1u
#define WK_PCU_SHARE_EPOCH               0xD010u
#define WK_PCU_SHARE_EPOCH_MASK          0x000000FFu
#define WK_PCU_SHARE_EPOCH_RESET         8u
#define WK_PCU_SHARE_TIMEOUT             0xD014u
#define WK_PCU_SHARE_TIMEOUT_MASK        0x0000003Fu
#define WK_PCU_SHARE_TIMEOUT_RESET       16u
#define WK_PCU_SHARE_RETRY               0xD018u
#define WK_PCU_SHARE_RETRY_MASK          0x000000FFu
#define WK_PCU_SHARE_RETRY_RESET         4u
#define WK_PCU_SHARE_LOSS                0xD01Cu
#define WK_PCU_SHARE_LOSS_MASK           0x000000FFu
#define WK_PCU_SHARE_LOSS_RESET          12u
#define WK_PCU_SHARE_STRAPS              0xD020u
#define WK_PCU_SHARE_STRAPS_ID_SHIFT     0u
#define WK_PCU_SHARE_STRAPS_ID_MASK      0x0000000Fu
#define WK_PCU_SHARE_STRAPS_COUNT_SHIFT  4u
#define WK_PCU_SHARE_STRAPS_COUNT_MASK   0x000000F0u
#define WK_PCU_SHARE_STRAPS_STRAP        (1u << 8)
#define WK_PCU_SHARE_STRAPS_ERROR        (1u << 9)
#define WK_PCU_SHARE_STRAPS_SOCKETS_SHIFT 16u
#define WK_PCU_SHARE_STRAPS_SOCKETS_MASK 0x000F0000u
#define WK_PCU_SHARE_S                   0xD024u
#define WK_PCU_SHARE_H                   0xD028u
#define WK_PCU_SHARE_D                   0xD02Cu
#define WK_PCU_SHARE_MEMBER              0xD030u
#define WK_PCU_SHARE_MEMBER_STATE_SHIFT  0u
#define WK_PCU_SHARE_MEMBER_STATE_MASK   0x00000003u
#define WK_PCU_SHARE_MEMBER_SEQ_SHIFT    4u
#define WK_PCU_SHARE_MEMBER_SEQ_MASK     0x000000F0u
#define WK_PCU_SHARE_MEMBER_ACK          (1u << 8)
#define WK_PCU_SHARE_MEMBER_WAITING      (1u << 9)
#define WK_PCU_SHARE_MEMBER_NONE         0u
#define WK_PCU_SHARE_MEMBER_CONTACT      1u
#define WK_PCU_SHARE_MEMBER_LOST         2u
#define WK_PCU_SHARE_COORD               0xD034u
#define WK_PCU_SHARE_COORD_START_QUIET   (1u << 0)
#define WK_PCU_SHARE_COORD_MISMATCH      (1u << 1)
#define WK_PCU_SHARE_COORD_EPOCHS_SHIFT  16u
#define WK_PCU_SHARE_COORD_EPOCHS_MASK   0xFFFF0000u
#define WK_PCU_SHARE_SUM                 0xD038u
#define WK_PCU_SHARE_HELD_P              0xD03Cu
#define WK_PCU_SHARE_TX_FRAMES           0xD040u
#define WK_PCU_SHARE_RX_FRAMES           0xD044u
#define WK_PCU_SHARE_DROP_CRC            0xD048u
#define WK_PCU_SHARE_DROP_SHORT          0xD04Cu
#define WK_PCU_SHARE_DROP_TYPE           0xD050u
#define WK_PCU_SHARE_DROP_DEST           0xD054u
#define WK_PCU_SHARE_DROP_SRC            0xD058u
#define WK_PCU_SHARE_COUNTER_MASK        0x0000FFFFu
#define WK_PCU_SHARE_SOCKET_STRIDE       32u
#define WK_PCU_SOCK_C(s)                 (0xD100u + WK_PCU_SHARE_SOCKET_STRIDE * (s))
#define WK_PCU_SOCK_TARGET(s)            (0xD104u + WK_PCU_SHARE_SOCKET_STRIDE * (s))
#define WK_PCU_SOCK_PENDING(s)           (0xD108u + WK_PCU_SHARE_SOCKET_STRIDE * (s))
#define WK_PCU_SOCK_REPORT_H(s)          (0xD10Cu + WK_PCU_SHARE_SOCKET_STRIDE * (s))
#define WK_PCU_SOCK_REPORT_D(s)          (0xD110u + WK_PCU_SHARE_SOCKET_STRIDE * (s))
#define WK_PCU_SOCK_REPORT_F(s)          (0xD114u + WK_PCU_SHARE_SOCKET_STRIDE * (s))
#define WK_PCU_SOCK_STATE(s)             (0xD118u + WK_PCU_SHARE_SOCKET_STRIDE * (s))
#define WK_PCU_SOCK_STATE_CONTACT_SHIFT  0u
#define WK_PCU_SOCK_STATE_CONTACT_MASK   0x00000003u
#define WK_PCU_SOCK_STATE_PENDING        (1u << 2)
#define WK_PCU_SOCK_STATE_HELD           (1u << 3)
#define WK_PCU_SOCK_STATE_SEQ_SHIFT      4u
#define WK_PCU_SOCK_STATE_SEQ_MASK       0x000000F0u
#define WK_PCU_SOCK_STATE_UNANSWERED_SHIFT 8u
#define WK_PCU_SOCK_STATE_UNANSWERED_MASK 0x00000F00u
#define WK_PCU_SOCK_STATE_WEIGHT_SHIFT   12u
#define WK_PCU_SOCK_STATE_WEIGHT_MASK    0x000FF000u
#define WK_PCU_SOCK_STATE_REPORT_SEQ_SHIFT 20u
#define WK_PCU_SOCK_STATE_REPORT_SEQ_MASK 0x00F00000u
#define WK_PCU_SOCK_STATE_REPORT_ACK     (1u << 24)
#define WK_PCU_SOCK_STATE_REPORT_SEEN    (1u << 25)
#define WK_PCU_SOCK_STATE_MISMATCH       (1u << 26)
#define WK_PCU_SOCK_START                0u
#define WK_PCU_SOCK_CONTACT              1u
#define WK_PCU_SOCK_QUIET                2u
#define WK_PCU_SOCK_OUT                  3u

/* Event log entry, LOG_DATA_LO fields */
#define WK_PCU_LOG_ENTRY_DATA_SHIFT      0u
#define WK_PCU_LOG_ENTRY_DATA_MASK       0x0000FFFFu
#define WK_PCU_LOG_ENTRY_INDEX_SHIFT     16u
#define WK_PCU_LOG_ENTRY_INDEX_MASK      0x00FF0000u
#define WK_PCU_LOG_ENTRY_TYPE_SHIFT      24u
#define WK_PCU_LOG_ENTRY_TYPE_MASK       0xFF000000u
#define WK_PCU_LOG_ENTRY_SLOT_MASK       0x000000FFu
#define WK_PCU_LOG_ENTRY_NO_SNAPSHOT     (1u << 8)
#define WK_PCU_LOG_ENTRY_PHASE_BIN_MASK  0x000000FFu
#define WK_PCU_LOG_ENTRY_PHASE_GAINED    (1u << 8)
#define WK_PCU_LOG_ENTRY_SHARE_KIND_MASK 0x00000007u

/* Event log entry types */
#define WK_PCU_EVENT_NONE                0u
#define WK_PCU_EVENT_SENSE_FAULT         1u
#define WK_PCU_EVENT_DROOP_ESCALATE      2u
#define WK_PCU_EVENT_RES_SET             3u
#define WK_PCU_EVENT_RES_CLEAR           4u
#define WK_PCU_EVENT_SWEEP_DONE          5u
#define WK_PCU_EVENT_DVFS_FAULT          6u
#define WK_PCU_EVENT_DVFS_STRAY          7u
#define WK_PCU_EVENT_LIMIT               8u
#define WK_PCU_EVENT_THERMAL             9u
#define WK_PCU_EVENT_LDO_FAULT           10u
#define WK_PCU_EVENT_PHASE_LOCK          11u
#define WK_PCU_EVENT_SHARE               12u

/* Kinds of a SHARE entry */
#define WK_PCU_SHARE_EVENT_MEMBER_LOST   1u
#define WK_PCU_SHARE_EVENT_MEMBER_REGAINED 2u
#define WK_PCU_SHARE_EVENT_SOCKET_LEFT   3u
#define WK_PCU_SHARE_EVENT_SOCKET_RECLAIMED 4u
#define WK_PCU_SHARE_EVENT_FLOOR_MISMATCH 5u

/* DVFS fault causes */
#define WK_PCU_CAUSE_NONE                0u
#define WK_PCU_CAUSE_VR_ACCEPT           1u
#define WK_PCU_CAUSE_VR_RESPONSE         2u
#define WK_PCU_CAUSE_VR_ERROR            3u
#define WK_PCU_CAUSE_CG_ACCEPT           4u
#define WK_PCU_CAUSE_CG_RESPONSE         5u
#define WK_PCU_CAUSE_CG_ERROR            6u

/* Field helpers */
#define WK_PCU_FIELD_GET(value, mask, shift) (((value) & (mask)) >> (shift))
#define WK_PCU_FIELD_PUT(value, mask, shift) (((uint32_t)(value) << (shift)) & (mask))

#endif
