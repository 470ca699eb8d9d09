/* ==========================================================================
 * dbk_regs.h : register map of the Dubreka-CJT block
 * ========================================================================== */

#ifndef DBK_REGS_H
#define DBK_REGS_H

/* --------------------------------------------------------------------------
 * Regions
 * -------------------------------------------------------------------------- */
#define DBK_ADDR_W                    20
#define DBK_CTRL_BASE                 0x00000u
#define DBK_CTRL_END                  0x000FFu
#define DBK_RO_BASE                   0x00100u
#define DBK_RO_END                    0x001FFu
#define DBK_SPY_BASE                  0x00200u
#define DBK_SPY_END                   0x002FFu
#define DBK_LANE_BASE                 0x00800u
#define DBK_LANE_END                  0x00FFFu
#define DBK_LANE_STRIDE               0x00020u
#define DBK_PHYS_BASE                 0x01000u
#define DBK_PHYS_END                  0x01FFFu
#define DBK_CAL_BASE                  0x02000u
#define DBK_CAL_END                   0x03FFFu
#define DBK_TRIG_BASE                 0x04000u
#define DBK_TRIG_END                  0x040FFu
#define DBK_IN_SPY_BASE               0x40000u
#define DBK_IN_SPY_END                0x5FFFFu
#define DBK_IN_SPY_STRIDE             0x00200u
#define DBK_OUT_SPY_BASE              0x60000u
#define DBK_OUT_SPY_END               0x63FFFu
#define DBK_OUT_SPY_STRIDE            0x00020u

/* --------------------------------------------------------------------------
 * Physics scalar groups, one per unit
 * -------------------------------------------------------------------------- */
#define DBK_CTRL_PHYS_BASE            0x01000u
#define DBK_CTRL_PHYS_END             0x0103Fu
#define DBK_LINK_PHYS_BASE            0x01040u
#define DBK_LINK_PHYS_END             0x0107Fu
#define DBK_EG_PHYS_BASE              0x01080u
#define DBK_EG_PHYS_END               0x010BFu
#define DBK_JET_PHYS_BASE             0x010C0u
#define DBK_JET_PHYS_END              0x010FFu
#define DBK_PU_PHYS_BASE              0x01100u
#define DBK_PU_PHYS_END               0x0113Fu
#define DBK_ESUMS_PHYS_BASE           0x01140u
#define DBK_ESUMS_PHYS_END            0x0117Fu
#define DBK_RO_PHYS_BASE              0x01180u
#define DBK_RO_PHYS_END               0x011BFu
#define DBK_TAU_PHYS_BASE             0x011C0u
#define DBK_TAU_PHYS_END              0x011FFu

/* --------------------------------------------------------------------------
 * Control and status
 * -------------------------------------------------------------------------- */
#define DBK_ID_ADDR                   0x00000u
#define DBK_CONTROL_ADDR              0x00004u
#define DBK_STATUS_ADDR               0x00008u
#define DBK_ORBIT_LENGTH_ADDR         0x0000Cu
#define DBK_STROBE_CONFIRM_ADDR       0x00010u
#define DBK_BCN_ADDR                  0x00014u
#define DBK_ORBIT_COUNT_ADDR          0x00018u
#define DBK_EVENT_COUNT_ADDR          0x0001Cu
#define DBK_STROBE_ERRORS_ADDR        0x00020u
#define DBK_ORBIT_ERRORS_ADDR         0x00024u

#define DBK_ID_VALUE                  0xDB4C0100u

#define DBK_CONTROL_START_BIT         0
#define DBK_CONTROL_STOP_BIT          1
#define DBK_CONTROL_CLEAR_BIT         2

/* Run state in STATUS bits [1:0] */
#define DBK_RUN_IDLE                  0
#define DBK_RUN_STARTING              1
#define DBK_RUN_RUNNING               2
#define DBK_RUN_STOPPING              3

/* --------------------------------------------------------------------------
 * Readout status
 * -------------------------------------------------------------------------- */
#define DBK_RO_STATUS_ADDR            0x00100u
#define DBK_RO_LOST_ADDR              0x00104u
#define DBK_RO_EVENTS_ADDR            0x00108u

/* --------------------------------------------------------------------------
 * Spy control
 * -------------------------------------------------------------------------- */
#define DBK_SPY_CONTROL_ADDR          0x00200u
#define DBK_PLAYBACK_ADDR             0x00204u
#define DBK_IN_SPY_CONFIG_ADDR        0x00208u
#define DBK_OUT_SPY_CONFIG_ADDR       0x0020Cu
#define DBK_SPY_STATUS_ADDR           0x00210u

#define DBK_SPY_IN_ARM_BIT            0
#define DBK_SPY_IN_TRIGGER_BIT        1
#define DBK_SPY_OUT_ARM_BIT           2
#define DBK_SPY_OUT_TRIGGER_BIT       3

/* --------------------------------------------------------------------------
 * Lane status, lane l at DBK_LANE_BASE + DBK_LANE_STRIDE * l
 * -------------------------------------------------------------------------- */
#define DBK_LANE_STATUS_OFS           0x00u
#define DBK_LANE_CRC_OFS              0x04u
#define DBK_LANE_MARKER_OFS           0x08u
#define DBK_LANE_BCN_OFS              0x0Cu
#define DBK_LANE_ALIGN_OFS            0x10u
#define DBK_LANE_UNLOCKED_OFS         0x14u

/* --------------------------------------------------------------------------
 * Physics scalars, double-buffered
 * -------------------------------------------------------------------------- */
#define DBK_BCN_OFFSET_ADDR           0x01000u
#define DBK_ALIGN_LATENCY_ADDR        0x01040u
#define DBK_LANE_ENABLE0_ADDR         0x01044u
#define DBK_LANE_ENABLE1_ADDR         0x01048u
#define DBK_LOCK_GOOD_ADDR            0x0104Cu
#define DBK_LOCK_BAD_ADDR             0x01050u
#define DBK_BCN_ERR_LIMIT_ADDR        0x01054u
#define DBK_EG_SEED_THRESHOLD_ADDR    0x01080u
#define DBK_EG_HAD_FRACTION_ADDR      0x01084u
#define DBK_EG_ISO_FRACTION_ADDR      0x01088u
#define DBK_JET_SEED_THRESHOLD_ADDR   0x010C0u
#define DBK_PU_THRESHOLD_ADDR         0x01100u
#define DBK_HT_THRESHOLD_ADDR         0x01140u
#define DBK_L1_LATENCY_ADDR           0x01180u
#define DBK_READOUT_WINDOW_ADDR       0x01184u
#define DBK_TAU_SEED_THRESHOLD_ADDR   0x011C0u
#define DBK_TAU_ISO_FRACTION_ADDR     0x011C4u

/* --------------------------------------------------------------------------
 * Reset values
 * -------------------------------------------------------------------------- */
#define DBK_ORBIT_LENGTH_RESET        3564
#define DBK_STROBE_CONFIRM_RESET      3
#define DBK_ALIGN_LATENCY_RESET       30
#define DBK_LOCK_GOOD_RESET           3
#define DBK_LOCK_BAD_RESET            3
#define DBK_BCN_ERR_LIMIT_RESET       3
#define DBK_EG_SEED_THRESHOLD_RESET   8
#define DBK_EG_HAD_FRACTION_RESET     32
#define DBK_EG_ISO_FRACTION_RESET     32
#define DBK_JET_SEED_THRESHOLD_RESET  16
#define DBK_PU_THRESHOLD_RESET        8
#define DBK_HT_THRESHOLD_RESET        30
#define DBK_L1_LATENCY_RESET          100
#define DBK_TAU_SEED_THRESHOLD_RESET  8
#define DBK_TAU_ISO_FRACTION_RESET    32
#define DBK_GAIN_RESET                64

/* --------------------------------------------------------------------------
 * Calibration word fields
 * -------------------------------------------------------------------------- */
#define DBK_CAL_PEDESTAL_LSB          0
#define DBK_CAL_GAIN_LSB              10
#define DBK_CAL_NOISE_LSB             18
#define DBK_CAL_MASK_BIT              28

/* --------------------------------------------------------------------------
 * Table and window addresses
 * -------------------------------------------------------------------------- */
#define DBK_LANE_ADDR(lane, ofs)      (DBK_LANE_BASE + DBK_LANE_STRIDE * (lane) + (ofs))
#define DBK_CAL_ADDR(tower, layer)    (DBK_CAL_BASE + 8u * (tower) + 4u * (layer))
#define DBK_COS_ADDR(column)          (DBK_TRIG_BASE + 8u * (column))
#define DBK_SIN_ADDR(column)          (DBK_TRIG_BASE + 8u * (column) + 4u)
#define DBK_IN_SPY_ADDR(row, word)    (DBK_IN_SPY_BASE + DBK_IN_SPY_STRIDE * (row) + 4u * (word))
#define DBK_OUT_SPY_ADDR(row, word)   (DBK_OUT_SPY_BASE + DBK_OUT_SPY_STRIDE * (row) + 4u * (word))

#endif /* DBK_REGS_H */
